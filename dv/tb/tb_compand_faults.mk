TB_COMPAND_FAULT_CASES := $(addprefix $(TB_CASES)/,compand_faults.vec compand_faults_large.vec)

.PHONY: compand-fault-cases

compand-fault-cases: $(TB_COMPAND_FAULT_CASES)

$(TB_COMPAND_FAULT_CASES) &: $(MODEL_SRC) $(MODEL_SCHEDULE)
	$(PYTHON) -m dv.model.compand_fault_cases --out $(TB_CASES)

# aborts and read errors in the companded formats, and random epochs across HARQ_FORMAT changes
TB_COMPAND_FAULT_TESTS := compand_abort compand_read_error compand_random

TESTS += $(addprefix tb_,$(TB_COMPAND_FAULT_TESTS)) tb_compand_beats
COV_SMALL_TESTS += $(addprefix tb_,$(TB_COMPAND_FAULT_TESTS))
COV_LARGE_TESTS += tb_compand_beats

.PHONY: $(addprefix run-tb_,$(TB_COMPAND_FAULT_TESTS)) run-tb_compand_beats

$(addprefix run-tb_,$(TB_COMPAND_FAULT_TESTS)): run-tb_%: $(TB_SMALL) compand-fault-cases model-cases \
	$(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$* +cycles=8000000)

TB_SEED_tb_compand_random := 89

# the traffic of the random tests, aborts, error responses and QUIESCE included, over the same
# cases, where the environment changes HARQ_FORMAT whenever no HARQ job is pending
TESTS += tb_compand_random_faults
COV_SMALL_TESTS += tb_compand_random_faults

.PHONY: run-tb_compand_random_faults

run-tb_compand_random_faults: $(TB_SMALL) compand-fault-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_compand_random_faults,$(TB_SMALL),+test=random +stress=compand_faults.vec \
		+cycles=8000000)

TB_SEED_tb_compand_random_faults := 97

# HARQ pass beats per block on the 384-lane build
run-tb_compand_beats: $(TB_LARGE) compand-fault-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_compand_beats,$(TB_LARGE),+test=compand_beats +cycles=10000000)
	@grep -E '^beats:' $(BUILD)/tb_compand_beats/sim.log
