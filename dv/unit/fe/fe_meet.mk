# front-end tests that place two requests on one cycle. They run on the 8-slot build of the unit
# bench, and the lock test drives the job table and the HARQ lock on their own.

FE_MEET_TESTS := fe_harq_clear_meet fe_irq_ack_meet fe_error_clear_meet fe_abort_commit_meet \
	fe_abort_copy_meet fe_abort_error_meet fe_harq_full_clear_meet fe_cpl_cons_meet

TESTS += $(FE_MEET_TESTS) harq_lock_meet

.PHONY: $(addprefix run-,$(FE_MEET_TESTS)) run-harq_lock_meet
$(addprefix run-,$(FE_MEET_TESTS)): run-%: $(BUILD)/fe_unit/slots8/Vuln_job_fe_tb
	set -o pipefail; $< +verilator+seed+1 +test=$* $(UNIT_PLUSARGS) | tee $(BUILD)/fe_unit/$*.log
	grep -qx PASS $(BUILD)/fe_unit/$*.log

HARQ_LOCK_MEET_BUILD := $(BUILD)/harq_lock_meet
HARQ_LOCK_MEET_TB := dv/unit/fe/uln_harq_lock_tb.sv
HARQ_LOCK_MEET_SOURCES := rtl/uln.f rtl/fe/fe.f $(shell cat rtl/uln.f rtl/fe/fe.f 2>/dev/null) \
	$(HARQ_LOCK_MEET_TB) rtl/fe/fe_lint.vlt

$(HARQ_LOCK_MEET_BUILD)/Vuln_harq_lock_tb: $(HARQ_LOCK_MEET_SOURCES)
	@mkdir -p $(HARQ_LOCK_MEET_BUILD)
	$(VERILATOR) $(VFLAGS) $(HARQ_LOCK_MEET_BUILD) rtl/fe/fe_lint.vlt -f rtl/uln.f -f rtl/fe/fe.f \
	  $(HARQ_LOCK_MEET_TB) --top-module uln_harq_lock_tb -CFLAGS -O0 -o Vuln_harq_lock_tb \
	  > $(HARQ_LOCK_MEET_BUILD)/build.log 2>&1 || { tail -n 30 $(HARQ_LOCK_MEET_BUILD)/build.log; exit 1; }

run-harq_lock_meet: $(HARQ_LOCK_MEET_BUILD)/Vuln_harq_lock_tb
	set -o pipefail; $< +verilator+seed+1 $(UNIT_PLUSARGS) | tee $(HARQ_LOCK_MEET_BUILD)/run.log
	grep -qx PASS $(HARQ_LOCK_MEET_BUILD)/run.log
