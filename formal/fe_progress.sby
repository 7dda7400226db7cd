[tasks]
bmc

[options]
mode bmc
depth 28

[engines]
smtbmc yices

[script]
read_slang -G CHECKS=8 --top uln_formal_fe_records uln_pkg.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_job_table.sv uln_completion.sv uln_formal_fe_records.sv
prep -top uln_formal_fe_records
# the slot and ring arrays are written in loops and come out as memories with many
# write ports, so they are mapped to flip-flops here, before the model is built
memory_map -formal

[files]
rtl/uln_pkg.sv
rtl/if/uln_dma_wr_if.sv
rtl/if/uln_job_if.sv
rtl/if/uln_job_done_if.sv
rtl/lib/uln_fifo.sv
rtl/fe/uln_job_table.sv
rtl/fe/uln_completion.sv
formal/uln_formal_fe_records.sv
