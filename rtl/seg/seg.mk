# segmentation calculator, decode sequencer and concatenator

TESTS += seg_crc_unit seg_calc_unit seg_chain_unit

SEG_LISTS := rtl/uln.f rtl/seg/seg.f rtl/chk/seg_chk.f
SEG_SOURCES := -f rtl/uln.f rtl/core/uln_code_rom_pkg.sv -f rtl/seg/seg.f -f rtl/chk/seg_chk.f
SEG_DEPS = $(SEG_LISTS) $(shell cat $(SEG_LISTS) 2>/dev/null) rtl/core/uln_code_rom_pkg.sv
SEG_CHAIN_CORES ?= 2

.PHONY: run-seg_crc_unit run-seg_calc_unit run-seg_chain_unit
.PHONY: build-seg_crc_unit build-seg_calc_unit build-seg_chain_unit

build-seg_crc_unit: $(BUILD)/seg_crc_unit/Vtb
build-seg_calc_unit: $(BUILD)/seg_calc_unit/Vtb
build-seg_chain_unit: $(BUILD)/seg_chain_unit/Vtb

$(BUILD)/seg_crc_unit/Vtb: rtl/seg/uln_crc.sv dv/unit/seg/tb_seg_crc.sv
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) rtl/seg/uln_crc.sv dv/unit/seg/tb_seg_crc.sv --top-module tb_seg_crc -o Vtb

$(BUILD)/seg_calc_unit/Vtb: $(SEG_DEPS) dv/unit/seg/tb_seg_calc.sv
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) $(SEG_SOURCES) dv/unit/seg/tb_seg_calc.sv --top-module tb_seg_calc -o Vtb

$(BUILD)/seg_chain_unit/Vtb: $(SEG_DEPS) dv/unit/seg/tb_seg_chain.sv
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) $(SEG_SOURCES) dv/unit/seg/tb_seg_chain.sv \
	  --top-module tb_seg_chain -GNUM_CORES=$(SEG_CHAIN_CORES) -o Vtb

# parallel CRC with byte tails against a bit-serial loop
run-seg_crc_unit: $(BUILD)/seg_crc_unit/Vtb
	set -o pipefail; $< | tee $(BUILD)/seg_crc_unit/run.log
	grep -q '^PASS' $(BUILD)/seg_crc_unit/run.log

# parameters of every job against py3gpp's segmentation and the rate-matching formulas
run-seg_calc_unit: $(BUILD)/seg_calc_unit/Vtb
	$(PYTHON) dv/unit/seg/seg_cases.py --seed 1 --out $(BUILD)/seg_calc_unit/cases.txt
	set -o pipefail; $< +cases=$(BUILD)/seg_calc_unit/cases.txt $(UNIT_PLUSARGS) | tee $(BUILD)/seg_calc_unit/run.log
	grep -q '^PASS' $(BUILD)/seg_calc_unit/run.log

# calculator, sequencer and concatenator with stand-in cores, fill path and memory, once with
# random backpressure, once at full rate for the payload rate check, and once with the first
# job after reset killed at dispatch
run-seg_chain_unit: $(BUILD)/seg_chain_unit/Vtb
	$(PYTHON) dv/unit/seg/chain_cases.py --seed 1 --jobs 80 --out $(BUILD)/seg_chain_unit/cases.txt
	set -o pipefail; $< +cases=$(BUILD)/seg_chain_unit/cases.txt $(UNIT_PLUSARGS) | tee $(BUILD)/seg_chain_unit/run.log
	grep -q '^PASS' $(BUILD)/seg_chain_unit/run.log
	set -o pipefail; $< +cases=$(BUILD)/seg_chain_unit/cases.txt +fast $(UNIT_PLUSARGS) | tee $(BUILD)/seg_chain_unit/fast.log
	grep -q '^PASS' $(BUILD)/seg_chain_unit/fast.log
	$(PYTHON) dv/unit/seg/chain_cases.py --seed 2 --jobs 6 --first-kill 101 \
	  --out $(BUILD)/seg_chain_unit/first_kill.txt
	set -o pipefail; $< +cases=$(BUILD)/seg_chain_unit/first_kill.txt $(UNIT_PLUSARGS) | tee $(BUILD)/seg_chain_unit/first_kill.log
	grep -q '^PASS' $(BUILD)/seg_chain_unit/first_kill.log
