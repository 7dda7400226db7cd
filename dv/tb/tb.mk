TB_DIR := dv/tb
TB_SOURCES := $(addprefix $(TB_DIR)/,uln_tb_code_pkg.sv uln_tb_pkg.sv uln_tb_axi_if.sv uln_tb_axil_if.sv \
	uln_tb_axi_mem.sv uln_tb_axi_chk.sv uln_tb_axil_chk.sv uln_tb_bind.sv uln_tb_design_probe.sv \
	uln_tb_top.sv uln_tb_dpi.c uln_tb_cover.sv uln_tb_cover_bind.sv)
TB_DEPS = $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh $(TB_DIR)/*.c include/*.h rtl/*.f rtl/*/*.f \
	rtl/*.sv rtl/*/*.sv rtl/core/*.txt) $(if $(COVERAGE),$(COV_INSTRUMENT))

# design checkers whose bind targets are part of the top file list
TB_CHECKERS ?= $(wildcard rtl/chk/*_chk.f)

# the shipped default build; the bare build leaves the encoder and the HARQ combiner out
TB_PARAMS ?= -GJOB_SLOTS=8 -GENCODER_EN=1 -GHARQ_EN=1 -GRETRY_EN=1
TB_BARE_PARAMS := -GJOB_SLOTS=8 -GENCODER_EN=0 -GHARQ_EN=0 -GRETRY_EN=1
TB_SEED ?= 7

# decoder cores the build reports in CAPABILITY
TB_CORES ?= 2
TB_CASES := dv/tests/cases
TB_BULK := $(BUILD)/model/vectors

# COVERAGE=1 instruments every testbench build for line, branch and cover point counts. Give such
# builds a BUILD folder of their own, because make does not rebuild a binary when only flags change.
# The files that the coverage figures leave out whole carry no line or branch counters, which keeps
# their cover properties.
TB_COVERAGE_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(COV_INSTRUMENT))

# the slow-path code (constructors, coverage point tables, settle) runs once, so it is compiled
# without optimization, which takes much of the build time off an instrumented build
# The fast path at -O1 compiles in half the time of -O2, and the 32-lane tests ran as fast on it.
TB_OPT_FAST := -O1
TB_OPT_FLAGS = -MAKEFLAGS "OPT_FAST=$(TB_OPT_FAST) OPT_GLOBAL=-O2 OPT_SLOW=-O0"

# The testbench builds are compiled by jobs of their own outside make's job server, where
# verilator's make would take one slot at a time behind shorter work that no test waits for. The
# 384-lane build, the longest step of make test and make coverage, is split in four compile units
# and the 32-lane builds in two on every machine. Below 4 processors each build compiles with one
# job in the slot its recipe holds, so the 384-lane build keeps a processor to itself and the other
# work fills the rest.
TB_SMALL_UNITS := 2
TB_LARGE_UNITS := 4
TB_SMALL_JOBS ?= $(if $(filter 1 2 3 4 5 6 7,$(NPROC)),1,2)
TB_LARGE_JOBS ?= $(if $(filter 1 2 3,$(NPROC)),1,$(if $(filter 4 5 6 7,$(NPROC)),2,4))

TB_SMALL := $(BUILD)/tb_full_lanes32/Vuln_tb_top
TB_LARGE := $(BUILD)/tb_full_lanes384/Vuln_tb_top
TB_BARE_SMALL := $(BUILD)/tb_bare_lanes32/Vuln_tb_top
TB_NORETRY_SMALL := $(BUILD)/tb_noretry_lanes32/Vuln_tb_top

# $(1) lanes, $(2) compile jobs, $(3) compile units
define tb_build
	@mkdir -p $(dir $@)
	env -u MAKEFLAGS $(VERILATOR) $(VFLAGS) $(dir $@) --build-jobs $(2) --output-groups $(3) \
		-I$(TB_DIR) -CFLAGS -I$(CURDIR)/include $(TB_OPT_FLAGS) $(TB_DIR)/uln_tb.vlt \
		rtl/lint.vlt $(wildcard rtl/*/*.vlt) -f rtl/uln_top.f $(addprefix -f ,$(TB_CHECKERS)) $(TB_SOURCES) \
		--top-module uln_tb_top $(TB_PARAMS) -GLANES=$(1) $(TB_COVERAGE_FLAGS) > $(dir $@)build.log 2>&1 \
		|| { tail -n 40 $(dir $@)build.log; exit 1; }
