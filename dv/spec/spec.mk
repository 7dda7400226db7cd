.PHONY: run-model_spec run-model_spec_harq_ncb

TESTS += model_spec model_spec_harq_ncb

run-model_spec:
	$(PYTHON) -m dv.spec.check

# a combining job whose Ncb differs from the previous transmission's
run-model_spec_harq_ncb:
	$(PYTHON) -m dv.spec.check --group soft_buffer_layout
