# SymbiYosys proofs at small sizes, each task of a proof run into its own folder

# the top Makefile includes this file, so it is read once also when named with -f
ifndef FORMAL_MK
FORMAL_MK := 1

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proofs, their .sby files and tasks
FORMAL_SBY_cnu_min := cnu_min
FORMAL_TASKS_cnu_min := lanes4 lanes1
FORMAL_SBY_cnu_upd := cnu_upd
FORMAL_TASKS_cnu_upd := lanes4 lanes1
FORMAL_SBY_rr_accum := rr_accum
FORMAL_TASKS_rr_accum := lanes4 lanes1
FORMAL_SBY_core_issue := core_issue
FORMAL_TASKS_core_issue := lanes4 lanes1
FORMAL_SBY_fe_cons := fe_fetch
FORMAL_TASKS_fe_cons := cons
FORMAL_SBY_fe_slot := fe_fetch
FORMAL_TASKS_fe_slot := slot
FORMAL_SBY_fe_posted := fe_fetch
FORMAL_TASKS_fe_posted := posted
FORMAL_SBY_fe_entry := fe_fetch
FORMAL_TASKS_fe_entry := entry
FORMAL_SBY_fe_handoff := fe_fetch
FORMAL_TASKS_fe_handoff := handoff
FORMAL_SBY_fe_owner := fe_records
FORMAL_TASKS_fe_owner := owner
FORMAL_SBY_fe_ring := fe_records
FORMAL_TASKS_fe_ring := ring
FORMAL_SBY_fe_content := fe_records
FORMAL_TASKS_fe_content := content
FORMAL_SBY_fe_progress := fe_records
FORMAL_TASKS_fe_progress := progress
FORMAL_SBY_fe_overrule := fe_records
FORMAL_TASKS_fe_overrule := overrule
FORMAL_SBY_harq_lock := harq_lock
FORMAL_TASKS_harq_lock := prove
FORMAL_SBY_harq_lock_order := harq_lock
FORMAL_TASKS_harq_lock_order := order
FORMAL_SBY_harq_lock_hold := harq_lock
FORMAL_TASKS_harq_lock_hold := abort_hold
FORMAL_SBY_harq_lock_refused := harq_lock
FORMAL_TASKS_harq_lock_refused := refused
FORMAL_SBY_harq_pass := harq_pass
FORMAL_TASKS_harq_pass := lanes4 lanes1
FORMAL_SBY_harq_pass_beats := harq_pass
FORMAL_TASKS_harq_pass_beats := lanes66
FORMAL_SBY_llr_scale := llr_scale
FORMAL_TASKS_llr_scale := prove

# a test must finish within two minutes of processor time, the rest run under make formal only
FORMAL_TEST_LIMIT := 120
FORMAL_LONG_LIMIT := 1800
FORMAL_WALL_MIN := 3600
FORMAL_TESTS := cnu_min cnu_upd rr_accum core_issue fe_cons fe_slot fe_entry fe_handoff \
  fe_owner fe_ring fe_progress
# pdr on the abort-over-bus-kill check took 111 s alone, too close to the test limit
FORMAL_ONLY := fe_content fe_posted fe_overrule
FORMAL_TESTS += harq_lock
FORMAL_TESTS += harq_pass llr_scale
FORMAL_ONLY += harq_pass_beats harq_lock_order harq_lock_hold harq_lock_refused
FORMAL_ALL := $(FORMAL_TESTS) $(FORMAL_ONLY)
$(foreach proof,$(FORMAL_TESTS),$(eval FORMAL_LIMIT_$(proof) := $(FORMAL_TEST_LIMIT)))
$(foreach proof,$(FORMAL_ONLY),$(eval FORMAL_LIMIT_$(proof) := $(FORMAL_LONG_LIMIT)))
# pdr on the lock model took from half a minute alone to 13 minutes on a loaded machine, with
# identical runs an order of magnitude apart, so its test gets the long limit
FORMAL_LIMIT_harq_lock := $(FORMAL_LONG_LIMIT)
# pdr on the slot and hand-off checks took from half a minute to three and to nearly five minutes
# on models that differed only in the names of harness nets, so their tests get the long limit too
FORMAL_LIMIT_fe_slot := $(FORMAL_LONG_LIMIT)
FORMAL_LIMIT_fe_handoff := $(FORMAL_LONG_LIMIT)
# pdr on the 66-lane pass with its expansion, compression and five write-back entries passed in
# 1,993 s of wall-clock time alone, at the edge of the long limit, so it gets twice that
FORMAL_LIMIT_harq_pass_beats := 3600
# pdr on the refusal checks of the lock model took 33 s and 41 s alone, and ran past the long limit
# in a run of .ci/run on six loaded processors, so it gets twice that too
FORMAL_LIMIT_harq_lock_refused := 3600

TESTS += $(addprefix formal_,$(FORMAL_TESTS))

.PHONY: formal $(addprefix run-formal_,$(FORMAL_ALL))

