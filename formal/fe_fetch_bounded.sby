[tasks]
posted
entry

[options]
mode bmc
entry: depth 20
posted: depth 24

[engines]
smtbmc yices

[script]
posted: read_slang -G CHECKS=4 --top uln_formal_fe_fetch uln_pkg.sv uln_dma_rd_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_formal_fe_fetch.sv
entry: read_slang -G CHECKS=8 --top uln_formal_fe_fetch uln_pkg.sv uln_dma_rd_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_formal_fe_fetch.sv
prep -top uln_formal_fe_fetch
# the slot and ring arrays are written in loops and come out as memories with many
# write ports, so they are mapped to flip-flops here, before the model is built
memory_map -formal

[files]
rtl/uln_pkg.sv
rtl/if/uln_dma_rd_if.sv
rtl/if/uln_job_if.sv
rtl/if/uln_job_done_if.sv
rtl/lib/uln_fifo.sv
rtl/fe/uln_queue_arb.sv
rtl/fe/uln_ring_fetch.sv
rtl/fe/uln_job_table.sv
formal/uln_formal_fe_fetch.sv
