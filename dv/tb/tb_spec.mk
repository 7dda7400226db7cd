# top-level cases written from the interface specification

TB_SPEC_TESTS := spec_slot_limit spec_arb_carry spec_disabled_ring spec_fetch_drop \
	spec_harq_invalid_first spec_irq_disabled spec_abort_fetch spec_cycles \
	spec_harq_wait_kill spec_harq_inv_positions spec_harq_ring_wait spec_abort_write_held \
	spec_harq_wait_order spec_min_rings spec_harq_opcode_order spec_abort_finished \
	spec_record_hold spec_quiesce_fetch spec_reset_state spec_enable_rewrite

TESTS += $(addprefix tb_,$(TB_SPEC_TESTS))

.PHONY: $(addprefix run-tb_,$(TB_SPEC_TESTS))

$(addprefix run-tb_,$(TB_SPEC_TESTS)): run-tb_%: $(TB_SMALL) model-cases harq-cases
	$(call tb_run,tb_$*,$(TB_SMALL),+test=$*)

