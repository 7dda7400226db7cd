MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRC := $(wildcard $(MODEL_DIR)/*.py)
# vectors follow the layer order of the generated schedule once it exists
MODEL_SCHEDULE := $(wildcard rtl/core/uln_code_schedule.txt)
MODEL_CASES := $(addprefix dv/tests/cases/,encode.vec lanes32.vec lanes32.blk lanes32.rr large.vec large.blk large.rr)
# lifting sizes, their sets and base graph sizes that the top-level testbench and the core and
# shifter unit benches read at every run
MODEL_CODE_SIZES := $(MODEL_BUILD)/code_sizes.txt

.PHONY: vectors model-cases fer harq-gain model-tune model-retry run-model_check run-model_compand

TESTS += model_check
TESTS += model_compand

vectors: $(MODEL_BUILD)/vectors/.done

$(MODEL_BUILD)/vectors/.done: $(MODEL_SRC) $(MODEL_SCHEDULE)
	@mkdir -p $(MODEL_BUILD)/vectors
	$(PYTHON) -m dv.model.gen --set bulk --out $(MODEL_BUILD)/vectors
	@touch $@

model-cases: $(MODEL_CASES)

$(MODEL_CODE_SIZES): $(MODEL_DIR)/code.py
	@mkdir -p $(dir $@)
	$(PYTHON) -m dv.model.code --out $@

$(MODEL_CASES) &: $(MODEL_SRC) $(MODEL_SCHEDULE)
	$(PYTHON) -m dv.model.gen --set cases --out dv/tests/cases

run-model_check:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) -m dv.model.check

run-model_compand:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) -m dv.model.compand_check

fer:
	@mkdir -p $(MODEL_BUILD)
	set -o pipefail; $(PYTHON) -m dv.model.fer fer --jobs $(JOBS) | tee $(MODEL_BUILD)/fer.txt

harq-gain:
	@mkdir -p $(MODEL_BUILD)
	set -o pipefail; $(PYTHON) -m dv.model.fer harq-gain --jobs $(JOBS) | tee $(MODEL_BUILD)/harq_gain.txt

model-tune:
	@mkdir -p $(MODEL_BUILD)
	set -o pipefail; $(PYTHON) -m dv.model.fer tune --jobs $(JOBS) | tee $(MODEL_BUILD)/tune.txt

model-retry:
	@mkdir -p $(MODEL_BUILD)
	set -o pipefail; $(PYTHON) -m dv.model.fer retry --jobs $(JOBS) | tee $(MODEL_BUILD)/retry.txt
