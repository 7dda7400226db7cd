VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD := $(BUILD)/coverage
COV_EXCLUDE := dv/coverage/exclude.txt
COV_TARGET := 90

# top-level tests on the 32-lane builds
COV_SMALL_TESTS = $(addprefix tb_,$(TB_SMALL_TESTS) $(TB_DIRECTED_SMALL)) tb_cases \
	$(addprefix tb_corner_,$(TB_CORNERS)) tb_encode_none tb_harq_none \
	$(addprefix tb_,$(TB_ENCODE_TESTS) $(TB_HARQ_TESTS))

# one 384-lane build only, because the 384-lane builds are the slowest step
COV_LARGE_TESTS ?= tb_large tb_multiblock

COV_TESTS ?= $(COV_SMALL_TESTS) $(COV_LARGE_TESTS)
COV_LEFT_OUT = $(filter-out $(COV_TESTS),$(filter tb_%,$(TESTS)))

.PHONY: coverage

# the runs share the model vectors of the parent build and keep their own instrumented builds
coverage: vectors
	@mkdir -p $(COV_BUILD)/logs
	@rm -f $(COV_BUILD)/results.txt
	@for t in $(COV_TESTS); do \
	  rm -f $(COV_BUILD)/$$t/coverage.dat; \
	  if $(MAKE) --no-print-directory COVERAGE=1 BUILD=$(COV_BUILD) MODEL_BUILD=$(MODEL_BUILD) \
	      TB_BULK=$(TB_BULK) run-$$t > $(COV_BUILD)/logs/$$t.log 2>&1; then \
	    status=pass; \
	  elif echo " $(KNOWN_FAILING) " | grep -q " $$t "; then \
	    status=known_failing; \
	  else \
	    status=fail; tail -n 20 $(COV_BUILD)/logs/$$t.log; \
	  fi; \
	  if [ $$status = pass ] && [ ! -s $(COV_BUILD)/$$t/coverage.dat ]; then status=no_data; fi; \
	  echo "$$t $$status" | tee -a $(COV_BUILD)/results.txt; \
	done
	@data=$$(awk '$$2 == "pass" { print "$(COV_BUILD)/" $$1 "/coverage.dat" }' \
	  $(COV_BUILD)/results.txt); \
	[ -n "$$data" ] || { echo "ERROR: no test produced coverage data"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$data
	@$(PYTHON) dv/coverage/report.py --merged $(COV_BUILD)/merged.dat \
		--results $(COV_BUILD)/results.txt --exclude $(COV_EXCLUDE) \
		--out $(COV_BUILD) --tool $(VERILATOR_COVERAGE) --target $(COV_TARGET) --left-out "$(COV_LEFT_OUT)"
	@rm -rf $(COV_BUILD)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 \
		$(COV_BUILD)/rtl.dat > /dev/null
	@echo "summary: $(COV_BUILD)/summary.txt, uncovered blocks: $(COV_BUILD)/missed_blocks.txt"
