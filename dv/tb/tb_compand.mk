TB_COMPAND_CASES := $(TB_CASES)/compand.vec

.PHONY: compand-cases
compand-cases: $(TB_COMPAND_CASES)

$(TB_COMPAND_CASES) &: $(MODEL_SRC) $(MODEL_SCHEDULE)
	$(PYTHON) -m dv.model.compand_cases --out $(TB_CASES)

TB_COMPAND_TESTS := compand_combine compand_third compand_midbuffer compand_filler compand_saturated \
	compand_unused compand_format_change compand_regs

TESTS += $(addprefix tb_,$(TB_COMPAND_TESTS)) tb_compand_regs_bare
COV_SMALL_TESTS += $(addprefix tb_,$(TB_COMPAND_TESTS))
COV_BARE_TESTS += tb_compand_regs_bare

.PHONY: $(addprefix run-tb_,$(TB_COMPAND_TESTS)) run-tb_compand_regs_bare

$(addprefix run-tb_,$(TB_COMPAND_TESTS)): run-tb_%: $(TB_SMALL) compand-cases $(MODEL_CODE_SIZES)
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$*)

# CAPABILITY.COMPAND reads 0 without the HARQ combiner
run-tb_compand_regs_bare: $(TB_BARE_SMALL) $(MODEL_CODE_SIZES)
	$(call tb_run,tb_compand_regs_bare,$(TB_BARE_SMALL),+test=compand_regs)
