# decode and encode results merged onto one done port with the sink throttled, against a
# scoreboard of what each source handed over

TESTS += done_arb_unit

DONE_ARB_FILES := rtl/seg/uln_done_arb.sv rtl/chk/uln_done_arb_chk.sv rtl/chk/uln_done_arb_bind.sv \
  dv/unit/seg/tb_done_arb.sv
DONE_ARB_SEEDS := 1 2 3

.PHONY: run-done_arb_unit build-done_arb_unit

build-done_arb_unit: $(BUILD)/done_arb_unit/Vtb

$(BUILD)/done_arb_unit/Vtb: rtl/uln.f $(shell cat rtl/uln.f 2>/dev/null) $(DONE_ARB_FILES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) -f rtl/uln.f $(DONE_ARB_FILES) --top-module tb_done_arb -o Vtb \
	  > $(dir $@)build.log 2>&1 || { tail -n 30 $(dir $@)build.log; exit 1; }

run-done_arb_unit: $(BUILD)/done_arb_unit/Vtb
	@for seed in $(DONE_ARB_SEEDS); do \
	  log=$(BUILD)/done_arb_unit/seed$$seed.log; \
	  $< +seed=$$seed > $$log 2>&1; status=$$?; \
	  grep -E "^(results|FAIL)" $$log | head -n 5; \
	  if [ $$status -ne 0 ] || ! grep -qx PASS $$log; then \
	    echo "FAIL: done_arb_unit seed $$seed (exit $$status, log $$log)"; exit 1; fi; \
	done; echo "PASS done_arb_unit"