endef

$(TB_SMALL): $(TB_DEPS)
	$(call tb_build,32,$(TB_SMALL_JOBS),$(TB_SMALL_UNITS))

$(TB_LARGE): $(TB_DEPS)
	$(call tb_build,384,$(TB_LARGE_JOBS),$(TB_LARGE_UNITS))

TEST_LONG_INPUTS += $(TB_LARGE)

$(TB_BARE_SMALL): TB_PARAMS := $(TB_BARE_PARAMS)
$(TB_BARE_SMALL): $(TB_DEPS)
	$(call tb_build,32,$(TB_SMALL_JOBS),$(TB_SMALL_UNITS))

.PHONY: tb-build
tb-build: $(TB_SMALL) $(TB_LARGE)

# $(1) test, $(2) simulator, $(3) plusargs; passes only on exit 0 with PASS as the verdict
define tb_run
	@mkdir -p $(BUILD)/$(1)
	@$(2) +verilator+seed+$(or $(TB_SEED_$(1)),$(TB_SEED)) +cores=$(TB_CORES) +cases=$(TB_CASES) +bulk=$(TB_BULK) \
		+code_sizes=$(MODEL_CODE_SIZES) $(3) \
		$(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/$(1)/coverage.dat) \
		> $(BUILD)/$(1)/sim.log 2>&1; status=$$?; \
	grep -E '^(throughput|abort race|vectors|backpressure|irq|.*fetch order|.*cycles from the error)' \
		$(BUILD)/$(1)/sim.log; \
	if [ $$status -eq 0 ] && grep -qx PASS $(BUILD)/$(1)/sim.log; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 25 $(BUILD)/$(1)/sim.log; echo "FAIL: $(1) (exit $$status, log $(BUILD)/$(1)/sim.log)"; exit 1; \
	fi
endef

# tests on the 32-lane build
TB_SMALL_TESTS := regs decode_one arbitration backpressure bus_error_fetch bus_error_job \
	bus_error_cpl abort abort_race desc_error cpl_full irq quiesce_reset reset_traffic rand_init
TB_CORNERS := zc_min filler rv_mid saturated first_sweep early_term lbrm repetition csi retry

TESTS += $(addprefix tb_,$(TB_SMALL_TESTS)) tb_cases $(addprefix tb_corner_,$(TB_CORNERS))
TESTS += tb_large tb_multiblock tb_kill_multiblock tb_throughput

.PHONY: $(addprefix run-tb_,$(TB_SMALL_TESTS) cases $(addprefix corner_,$(TB_CORNERS)))
.PHONY: run-tb_large run-tb_multiblock run-tb_kill_multiblock run-tb_throughput

TB_RUN_FLAGS_rand_init := +verilator+rand+reset+2

$(addprefix run-tb_,$(TB_SMALL_TESTS)): run-tb_%: $(TB_SMALL) model-cases vectors $(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$* $(TB_RUN_FLAGS_$*))

run-tb_cases: $(TB_SMALL) model-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_cases,$(TB_SMALL),+test=vectors +vectors=$(TB_CASES)/lanes32.vec +select=all)

$(addprefix run-tb_corner_,$(TB_CORNERS)): run-tb_corner_%: $(TB_SMALL) model-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_corner_$*,$(TB_SMALL),+test=vectors +vectors=$(TB_CASES)/lanes32.vec \
		+select=$* $(if $(filter repetition,$*),+copies=4))

# tests on the 384-lane build
run-tb_large: $(TB_LARGE) model-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_large,$(TB_LARGE),+test=vectors +vectors=$(TB_CASES)/large.vec +select=all)

run-tb_multiblock: $(TB_LARGE) vectors $(MODEL_CODE_SIZES)
	$(call tb_run,tb_multiblock,$(TB_LARGE),+test=vectors +vectors=$(TB_BULK)/multiblock.vec \
		+select=all)

run-tb_kill_multiblock: $(TB_LARGE) vectors $(MODEL_CODE_SIZES)
	$(call tb_run,tb_kill_multiblock,$(TB_LARGE),+test=kill_multiblock)

run-tb_throughput: $(TB_LARGE) vectors $(MODEL_CODE_SIZES)
	$(call tb_run,tb_throughput,$(TB_LARGE),+test=throughput +cycles=10000000)
