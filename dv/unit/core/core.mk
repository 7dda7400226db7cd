CORE_TB := dv/tb/uln_tb_code_pkg.sv dv/unit/core/tb_core.sv
# lifting sizes and sets come through the top-level testbench's loader
CORE_DPI := dv/tb/uln_tb_dpi.c
CORE_LISTS := rtl/uln.f rtl/core/datapath.f rtl/core/core.f rtl/chk/uln_core_chk.f
CORE_DEPS = $(CORE_TB) $(CORE_DPI) include/uln_regs.h $(shell $(PYTHON) scripts/flist.py rtl/uln.f) \
	$(foreach f,$(wordlist 2,9,$(CORE_LISTS)),$(shell cat $(f))) $(wildcard rtl/chk/uln_datapath_chk*.sv)
CORE_KILL_BLOCK := 5
CORE_KILL_START_BLOCK := 20
CORE_SMALL_BLOCKS ?= dv/tests/cases/lanes32.blk
CORE_LARGE_BLOCKS ?= dv/tests/cases/large.blk

TESTS += core_lanes32 core_bg1_z384

.PHONY: run-core_lanes32 run-core_bg1_z384 build-core_lanes32 build-core_bg1_z384
build-core_lanes32: $(BUILD)/core_lanes32/Vtb_core
build-core_bg1_z384: $(BUILD)/core_bg1_z384/Vtb_core

# $(1) lanes; the testbench keeps its block class in the module file and leaves most package
# constants unused, hence the three waivers
define core_tb_build
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-DECLFILENAME \
		-CFLAGS -O1 -CFLAGS -I$(CURDIR)/include $(addprefix -f ,$(CORE_LISTS)) -f rtl/chk/datapath_chk.f \
		$(CORE_TB) $(CORE_DPI) \
		--top-module tb_core -GLANES=$(1) -o Vtb_core > $(dir $@)build.log 2>&1 \
		|| { tail -n 40 $(dir $@)build.log; exit 1; }
endef

$(BUILD)/core_lanes32/Vtb_core: $(CORE_DEPS)
	$(call core_tb_build,32)

$(BUILD)/core_bg1_z384/Vtb_core: $(CORE_DEPS)
	$(call core_tb_build,384)

TEST_LONG_INPUTS += $(BUILD)/core_bg1_z384/Vtb_core

# $(1) test, $(2) plusargs
define core_tb_run
	@$(BUILD)/$(1)/Vtb_core +verilator+seed+1 +code_sizes=$(MODEL_CODE_SIZES) $(2) > $(BUILD)/$(1)/sim.log 2>&1; status=$$?; \
	grep -E '^(block|cycles|ERROR|[0-9]+ blocks)' $(BUILD)/$(1)/sim.log; \
	if [ $$status -eq 0 ] && grep -qx PASS $(BUILD)/$(1)/sim.log; then \
	  echo PASS; \
	else \
	  tail -n 5 $(BUILD)/$(1)/sim.log; echo "FAIL: $(1) (exit $$status)"; exit 1; \
	fi
endef

run-core_lanes32: $(BUILD)/core_lanes32/Vtb_core $(CORE_SMALL_BLOCKS) $(MODEL_CODE_SIZES)
	$(call core_tb_run,core_lanes32,+blocks=$(CORE_SMALL_BLOCKS) +kill=$(CORE_KILL_BLOCK) \
		+kill_at_start=$(CORE_KILL_START_BLOCK) +result_delay=500 $(UNIT_PLUSARGS))

# the large vectors are checked bit for bit, then the first one runs again as a full BG1 block
# with early termination off at 8 iterations for the cycle count
run-core_bg1_z384: $(BUILD)/core_bg1_z384/Vtb_core $(CORE_LARGE_BLOCKS) $(MODEL_CODE_SIZES)
	$(call core_tb_run,core_bg1_z384,+blocks=$(CORE_LARGE_BLOCKS) +timing=$(CORE_LARGE_BLOCKS) +timing_count=1)
