dv/unit/dma/uln_dma_tb_mem.sv
dv/unit/dma/uln_dma_tb.sv
