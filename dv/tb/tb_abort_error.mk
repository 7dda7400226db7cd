# an abort and an error response of one job swept across each other, one sweep per error source

TB_ABORT_ERROR_SOURCES := llr llr_beats payload harq_read harq_write

TESTS += $(addprefix tb_abort_error_,$(TB_ABORT_ERROR_SOURCES))
COV_SMALL_TESTS += $(addprefix tb_abort_error_,$(TB_ABORT_ERROR_SOURCES))

.PHONY: $(addprefix run-tb_abort_error_,$(TB_ABORT_ERROR_SOURCES))

$(addprefix run-tb_abort_error_,$(TB_ABORT_ERROR_SOURCES)): run-tb_abort_error_%: $(TB_SMALL) model-cases harq-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_abort_error_$*,$(TB_SMALL),+test=abort_error_$*)
	@grep '^abort and error' $(BUILD)/tb_abort_error_$*/sim.log
