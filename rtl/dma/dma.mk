# data mover lint: each engine alone and as on the HARQ master, the top through the unit testbench

DMA_RTL = $(shell $(PYTHON) scripts/flist.py rtl/uln.f) $(shell cat rtl/dma/dma.f rtl/chk/uln_dma_chk.f)
DMA_VLINT = $(VERILATOR) --lint-only -Wall -Irtl -Iinclude rtl/lint.vlt $(DMA_RTL)

.PHONY: lint-dma
lint: lint-dma

lint-dma:
	$(DMA_VLINT) --top-module uln_dma_rd
	$(DMA_VLINT) --top-module uln_dma_wr
	$(DMA_VLINT) --top-module uln_dma_rd -GNUM=1 -GID_BASE=0
	$(DMA_VLINT) --top-module uln_dma_wr -GNUM=1 -GID_BASE=1
	$(SLANG) -q $(DMA_RTL) $(shell cat dv/unit/dma/dma_unit.f) --top uln_dma_tb
