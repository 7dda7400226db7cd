# a HARQ job killed before the holder of its process completes, and the holder's record after it

TB_KILL_ORDER_TESTS := $(addprefix kill_order_,waiting pending combining between alone later_first)

TESTS += $(addprefix tb_,$(TB_KILL_ORDER_TESTS))
COV_SMALL_TESTS += $(addprefix tb_,$(TB_KILL_ORDER_TESTS))

.PHONY: $(addprefix run-tb_,$(TB_KILL_ORDER_TESTS))

$(addprefix run-tb_,$(TB_KILL_ORDER_TESTS)): run-tb_%: $(TB_SMALL) model-cases harq-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$*)
