[tasks]
owner
ring
content

[options]
mode prove
aigsmt none

[engines]
# sby already passes -l to pdr, so a second -l switches the anytime schedule off again,
# because it makes run times vary by an order of magnitude from one run to the next
abc pdr -l

[script]
owner: read_slang -G CHECKS=1 --top uln_formal_fe_records uln_pkg.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_job_table.sv uln_completion.sv uln_formal_fe_records.sv
ring: read_slang -G CHECKS=2 --top uln_formal_fe_records uln_pkg.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_job_table.sv uln_completion.sv uln_formal_fe_records.sv
content: read_slang -G CHECKS=4 --top uln_formal_fe_records uln_pkg.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_job_table.sv uln_completion.sv uln_formal_fe_records.sv
prep -top uln_formal_fe_records
# the slot and ring arrays are written in loops and come out as memories with many
# write ports, so they are mapped to flip-flops here, before the model is built
memory_map -formal
opt -keepdc -fast

[files]
rtl/uln_pkg.sv
rtl/if/uln_dma_wr_if.sv
rtl/if/uln_job_if.sv
rtl/if/uln_job_done_if.sv
rtl/lib/uln_fifo.sv
rtl/fe/uln_job_table.sv
rtl/fe/uln_completion.sv
formal/uln_formal_fe_records.sv
