rtl/dma/uln_dma_pkg.sv
rtl/dma/uln_dma_client_arb.sv
rtl/dma/uln_dma_split.sv
rtl/dma/uln_dma_rotate.sv
rtl/dma/uln_dma_rd_client.sv
rtl/dma/uln_dma_rd.sv
rtl/dma/uln_dma_wr_client.sv
rtl/dma/uln_dma_wr.sv
rtl/dma/uln_dma_master.sv
