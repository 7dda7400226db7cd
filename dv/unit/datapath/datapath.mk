DATAPATH_BUILD := $(BUILD)/datapath
DATAPATH_LISTS := rtl/uln.f rtl/core/datapath.f rtl/chk/datapath_chk.f
DATAPATH_SOURCES := $(DATAPATH_LISTS) $(shell cat $(DATAPATH_LISTS) 2>/dev/null)
DATAPATH_SYNTH_LANES := 32

# the channel bench shares the channel memory reference and the memories of both cores with the
# core unit bench, and every bench shares the error count, the clock and the verdict
DATAPATH_REF_chan := dv/unit/core/chan_mem_ref_pkg.sv dv/unit/core/chan_mem_cores.sv
DATAPATH_COMMON := dv/unit/datapath/bench_pkg.sv dv/unit/datapath/bench_clock.sv \
  dv/unit/datapath/bench_verdict.sv
DATAPATH_TB := dv/unit/datapath/tb_datapath.sv

# the shifter bench takes its lifting sizes from the model's code sizes file through the top-level
# testbench's loader
DATAPATH_REF_shifter := dv/tb/uln_tb_code_pkg.sv
DATAPATH_DPI_shifter := dv/tb/uln_tb_dpi.c include/uln_regs.h
DATAPATH_RUN_shifter := $(MODEL_CODE_SIZES)
DATAPATH_ARGS_shifter := +code_sizes=$(MODEL_CODE_SIZES)

# seed of each 32-lane bench, the 384-lane bench taking the seed 10 above
DATAPATH_SEED_shifter := 1
DATAPATH_SEED_cnu := 2
DATAPATH_SEED_chan := 3

# keep lane loops rolled and skip C++ optimisation because the compile outlasts these short runs
DATAPATH_VFLAGS := --unroll-count 4 -CFLAGS -O0 -CFLAGS -I$(CURDIR)/include

TESTS += datapath_shifter datapath_cnu datapath_chan

.PHONY: run-datapath_shifter run-datapath_cnu run-datapath_chan synth-datapath
.PHONY: build-datapath_shifter build-datapath_cnu build-datapath_chan

# one testbench runs the bench of a unit at 32 and at 384 lanes side by side, and the _l32 builds of
# the mutant runs leave the large one out
# $(1) unit, $(2) build name, $(3) verilator options
define datapath_test
$(DATAPATH_BUILD)/$(2)/Vtb_datapath_$(1): $(DATAPATH_SOURCES) $(DATAPATH_REF_$(1)) $(DATAPATH_DPI_$(1)) \
    $(DATAPATH_COMMON) dv/unit/datapath/datapath_$(1)_bench.sv $(DATAPATH_TB)
	@mkdir -p $(DATAPATH_BUILD)
	$(VERILATOR) $(VFLAGS) $(DATAPATH_BUILD)/$(2) $(DATAPATH_VFLAGS) $(3) $(addprefix -f ,$(DATAPATH_LISTS)) \
	  $(DATAPATH_COMMON) $(DATAPATH_REF_$(1)) dv/unit/datapath/datapath_$(1)_bench.sv $(DATAPATH_TB) \
	  $(filter %.c,$(DATAPATH_DPI_$(1))) \
	  -DDATAPATH_BENCH=datapath_$(1)_bench -GSEED=$(DATAPATH_SEED_$(1)) --top-module tb_datapath \
	  -o Vtb_datapath_$(1) > $(DATAPATH_BUILD)/$(2).build.log 2>&1 \
	  || { tail -n 30 $(DATAPATH_BUILD)/$(2).build.log; exit 1; }

build-datapath_$(2): $(DATAPATH_BUILD)/$(2)/Vtb_datapath_$(1)

run-datapath_$(2): $(DATAPATH_BUILD)/$(2)/Vtb_datapath_$(1) $(DATAPATH_RUN_$(1))
	set -o pipefail; $$< +verilator+quiet $(DATAPATH_ARGS_$(1)) $(UNIT_PLUSARGS) | tee $(DATAPATH_BUILD)/$(2).log
	grep -qx PASS $(DATAPATH_BUILD)/$(2).log
endef

$(foreach unit,shifter cnu chan,$(eval $(call datapath_test,$(unit),$(unit))))
$(foreach unit,shifter cnu chan,$(eval $(call datapath_test,$(unit),$(unit)_l32,-GLARGE=0)))
.PHONY: $(foreach unit,shifter cnu chan,run-datapath_$(unit)_l32 build-datapath_$(unit)_l32)

# generic synthesis of the two widest blocks, failing on any latch or netlist problem
synth-datapath:
	@mkdir -p $(DATAPATH_BUILD)/synth
	set -e; for top in uln_qc_shifter uln_cnu_min; do \
	  $(YOSYS) -q -l $(DATAPATH_BUILD)/synth/$$top.log -p "read_slang -G LANES=$(DATAPATH_SYNTH_LANES) \
	    --top $$top $(shell cat rtl/uln.f rtl/core/datapath.f); synth -top $$top; check -assert; \
	    select -assert-none t:\$$_DLATCH* t:\$$dlatch* t:\$$adlatch*; \
	    tee -o $(DATAPATH_BUILD)/synth/$$top.stat stat"; \
	  echo "$$top at $(DATAPATH_SYNTH_LANES) lanes:"; \
	  grep -E "^ +[0-9]+ +(cells|[$$])" $(DATAPATH_BUILD)/synth/$$top.stat; \
	done
