# harq combiner against the bit-true model, through the real data mover and channel memories

HARQ_BUILD := $(BUILD)/harq
HARQ_LISTS := rtl/uln.f rtl/dma/dma.f rtl/core/datapath.f rtl/harq/harq.f rtl/chk/uln_dma_chk.f \
  rtl/chk/datapath_chk.f rtl/chk/uln_harq_chk.f dv/unit/harq/harq_unit.f
HARQ_SOURCES := $(HARQ_LISTS) $(shell cat $(HARQ_LISTS) 2>/dev/null) dv/unit/dma/uln_dma_tb_axi.svh
HARQ_VFLAGS := --output-split 4000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Idv/unit/dma

TESTS += harq_unit

.PHONY: run-harq_unit build-harq_unit

$(HARQ_BUILD)/cases/harq_l32.cases $(HARQ_BUILD)/cases/harq_l384.cases &: \
    dv/unit/harq/gen_harq_unit.py $(wildcard dv/model/*.py)
	$(PYTHON) dv/unit/harq/gen_harq_unit.py --out $(HARQ_BUILD)/cases

$(HARQ_BUILD)/l%/Vtb_harq_unit: $(HARQ_SOURCES)
	@mkdir -p $(HARQ_BUILD)
	$(VERILATOR) $(HARQ_VFLAGS) $(VFLAGS) $(HARQ_BUILD)/l$* $(addprefix -f ,$(HARQ_LISTS)) \
	  --top-module tb_harq_unit -GLANES=$* > $(HARQ_BUILD)/l$*.build.log 2>&1 \
	  || { tail -n 30 $(HARQ_BUILD)/l$*.build.log; exit 1; }

# the 384-lane build is large, so the two are compiled one after the other
build-harq_unit:
	$(MAKE) --no-print-directory $(HARQ_BUILD)/l32/Vtb_harq_unit
	$(MAKE) --no-print-directory $(HARQ_BUILD)/l384/Vtb_harq_unit

# $(1) lanes
define harq_run
	set -o pipefail; $(HARQ_BUILD)/l$(1)/Vtb_harq_unit +verilator+quiet $(UNIT_PLUSARGS) \
	  +cases=$(HARQ_BUILD)/cases/harq_l$(1).cases | tee $(HARQ_BUILD)/l$(1).log
	grep -qx PASS $(HARQ_BUILD)/l$(1).log
	! grep -q "%Error" $(HARQ_BUILD)/l$(1).log
endef

run-harq_unit: build-harq_unit $(HARQ_BUILD)/cases/harq_l32.cases
	$(call harq_run,32)
	$(call harq_run,384)

# the 32-lane half alone, for the mutant rows
.PHONY: run-harq_unit_l32 build-harq_unit_l32
build-harq_unit_l32: $(HARQ_BUILD)/l32/Vtb_harq_unit

run-harq_unit_l32: build-harq_unit_l32 $(HARQ_BUILD)/cases/harq_l32.cases
	$(call harq_run,32)
