# Uelen-LDPC build and test entry points

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
NPROC := $(shell nproc)
JOBS ?= $(NPROC)

export TMPDIR ?= /tmp

# Verilator's makefiles compile through OBJCACHE. Every build compiles the same runtime again, and
# a mutant copy mostly the same model files, so one cache in the top build folder serves them all.
# The base folder makes the include paths of the copies relative, and the sloppiness lets ccache
# take files that read verilator's precompiled headers and headers written just before the compile.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# common verilator options for simulation builds
# a $error or $fatal at elaboration stops the build, as an implicit net does, and other warnings
# are only printed
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-IMPLICIT -Werror-USERERROR -Werror-USERFATAL \
	--x-assign unique --x-initial unique -j $(JOBS) -Irtl -Iinclude --Mdir

TESTS :=
# builds that take longest, made first by make test and make coverage; each makefile that defines
# one adds it here
TEST_LONG_INPUTS :=
KNOWN_FAILING := $(shell sed -e 's/\#.*//' dv/known_failing.txt 2>/dev/null)

.PHONY: all lint test elab clean
all: lint test elab

include $(sort $(wildcard rtl/*/*.mk dv/*/*.mk dv/unit/*/*.mk syn/*.mk formal/*.mk))

# Tests run side by side. One make first builds the inputs of every test, those in TEST_LONG_INPUTS
# first, so that no two runs build the same folder at once, and each run then takes them as made
# (-o). The case files and vectors that make test, make coverage and the mutant copies share are
# made under a lock beside it.
TEST_SHARED = vectors model-cases encode-cases harq-cases numerics-cases compand-cases compand-fault-cases random-cases $(TB_TPUT_VECTORS)
TEST_SHARED_LOCK := $(BUILD)/shared.lock
TEST_RESULTS := $(BUILD)/results

# formal proofs are tests too, but run only once when the formal target is also a goal
TEST_LIST = $(if $(filter formal,$(MAKECMDGOALS)),$(filter-out formal_%,$(TESTS)),$(TESTS))

# likewise each top-level testbench is built once when coverage is also a goal: the top-level tests
# then run only on its instrumented builds, and make test reads their verdicts from there
TEST_WITH_COVERAGE = $(and $(filter test,$(MAKECMDGOALS)),$(filter coverage,$(MAKECMDGOALS)))
TEST_TOP = $(filter tb_%,$(TEST_LIST))
TEST_OWN = $(if $(TEST_WITH_COVERAGE),$(filter-out $(TEST_TOP),$(TEST_LIST)),$(TEST_LIST))

# the builds of one phase share the processors, so each verilator build gets up to two compile jobs
TEST_BUILD_JOBS ?= $(if $(filter 1,$(NPROC)),1,2)

define test_shared
	@mkdir -p $(BUILD); flock $(TEST_SHARED_LOCK) $(MAKE) --no-print-directory $(TEST_SHARED)
endef

# $(1) results folder, $(2) tests, $(3) make arguments of every build and run, $(4) label of the
# verdict lines
define test_runs
	@rm -rf $(1); mkdir -p $(1); touch $(1)/inputs.txt $(1)/long.txt $(1)/order.txt
	@$(MAKE) --no-print-directory -pq $(3) $(addprefix run-,$(2)) 2>/dev/null \
	  | awk -v tests="$(strip $(2))" -v shared="$(strip $(TEST_SHARED))" -v inputs=$(1)/inputs.txt \
	    -v long=$(1)/long.txt -v order=$(1)/order.txt -f scripts/test_inputs.awk; true
	@{ flock $(TEST_SHARED_LOCK) $(MAKE) --no-print-directory $(TEST_SHARED) > $(1)/shared.log 2>&1 \
	  || echo "shared test inputs failed, see $(1)/shared.log"; } & \
	if [ -s $(1)/inputs.txt ]; then \
	  $(MAKE) --no-print-directory -k $(3) JOBS=$(TEST_BUILD_JOBS) $(addprefix -o ,$(TEST_SHARED)) \
	    $$(cat $(1)/long.txt) $$(sort -u $(1)/inputs.txt | grep -vxF -f $(1)/long.txt) > $(1)/inputs.log 2>&1 \
	  || echo "some test inputs did not build, see $(1)/inputs.log"; fi; \
	wait
	@$(MAKE) --no-print-directory -k TEST_DIR=$(1) TEST_ARGS="$(3)" TEST_LABEL="$(4)" \
	  $$({ sort -k1,1nr -s $(1)/order.txt | cut -d " " -f 2; printf "%s\n" $(2); } \
	    | awk '!seen[$$0]++ { print "$(1)/" $$0 ".status" }'); true
endef

# one run: its status file holds the exit code of run-<test>, the log sits beside it
ifdef TEST_DIR
$(TEST_DIR)/%.status:
	@$(MAKE) --no-print-directory $(TEST_ARGS) $(addprefix -o ,$(TEST_SHARED) $(sort $(file <$(TEST_DIR)/inputs.txt))) \
	  run-$* > $(TEST_DIR)/$*.log 2>&1; status=$$?; echo $$status > $@; \
	if [ $$status -eq 0 ]; then echo "$(TEST_LABEL)PASS $*"; \
	elif echo " $(KNOWN_FAILING) " | grep -q " $* "; then \
	  echo "$(TEST_LABEL)FAIL $* (known issue)"; tail -n 5 $(TEST_DIR)/$*.log; \
	else echo "$(TEST_LABEL)FAIL $*"; tail -n 20 $(TEST_DIR)/$*.log; fi
endif

# every registered test runs, a known failing one is reported but does not fail the target
.PHONY: test-runs
test: $(if $(TEST_WITH_COVERAGE),coverage-runs) test-runs
	@pass=0; fail=0; known=0; \
	for t in $(TEST_LIST); do \
	  dir=$(TEST_RESULTS); \
	  $(if $(TEST_WITH_COVERAGE),case $$t in (tb_*) dir=$(COV_RUNS) ;; esac;) \
	  status=$$(cat $$dir/$$t.status 2>/dev/null); \
	  if [ "$$status" = 0 ]; then pass=$$((pass+1)); \
	  elif echo " $(KNOWN_FAILING) " | grep -q " $$t "; then known=$$((known+1)); \
	  else fail=$$((fail+1)); [ -n "$$status" ] || echo "FAIL $$t (no result)"; fi; \
	done; \
	$(if $(filter formal,$(MAKECMDGOALS)),echo "formal proofs: run by the formal target";) \
	$(if $(TEST_WITH_COVERAGE),echo "top-level tests: run on the instrumented builds of the coverage target";) \
	echo "known issues failing: $$known (listed in dv/known_failing.txt)"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass+fail+known)) -gt 0 ]

test-runs:
	$(call test_runs,$(TEST_RESULTS),$(TEST_OWN))

clean:
	rm -rf $(BUILD)

# shipped builds: default and each option left out
BUILDS := default no_encoder no_harq no_retry
PARAMS_default :=
PARAMS_no_encoder := ENCODER_EN=0
PARAMS_no_harq := HARQ_EN=0
PARAMS_no_retry := RETRY_EN=0
RTL_FILES = $(shell $(PYTHON) scripts/flist.py rtl/uln_top.f)

.PHONY: lint $(addprefix lint-,$(BUILDS))
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl -Iinclude rtl/lint.vlt $(wildcard rtl/*/*.vlt) -f rtl/uln_top.f --top-module uln_top $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -q -f rtl/uln_top.f --top uln_top $(addprefix -G,$(PARAMS_$*))

# slang reads each testbench with the files and parameters of its build, at 32 lanes where the build
# takes a lane count, so that a bench only Verilator accepts fails lint. lint-dma and lint-fe read
# the data mover and front end benches.
LINT_TB_top = -I$(TB_DIR) -f rtl/uln_top.f $(addprefix -f ,$(TB_CHECKERS)) $(filter %.sv,$(TB_SOURCES)) \
	--top uln_tb_top $(TB_PARAMS) -GLANES=32
LINT_TB_chan_mem = $(addprefix -f ,$(CHAN_MEM_LISTS)) $(CHAN_MEM_BENCH) --top tb_chan_mem
LINT_TB_core = $(addprefix -f ,$(CORE_LISTS)) -f rtl/chk/datapath_chk.f $(CORE_TB) --top tb_core -GLANES=32
$(foreach unit,shifter cnu chan,$(eval LINT_TB_datapath_$(unit) = $(addprefix -f ,$(DATAPATH_LISTS)) \
	$(DATAPATH_COMMON) $(DATAPATH_REF_$(unit)) dv/unit/datapath/datapath_$(unit)_bench.sv $(DATAPATH_TB) \
	-DDATAPATH_BENCH=datapath_$(unit)_bench --top tb_datapath))
LINT_TB_enc = $(addprefix -f ,$(ENC_LISTS)) $(ENC_TB) --top tb_enc_core -GLANES=32
LINT_TB_encpath = $(filter -I%,$(ENCPATH_VFLAGS)) $(ENCPATH_DESIGN) $(ENCPATH_TB) --top tb_encpath
LINT_TB_encpath_seg = $(filter -I%,$(ENCPATH_VFLAGS)) $(ENCPATH_DESIGN) $(ENCPATH_SEG_FILES) $(ENCPATH_TB) \
	--top tb_encpath -GSEG_CALC=1
LINT_TB_harq = $(filter -I%,$(HARQ_VFLAGS)) $(addprefix -f ,$(HARQ_LISTS)) --top tb_harq_unit -GLANES=32
LINT_TB_rr = $(addprefix -f ,$(RR_LISTS)) --top tb_rr_unit -GLANES=32
LINT_TB_done_arb = -f rtl/uln.f $(DONE_ARB_FILES) --top tb_done_arb
LINT_TB_seg_crc = rtl/seg/uln_crc.sv dv/unit/seg/tb_seg_crc.sv --top tb_seg_crc
LINT_TB_seg_calc = $(SEG_SOURCES) dv/unit/seg/tb_seg_calc.sv --top tb_seg_calc
LINT_TB_seg_chain = $(SEG_SOURCES) dv/unit/seg/tb_seg_chain.sv --top tb_seg_chain -GNUM_CORES=$(SEG_CHAIN_CORES)
# The RTL core at its default 32 lanes stands in for the netlist. The bench sets a time scale for
# the cell models and the RTL has none, which slang refuses unless given a default.
LINT_TB_gate = --timescale 1ns/10ps $(RTL_FILES) rtl/top/uln_core_top.sv dv/gate/tb_core_gate.sv \
	--top tb_core_gate -GLANES=32

LINT_TBS := top chan_mem core datapath_shifter datapath_cnu datapath_chan enc encpath encpath_seg harq rr \
	done_arb seg_crc seg_calc seg_chain gate

.PHONY: $(addprefix lint-tb-,$(LINT_TBS))
lint: $(addprefix lint-tb-,$(LINT_TBS))

$(addprefix lint-tb-,$(LINT_TBS)): lint-tb-%:
	$(SLANG) -q -Irtl -Iinclude $(LINT_TB_$*)

# yosys reads the design and refuses latches, loops, undriven and multiply driven nets; CI reads the
# 32-lane build because the flattened 384-lane check takes over a quarter of an hour
ELAB_LANES ?= 32
# yosys defines SYNTHESIS, so the RAM wrappers take their macro branch and the macro models are read
ELAB_MODELS = $(wildcard syn/models/*.sv)
# under -q slang's messages go to the log only, so a failed read prints its errors from there
.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys_$(ELAB_LANES).log -p "read_slang $(RTL_FILES) $(ELAB_MODELS) --top uln_top -G LANES=$(ELAB_LANES); hierarchy -check -top uln_top; proc; flatten; opt_clean; check -assert -noinit; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" \
	  || { grep -A 2 ': error: ' $(BUILD)/elab/yosys_$(ELAB_LANES).log; exit 1; }
	@echo "elab (LANES=$(ELAB_LANES)): no latch, loop, undriven or multiply driven net"
