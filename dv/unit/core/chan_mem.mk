# channel memory with both load ports and both decoder reads against a reference of the bank rules

CHAN_MEM_BUILD := $(BUILD)/chan_mem
CHAN_MEM_LISTS := rtl/uln.f rtl/core/datapath.f rtl/chk/datapath_chk.f
CHAN_MEM_BENCH := dv/unit/datapath/bench_pkg.sv dv/unit/core/chan_mem_ref_pkg.sv \
  dv/unit/core/chan_mem_cores.sv dv/unit/core/chan_mem_bench.sv dv/unit/datapath/bench_verdict.sv \
  dv/unit/core/tb_chan_mem.sv
CHAN_MEM_SOURCES := $(CHAN_MEM_LISTS) $(shell cat $(CHAN_MEM_LISTS) 2>/dev/null) $(CHAN_MEM_BENCH)

# clash and the assertion of the bound checker that must stop it
CHAN_MEM_CLASHES := fill_comb_read:a_fill_comb_clash fill_comb_write:a_fill_comb_clash \
  fill_read_core:a_bank_read_clash fill_write_core:a_bank_written_while_read \
  fill_landing_core:a_bank_landing_while_read comb_landing_core:a_bank_landing_while_read \
  fill_landing_comb:a_fill_comb_clash comb_landing_fill:a_fill_comb_clash
# the combiner against a decoder read of the same bank
CHAN_MEM_COMB_CLASHES := comb_read_core:a_comb_read_clash comb_write_core:a_comb_written_while_read

TESTS += chan_mem_unit chan_mem_clash chan_mem_clash_comb

.PHONY: build-chan_mem_unit run-chan_mem_unit build-chan_mem_clash run-chan_mem_clash
.PHONY: build-chan_mem_clash_comb run-chan_mem_clash_comb

$(CHAN_MEM_BUILD)/Vtb_chan_mem: $(CHAN_MEM_SOURCES)
	@mkdir -p $(CHAN_MEM_BUILD)
	$(VERILATOR) $(VFLAGS) $(CHAN_MEM_BUILD) $(DATAPATH_VFLAGS) $(addprefix -f ,$(CHAN_MEM_LISTS)) \
	  $(CHAN_MEM_BENCH) --top-module tb_chan_mem \
	  > $(CHAN_MEM_BUILD).build.log 2>&1 || { tail -n 30 $(CHAN_MEM_BUILD).build.log; exit 1; }

build-chan_mem_unit build-chan_mem_clash build-chan_mem_clash_comb: $(CHAN_MEM_BUILD)/Vtb_chan_mem

run-chan_mem_unit: $(CHAN_MEM_BUILD)/Vtb_chan_mem
	set -o pipefail; $< +verilator+quiet $(UNIT_PLUSARGS) | tee $(CHAN_MEM_BUILD)/unit.log
	grep -qx PASS $(CHAN_MEM_BUILD)/unit.log

# the 32-lane bench alone, for the mutant rows
.PHONY: build-chan_mem_unit_l32 run-chan_mem_unit_l32
$(CHAN_MEM_BUILD)_l32/Vtb_chan_mem: $(CHAN_MEM_SOURCES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) $(DATAPATH_VFLAGS) -GLARGE=0 $(addprefix -f ,$(CHAN_MEM_LISTS)) \
	  $(CHAN_MEM_BENCH) --top-module tb_chan_mem \
	  > $(CHAN_MEM_BUILD)_l32.build.log 2>&1 || { tail -n 30 $(CHAN_MEM_BUILD)_l32.build.log; exit 1; }

build-chan_mem_unit_l32: $(CHAN_MEM_BUILD)_l32/Vtb_chan_mem

run-chan_mem_unit_l32: $(CHAN_MEM_BUILD)_l32/Vtb_chan_mem
	set -o pipefail; $< +verilator+quiet $(UNIT_PLUSARGS) | tee $(CHAN_MEM_BUILD)_l32/unit.log
	grep -qx PASS $(CHAN_MEM_BUILD)_l32/unit.log

# $(1) clash:property pairs, $(2) log prefix; each clash must end the run on that property
define chan_mem_clash_runs
	@failed=0; for pair in $(1); do \
	  clash=$${pair%%:*}; property=$${pair#*:}; log=$(CHAN_MEM_BUILD)/$(2)_$$clash.log; \
	  $< +verilator+quiet +clash=$$clash > $$log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] && grep -q "Assertion failed in .*\.$$property" $$log; then \
	    echo "clash $$clash: stopped by $$(grep -o 'Assertion failed in [^:]*' $$log | head -n 1)"; \
	  else \
	    echo "FAIL: clash $$clash not stopped by $$property (exit $$status)"; tail -n 3 $$log; failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo PASS; else exit 1; fi
endef

run-chan_mem_clash: $(CHAN_MEM_BUILD)/Vtb_chan_mem
	$(call chan_mem_clash_runs,$(CHAN_MEM_CLASHES),clash)

run-chan_mem_clash_comb: $(CHAN_MEM_BUILD)/Vtb_chan_mem
	$(call chan_mem_clash_runs,$(CHAN_MEM_COMB_CLASHES),clash_comb)
