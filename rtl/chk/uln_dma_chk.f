rtl/chk/uln_axi_chk.sv
rtl/chk/uln_dma_chk.sv
rtl/chk/uln_dma_rd_chk.sv
rtl/chk/uln_dma_wr_chk.sv
rtl/chk/uln_dma_arb_chk.sv
rtl/chk/uln_dma_bind.sv
