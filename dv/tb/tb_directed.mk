# directed top-level cases, one test per case item of run_directed

TB_DIRECTED_SMALL := r13_reuse r13_old_in_slot seq_wrap irq_saturation abort_error_cycle ncb_filler \
	harq_record_window high_addr
TB_DIRECTED_LARGE := rw_error_cycle short_g

TESTS += $(addprefix tb_,$(TB_DIRECTED_SMALL) $(TB_DIRECTED_LARGE))

.PHONY: $(addprefix run-tb_,$(TB_DIRECTED_SMALL) $(TB_DIRECTED_LARGE))

$(addprefix run-tb_,$(TB_DIRECTED_SMALL)): run-tb_%: $(TB_SMALL) model-cases vectors harq-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$*)

# the encodes of tb_high_addr come from the encode case set
run-tb_high_addr: encode-cases

# both need blocks of more than one code block, which the 32-lane build cannot decode
$(addprefix run-tb_,$(TB_DIRECTED_LARGE)): run-tb_%: $(TB_LARGE) model-cases vectors $(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_LARGE),+test=$*)
