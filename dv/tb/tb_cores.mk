# two-core tests on the 384-lane build
TB_CORES_TESTS := cores_order cores_retry cores_kill cores_reset cores_queues cores_full

TESTS += $(addprefix tb_,$(TB_CORES_TESTS)) tb_cores_random

.PHONY: $(addprefix run-tb_,$(TB_CORES_TESTS)) run-tb_cores_random

$(addprefix run-tb_,$(TB_CORES_TESTS)): run-tb_%: $(TB_LARGE) vectors
	$(call tb_run,tb_$*,$(TB_LARGE),+test=$* +cycles=6000000)

# the random set runs on the shipped build, so its HARQ jobs are combined and decoded too; the
# binary's rule, with the build parameters, is in tb_harq.mk
TB_CORES_FULL_LARGE := $(BUILD)/tb_full_lanes384/Vuln_tb_top

run-tb_cores_random: $(TB_CORES_FULL_LARGE) vectors
	$(call tb_run,tb_cores_random,$(TB_CORES_FULL_LARGE),+test=vectors \
		+vectors=$(TB_BULK)/random.vec +select=all +cycles=8000000)
