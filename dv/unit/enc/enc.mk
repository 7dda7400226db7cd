# encoder core against the model's codewords, at 384 lanes and at 32 lanes

ENC_BUILD := $(BUILD)/enc
ENC_LISTS := dv/unit/enc/enc_unit.f rtl/chk/uln_enc_core_chk.f
ENC_TB := dv/unit/enc/tb_enc_core.sv
ENC_DEPS = $(ENC_TB) $(ENC_LISTS) $(shell cat $(ENC_LISTS))
ENC_CASES := $(ENC_BUILD)/enc_l384.cases $(ENC_BUILD)/enc_l32.cases $(ENC_BUILD)/enc_perf.cases

TESTS += enc_core_unit

.PHONY: run-enc_core_unit build-enc_core_unit lint-enc_core

$(ENC_CASES) &: dv/unit/enc/gen_enc_cases.py $(wildcard dv/model/*.py)
	@mkdir -p $(ENC_BUILD)
	$(PYTHON) dv/unit/enc/gen_enc_cases.py --out $(ENC_BUILD)

# the testbench leaves most package constants unused
$(ENC_BUILD)/l%/Vtb_enc_core: $(ENC_DEPS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) -Wno-UNUSEDPARAM -Wno-DECLFILENAME -CFLAGS -O1 $(addprefix -f ,$(ENC_LISTS)) $(ENC_TB) \
	  --top-module tb_enc_core -GLANES=$* -o Vtb_enc_core > $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

build-enc_core_unit: $(ENC_BUILD)/l384/Vtb_enc_core $(ENC_BUILD)/l32/Vtb_enc_core $(ENC_CASES)

# $(1) lanes, $(2) plusargs
define enc_run
	@set -o pipefail; $(ENC_BUILD)/l$(1)/Vtb_enc_core +verilator+seed+5 $(UNIT_PLUSARGS) $(2) > $(ENC_BUILD)/l$(1).log 2>&1; \
	status=$$?; grep -E '^(phase|cycles|ERROR|[0-9]+ blocks)' $(ENC_BUILD)/l$(1).log; \
	if [ $$status -ne 0 ] || ! grep -qx PASS $(ENC_BUILD)/l$(1).log; then \
	  tail -n 5 $(ENC_BUILD)/l$(1).log; echo "FAIL: enc_core_unit at $(1) lanes (exit $$status)"; exit 1; \
	fi
endef

run-enc_core_unit: build-enc_core_unit
	$(call enc_run,384,+cases=$(ENC_BUILD)/enc_l384.cases +perf=$(ENC_BUILD)/enc_perf.cases)
	$(call enc_run,32,+cases=$(ENC_BUILD)/enc_l32.cases)
	@echo PASS

# the 32-lane half alone, for the mutant rows
.PHONY: run-enc_core_unit_l32 build-enc_core_unit_l32
build-enc_core_unit_l32: $(ENC_BUILD)/l32/Vtb_enc_core $(ENC_CASES)

run-enc_core_unit_l32: build-enc_core_unit_l32
	$(call enc_run,32,+cases=$(ENC_BUILD)/enc_l32.cases)
	@echo PASS

lint-enc_core:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt -f dv/unit/enc/enc_unit.f --top-module uln_enc_core
	$(SLANG) -q -f dv/unit/enc/enc_unit.f --top uln_enc_core
