# flow configuration shared by make synth and make pnr

ULN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= uln_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export ULN_LANES ?= 384
export VERILOG_TOP_PARAMS = LANES $(ULN_LANES)

export VERILOG_FILES = $(addprefix $(ULN_ROOT)/,$(shell cd $(ULN_ROOT) && python3 scripts/flist.py rtl/uln_top.f) \
	rtl/top/uln_core_top.sv)
export VERILOG_INCLUDE_DIRS = $(ULN_ROOT)/rtl $(ULN_ROOT)/include
export SDC_FILE = $(ULN_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Yosys reads the generated code table as read-only memories of up to 512 x 68 bits, which become
# logic. Writable arrays above 4,096 bits never reach this check because the RAM wrappers map them
# to macros, so the limit is raised to the largest table and no further.
export SYNTH_MEMORY_MAX_BITS = 34816

# adders left to abc
export ADDER_MAP_FILE :=

# ram macros
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
