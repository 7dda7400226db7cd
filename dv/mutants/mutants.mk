# every row of dv/mutants/mutants.tsv on its own copy of the tree, rows side by side
MUTANTS_JOBS ?= $(JOBS)
MUTANTS_ROW_JOBS ?= 2
MUTANTS_TIMEOUT ?= 1200

# the copies are taken once the shared case files in the tree are made; the + hands the jobserver
# to the script, whose rows then share the processors with other goals
.PHONY: mutants
mutants:
	$(test_shared)
	+$(PYTHON) scripts/mutants.py --work $(BUILD)/mutants run --jobs $(MUTANTS_JOBS) \
	  --row-jobs $(MUTANTS_ROW_JOBS) --timeout $(MUTANTS_TIMEOUT)
MUTANTS_IN_CI := 1
