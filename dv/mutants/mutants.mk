# every row of dv/mutants/mutants.tsv on its own copy of the tree, rows side by side
MUTANTS_JOBS ?= $(JOBS)
MUTANTS_ROW_JOBS ?= 2
MUTANTS_TIMEOUT ?= 1200

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py --work $(BUILD)/mutants run --jobs $(MUTANTS_JOBS) \
	  --row-jobs $(MUTANTS_ROW_JOBS) --timeout $(MUTANTS_TIMEOUT)
MUTANTS_IN_CI := 1
