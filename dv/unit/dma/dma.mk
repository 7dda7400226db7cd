# data mover unit test

TESTS += dma_unit

DMA_UNIT_DIR := $(BUILD)/dma/unit
DMA_UNIT_SEEDS := 1 2 3
DMA_UNIT_SRC := $(shell $(PYTHON) scripts/flist.py rtl/uln.f) \
	$(shell cat rtl/dma/dma.f rtl/chk/uln_dma_chk.f dv/unit/dma/dma_unit.f)

.PHONY: run-dma_unit build-dma_unit
build-dma_unit: $(DMA_UNIT_DIR)/Vuln_dma_tb

run-dma_unit: $(DMA_UNIT_DIR)/Vuln_dma_tb
	@for seed in $(DMA_UNIT_SEEDS); do \
	  echo "seed $$seed"; \
	  $(DMA_UNIT_DIR)/Vuln_dma_tb +verilator+seed+$$seed +seed=$$seed > $(DMA_UNIT_DIR)/run_$$seed.log 2>&1; \
	  rc=$$?; cat $(DMA_UNIT_DIR)/run_$$seed.log; \
	  [ $$rc -eq 0 ] && grep -qx PASS $(DMA_UNIT_DIR)/run_$$seed.log && \
	    ! grep -q "^FAIL\|%Error" $(DMA_UNIT_DIR)/run_$$seed.log || exit 1; \
	done

$(DMA_UNIT_DIR)/Vuln_dma_tb: $(DMA_UNIT_SRC) dv/unit/dma/uln_dma_tb_axi.svh
	@mkdir -p $(DMA_UNIT_DIR)
	# unused-signal warnings come from testbench bus fields and would bury the log
	$(VERILATOR) $(VFLAGS) $(DMA_UNIT_DIR) -Idv/unit/dma -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --top-module uln_dma_tb \
		--output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1 -o Vuln_dma_tb $(DMA_UNIT_SRC) > $(DMA_UNIT_DIR)/build.log 2>&1 || \
		{ tail -n 40 $(DMA_UNIT_DIR)/build.log; exit 1; }
