rtl/uln_pkg.sv
rtl/if/uln_dma_rd_if.sv
rtl/if/uln_dma_wr_if.sv
rtl/if/uln_job_if.sv
rtl/if/uln_blk_if.sv
rtl/if/uln_fill_if.sv
rtl/if/uln_chan_fill_if.sv
rtl/if/uln_core_if.sv
rtl/if/uln_job_done_if.sv
rtl/lib/uln_ram_1r1w.sv
rtl/lib/uln_ram_1rw.sv
rtl/lib/uln_fifo.sv
rtl/lib/uln_skid.sv
rtl/lib/uln_divider.sv
rtl/lib/uln_group_writer.sv