# one sby task, whose verdict line goes to its .result file. The limit is processor time of each
# solver process, so that a loaded machine does not fail a proof. A stalled one is stopped after
# four times as much wall-clock time, but never before FORMAL_WALL_MIN, because under a CI load of
# about 30 on 8 processors a solver gets a quarter of one and 480 s stopped two-minute tasks. A
# failed pdr run leaves only an aiger witness, so the trace is replayed with the yosys simulator,
# which is much faster here than the smt replay. Slang's errors, such as a $error at elaboration,
# reach only the model's own log, so they are printed from there.
define formal_task
.PHONY: formal-task_$(1)_$(2)
formal-task_$(1)_$(2):
	@mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_BUILD)/$(1)_$(2).result
	@if [ ! -f formal/$(FORMAL_SBY_$(1)).sby ]; then \
	  echo "FAIL: formal_$(1) $(2): no proof file" | tee $(FORMAL_BUILD)/$(1)_$(2).result; exit 1; fi
	@dir=$(FORMAL_BUILD)/$(1)_$(2); \
	start=$$$$(date +%s); \
	( ulimit -t $(FORMAL_LIMIT_$(1)); timeout $$$$(( 4 * $(FORMAL_LIMIT_$(1)) > $(FORMAL_WALL_MIN) ? 4 * $(FORMAL_LIMIT_$(1)) : $(FORMAL_WALL_MIN) )) \
	  $(SBY) -f -d $$$$dir formal/$(FORMAL_SBY_$(1)).sby $(2) > $$$$dir.log 2>&1 ); status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$status -eq 0 ] && grep -q "DONE (PASS" $$$$dir.log; then \
	  echo "formal_$(1) $(2): PASS in $$$$seconds s" | tee $(FORMAL_BUILD)/$(1)_$(2).result; \
	else \
	  if [ $$$$status -eq 124 ]; then reason="no result within $$$$seconds s"; \
	  elif [ $$$$status -ne 0 ] && [ $$$$status -ne 2 ] && ! grep -q "DONE (" $$$$dir.log; then \
	    reason="stopped with exit $$$$status, a solver may have used its $(FORMAL_LIMIT_$(1)) s"; \
	  else reason=$$$$(grep -o "DONE ([A-Z]*" $$$$dir.log | tail -n 1 | cut -c7-); fi; \
	  grep -E "failed assertion|Assert failed|ERROR|error:" $$$$dir.log | head -n 5; \
	  grep -s -A 2 ": error: " $$$$dir/model/design.log | head -n 9; \
	  if [ -f $$$$dir/engine_0/trace.aiw ]; then \
	    yosys-witness aiw2yw $$$$dir/engine_0/trace.aiw $$$$dir/model/design_aiger.ywa \
	      $$$$dir/trace.yw > /dev/null && \
	    $(YOSYS) -q -p "read_rtlil $$$$dir/model/design_prep.il; \
	      sim -r $$$$dir/trace.yw -vcd $$$$dir/trace.vcd -hdlname" 2>&1 | head -n 5; \
	    echo "trace: $$$$dir/trace.vcd"; \
	  elif [ -f $$$$dir/engine_0/trace.vcd ]; then \
	    echo "trace: $$$$dir/engine_0/trace.vcd"; \
	  fi; \
	  echo "FAIL: formal_$(1) $(2): $$$${reason:-no result} after $$$$seconds s, log in $$$$dir.log" \
	    | tee $(FORMAL_BUILD)/$(1)_$(2).result; \
	  exit 1; \
	fi
endef

# a proof passes when every one of its tasks left a PASS verdict; the tasks are its prerequisites,
# so make -j runs them side by side
define formal_proof
$(foreach task,$(FORMAL_TASKS_$(1)),$(eval $(call formal_task,$(1),$(task))))
run-formal_$(1): $(foreach task,$(FORMAL_TASKS_$(1)),formal-task_$(1)_$(task))
	@if [ -z "$(FORMAL_TASKS_$(1))" ]; then echo "FAIL: formal_$(1): no task"; exit 1; fi
	@for task in $(FORMAL_TASKS_$(1)); do \
	  result=$(FORMAL_BUILD)/$(1)_$$$$task.result; \
	  grep -q "PASS in" $$$$result 2>/dev/null || { echo "FAIL: formal_$(1) $$$$task: no pass in $$$$result"; exit 1; }; \
	done; echo PASS
endef

$(foreach proof,$(FORMAL_ALL),$(eval $(call formal_proof,$(proof))))

# every proof runs, the long ones first, and the target fails when any task did not pass
FORMAL_TASK_TARGETS = $(foreach proof,$(FORMAL_ONLY) $(FORMAL_TESTS),$(addprefix formal-task_$(proof)_,$(FORMAL_TASKS_$(proof))))
FORMAL_RESULTS = $(foreach proof,$(FORMAL_ALL),$(addprefix $(FORMAL_BUILD)/$(proof)_,$(addsuffix .result,$(FORMAL_TASKS_$(proof)))))
FORMAL_NO_TASK = $(foreach proof,$(FORMAL_ALL),$(if $(FORMAL_TASKS_$(proof)),,$(proof)))

formal:
	@$(MAKE) --no-print-directory -k $(FORMAL_TASK_TARGETS); true
	@failed="$(strip $(FORMAL_NO_TASK))"; \
	for result in $(FORMAL_RESULTS); do \
	  grep -q "PASS in" $$result 2>/dev/null || failed="$$failed $$(basename $$result .result)"; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed"; exit 1; fi; \
	echo "formal: $(words $(FORMAL_RESULTS)) tasks of $(words $(FORMAL_ALL)) proofs passed"

endif
