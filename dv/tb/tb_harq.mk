# the shipped default build: encoder, HARQ combiner and retry
TB_FULL_PARAMS := -GJOB_SLOTS=8 -GENCODER_EN=1 -GHARQ_EN=1 -GRETRY_EN=1
TB_FULL_SMALL := $(BUILD)/tb_full_lanes32/Vuln_tb_top
TB_FULL_LARGE := $(BUILD)/tb_full_lanes384/Vuln_tb_top
TB_HARQ_CASES := $(addprefix $(TB_CASES)/,harq.vec harq_large.vec)

$(TB_FULL_SMALL): TB_PARAMS := $(TB_FULL_PARAMS)
$(TB_FULL_SMALL): $(TB_DEPS)
	$(call tb_build,32)

$(TB_FULL_LARGE): TB_PARAMS := $(TB_FULL_PARAMS)
$(TB_FULL_LARGE): $(TB_DEPS)
	$(call tb_build,384)

.PHONY: tb-full-build harq-cases
tb-full-build: $(TB_FULL_SMALL) $(TB_FULL_LARGE)

harq-cases: $(TB_HARQ_CASES)

$(TB_HARQ_CASES) &: $(MODEL_SRC) $(MODEL_SCHEDULE)
	$(PYTHON) -m dv.model.gen --set harq --out $(TB_CASES)

TB_HARQ_TESTS := harq_combine harq_rv_mid harq_corners harq_lock harq_abort harq_inv_full \
	harq_bus_error harq_reset
TB_HARQ_LARGE_TESTS := harq_multiblock

TESTS += $(addprefix tb_,$(TB_HARQ_TESTS) $(TB_HARQ_LARGE_TESTS)) tb_harq_none

.PHONY: $(addprefix run-tb_,$(TB_HARQ_TESTS) $(TB_HARQ_LARGE_TESTS)) run-tb_harq_none

$(addprefix run-tb_,$(TB_HARQ_TESTS)): run-tb_%: $(TB_FULL_SMALL) model-cases harq-cases
	$(call tb_run,tb_$*,$(TB_FULL_SMALL),+test=$*)

$(addprefix run-tb_,$(TB_HARQ_LARGE_TESTS)): run-tb_%: $(TB_FULL_LARGE) model-cases harq-cases
	$(call tb_run,tb_$*,$(TB_FULL_LARGE),+test=$*)

# the build of tb.mk leaves the HARQ combiner out
run-tb_harq_none: $(TB_SMALL) model-cases harq-cases
	$(call tb_run,tb_harq_none,$(TB_SMALL),+test=harq_none)
