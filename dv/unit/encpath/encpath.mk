# encode path against the bit-true model, through the real data mover and a random-latency memory;
# tokens come from the case file, and in a second build from the segmentation unit itself

ENCPATH_BUILD := $(BUILD)/encpath
ENCPATH_CASES := $(ENCPATH_BUILD)/cases
ENCPATH_SEEDS := 1 2
ENCPATH_OWN := rtl/enc/uln_rm_pkg.sv rtl/enc/uln_tb_segment.sv rtl/enc/uln_rm_setup.sv \
  rtl/enc/uln_rm_select.sv rtl/enc/uln_rm_interleave.sv rtl/enc/uln_enc_pack.sv rtl/enc/uln_enc_path.sv
# the real encoder core once it is in the tree, the testbench stand-in before
ENCPATH_CORE ?= $(if $(wildcard rtl/enc/uln_enc_core.sv),real,model)
ENCPATH_CORE_FILES_real := rtl/core/uln_qc_shifter.sv \
  $(filter-out $(ENCPATH_OWN),$(shell cat rtl/enc/enc.f)) \
  $(if $(wildcard rtl/chk/uln_enc_core_chk.f),$(shell cat rtl/chk/uln_enc_core_chk.f))
ENCPATH_CORE_FILES_model := dv/unit/encpath/uln_enc_core_model.sv
ENCPATH_DESIGN := $(shell $(PYTHON) scripts/flist.py rtl/uln.f) rtl/core/uln_code_rom_pkg.sv \
  rtl/seg/uln_crc.sv $(shell cat rtl/dma/dma.f) dv/unit/encpath/encpath_tb_pkg.sv $(ENCPATH_OWN) \
  $(ENCPATH_CORE_FILES_$(ENCPATH_CORE)) $(shell cat rtl/chk/uln_encpath_chk.f)
ENCPATH_SEG_FILES := rtl/seg/uln_seg_mul.sv rtl/seg/uln_seg_lift.sv rtl/seg/uln_seg_emit.sv \
  rtl/seg/uln_seg_calc.sv
ENCPATH_TB := dv/unit/dma/uln_dma_tb_mem.sv dv/unit/encpath/tb_encpath.sv
ENCPATH_INCLUDES := dv/unit/dma/uln_dma_tb_axi.svh
ENCPATH_DIR := $(ENCPATH_BUILD)/$(ENCPATH_CORE)
ENCPATH_SIMS := $(ENCPATH_DIR)/tokens/Vtb_encpath $(ENCPATH_DIR)/seg_calc/Vtb_encpath
# testbench bus fields leave unused signals that would bury the log
ENCPATH_VFLAGS := -Idv/unit/dma -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --top-module tb_encpath --output-split 20000 \
  --output-split-cfuncs 2000 -CFLAGS -O1 -o Vtb_encpath

TESTS += encpath_unit

.PHONY: run-encpath_unit build-encpath_unit
build-encpath_unit: $(ENCPATH_SIMS) $(ENCPATH_CASES)/encpath_cases.txt

$(ENCPATH_CASES)/encpath_cases.txt: dv/unit/encpath/gen_encpath.py $(wildcard dv/model/*.py)
	@mkdir -p $(ENCPATH_CASES)
	$(PYTHON) dv/unit/encpath/gen_encpath.py --out $(ENCPATH_CASES)

$(ENCPATH_DIR)/tokens/Vtb_encpath: $(ENCPATH_DESIGN) $(ENCPATH_TB) $(ENCPATH_INCLUDES) dv/unit/encpath/encpath.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) $(ENCPATH_VFLAGS) $(ENCPATH_DESIGN) $(ENCPATH_TB) \
	  > $(dir $@)build.log 2>&1 || { tail -n 40 $(dir $@)build.log; exit 1; }

$(ENCPATH_DIR)/seg_calc/Vtb_encpath: $(ENCPATH_DESIGN) $(ENCPATH_SEG_FILES) $(ENCPATH_TB) $(ENCPATH_INCLUDES) \
    dv/unit/encpath/encpath.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) $(dir $@) $(ENCPATH_VFLAGS) -GSEG_CALC=1 $(ENCPATH_DESIGN) $(ENCPATH_SEG_FILES) \
	  $(ENCPATH_TB) > $(dir $@)build.log 2>&1 || { tail -n 40 $(dir $@)build.log; exit 1; }

run-encpath_unit: build-encpath_unit
	@echo "encoder core: $(ENCPATH_CORE)"
	@for sim in $(ENCPATH_SIMS); do for seed in $(ENCPATH_SEEDS); do \
	  log=$$(dirname $$sim)/run_$$seed.log; echo "$$sim seed $$seed"; \
	  $$sim +verilator+seed+$$seed +verilator+quiet +cases=$(ENCPATH_CASES) > $$log 2>&1; \
	  rc=$$?; cat $$log; \
	  [ $$rc -eq 0 ] && grep -qx PASS $$log && ! grep -q "^FAIL\|%Error" $$log || exit 1; \
	done; done
