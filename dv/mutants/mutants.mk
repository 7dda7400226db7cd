# every row of dv/mutants/mutants.tsv on its own copy of the tree, rows side by side
# Below 8 processors each row compiles with one job, so no more compiles run than there are
# processors. MUTANTS_JOBS is capped by the jobserver of the calling make as well.
MUTANTS_ROW_JOBS ?= $(if $(filter 1 2 3 4 5 6 7,$(NPROC)),1,2)
MUTANTS_JOBS ?= $(if $(filter 1,$(MUTANTS_ROW_JOBS)),$(NPROC),$(shell expr $(NPROC) / $(MUTANTS_ROW_JOBS)))
MUTANTS_TIMEOUT ?= 1200
MUTANTS_ARGS = --jobs $(MUTANTS_JOBS) --row-jobs $(MUTANTS_ROW_JOBS) --timeout $(MUTANTS_TIMEOUT)

# the copies are taken once the shared case files in the tree are made; the + hands the jobserver
# to the script, whose rows then share the processors with other goals
.PHONY: mutants mutants-all mutants-check
mutants-check:
	$(PYTHON) scripts/mutants.py check

mutants: mutants-check
	$(test_shared)
	+$(PYTHON) scripts/mutants.py --work $(BUILD)/mutants run $(MUTANTS_ARGS)

# every row runs again and its kill is recorded anew
mutants-all: mutants-check
	$(test_shared)
	+$(PYTHON) scripts/mutants.py --work $(BUILD)/mutants run --all $(MUTANTS_ARGS)
MUTANTS_IN_CI := 1
