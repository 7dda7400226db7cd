# input path against the rate-recovery vectors of dv/model, at 384 lanes and at the 32-lane layout size

RR_BUILD := $(BUILD)/rr
RR_LISTS := rtl/uln.f rtl/rr/rr.f rtl/chk/uln_rr_chk.f dv/unit/rr/rr_unit.f
RR_SOURCES := $(RR_LISTS) $(shell cat $(RR_LISTS) 2>/dev/null)
RR_MODEL_VECTORS := $(BUILD)/model/vectors
RR_CASES_L384 := $(sort $(wildcard dv/tests/cases/*.rr)) $(RR_BUILD)/rr_unit.rr \
  $(addprefix $(RR_MODEL_VECTORS)/,random_lanes32.rr random.rr multiblock.rr)
RR_CASES_L32 := dv/tests/cases/lanes32.rr $(RR_MODEL_VECTORS)/random_lanes32.rr
RR_EMPTY :=
RR_SPACE := $(RR_EMPTY) $(RR_EMPTY)
RR_COMMA := ,

# the generated code is large and the run short, so it is compiled with little optimisation
RR_VFLAGS := --output-split 4000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

TESTS += rr_unit

.PHONY: run-rr_unit build-rr_unit

# unit vectors come from the model at build time
$(RR_BUILD)/rr_unit.rr $(RR_BUILD)/rr_perf.rr &: dv/unit/rr/gen_rr_unit.py $(wildcard dv/model/*.py)
	@mkdir -p $(RR_BUILD)
	$(PYTHON) dv/unit/rr/gen_rr_unit.py --out $(RR_BUILD)

$(RR_BUILD)/l%/Vtb_rr_unit: $(RR_SOURCES)
	@mkdir -p $(RR_BUILD)
	$(VERILATOR) $(RR_VFLAGS) $(VFLAGS) $(RR_BUILD)/l$* $(addprefix -f ,$(RR_LISTS)) --top-module tb_rr_unit \
	  -GLANES=$* > $(RR_BUILD)/l$*.build.log 2>&1 || { tail -n 30 $(RR_BUILD)/l$*.build.log; exit 1; }

# the two simulators are built side by side, each compile being mostly serial; the model vectors
# are a prerequisite of the run, so that make test can make them once for every test
build-rr_unit:
	$(MAKE) --no-print-directory -j3 $(RR_BUILD)/l384/Vtb_rr_unit $(RR_BUILD)/l32/Vtb_rr_unit \
	  $(RR_BUILD)/rr_unit.rr

run-rr_unit: build-rr_unit vectors
	set -o pipefail; $(RR_BUILD)/l384/Vtb_rr_unit +verilator+quiet $(UNIT_PLUSARGS) \
	  +rr=$(subst $(RR_SPACE),$(RR_COMMA),$(strip $(RR_CASES_L384))) +perf=$(RR_BUILD)/rr_perf.rr \
	  | tee $(RR_BUILD)/l384.log
	grep -qx PASS $(RR_BUILD)/l384.log
	$(rr_run_l32)

# the 32-lane half alone, for the mutant rows
define rr_run_l32
	set -o pipefail; $(RR_BUILD)/l32/Vtb_rr_unit +verilator+quiet $(UNIT_PLUSARGS) \
	  +rr=$(subst $(RR_SPACE),$(RR_COMMA),$(strip $(RR_CASES_L32))) | tee $(RR_BUILD)/l32.log
	grep -qx PASS $(RR_BUILD)/l32.log
endef

.PHONY: run-rr_unit_l32 build-rr_unit_l32
build-rr_unit_l32: $(RR_BUILD)/l32/Vtb_rr_unit

run-rr_unit_l32: build-rr_unit_l32 vectors
	$(rr_run_l32)
