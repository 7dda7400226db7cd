[tasks]
owner prove
ring prove
content prove
progress bmc
overrule prove

[options]
prove: mode prove
prove: aigsmt none
bmc: mode bmc
bmc: depth 28

[engines]
# sby already passes -l to pdr, so a second -l switches the anytime schedule off again,
# because it makes run times vary by an order of magnitude from one run to the next
prove: abc pdr -l
bmc: smtbmc yices

[script]
owner: read_slang -G CHECKS=1 --top uln_formal_fe_records uln_pkg.sv uln_dma_rd_if.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_regs.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_harq_lock.sv uln_completion.sv uln_irq_coalesce.sv uln_job_fe.sv uln_formal_pkg.sv uln_formal_fe_model.sv uln_formal_fe_records.sv
ring: read_slang -G CHECKS=2 --top uln_formal_fe_records uln_pkg.sv uln_dma_rd_if.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_regs.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_harq_lock.sv uln_completion.sv uln_irq_coalesce.sv uln_job_fe.sv uln_formal_pkg.sv uln_formal_fe_model.sv uln_formal_fe_records.sv
content: read_slang -G CHECKS=4 --top uln_formal_fe_records uln_pkg.sv uln_dma_rd_if.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_regs.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_harq_lock.sv uln_completion.sv uln_irq_coalesce.sv uln_job_fe.sv uln_formal_pkg.sv uln_formal_fe_model.sv uln_formal_fe_records.sv
progress: read_slang -G CHECKS=8 --top uln_formal_fe_records uln_pkg.sv uln_dma_rd_if.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_regs.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_harq_lock.sv uln_completion.sv uln_irq_coalesce.sv uln_job_fe.sv uln_formal_pkg.sv uln_formal_fe_model.sv uln_formal_fe_records.sv
overrule: read_slang -G CHECKS=16 --top uln_formal_fe_records uln_pkg.sv uln_dma_rd_if.sv uln_dma_wr_if.sv uln_job_if.sv uln_job_done_if.sv uln_fifo.sv uln_regs.sv uln_queue_arb.sv uln_ring_fetch.sv uln_job_table.sv uln_harq_lock.sv uln_completion.sv uln_irq_coalesce.sv uln_job_fe.sv uln_formal_pkg.sv uln_formal_fe_model.sv uln_formal_fe_records.sv
# the register file, the ring fetch and the HARQ lock give way to the harness nets of the same
# names
connect -set u_fe.reserve_valid reserve_valid
connect -set u_fe.reserve_slot reserve_slot
connect -set u_fe.copy_valid copy_valid
connect -set u_fe.copy_slot copy_slot
connect -set u_fe.copy_job copy_job
connect -set u_fe.release_valid release_valid
connect -set u_fe.release_slot release_slot
connect -set u_fe.fetch_start fetch_start
connect -set u_fe.fetch_start_slot fetch_start_slot
connect -set u_fe.ring_cons ring_cons
connect -set u_fe.ring_seq ring_seq
connect -set u_fe.ring_prod ring_prod
connect -set u_fe.ring_size ring_size
connect -set u_fe.ring_enable ring_enable
connect -set u_fe.ring_enable_rise ring_enable_rise
connect -set u_fe.cpl_base cpl_base
connect -set u_fe.cpl_size cpl_size
connect -set u_fe.cpl_cons cpl_cons
connect -set u_fe.cpl_enable cpl_enable
connect -set u_fe.cpl_error_clear cpl_error_clear
connect -set u_fe.abort_valid abort_valid
connect -set u_fe.abort_queue abort_queue
connect -set u_fe.abort_seq abort_seq
connect -set u_fe.dispatch_allow dispatch_allow
connect -set u_fe.dispatch_reject dispatch_reject
connect -set u_fe.slot_harq slot_harq
connect -set u_fe.commit_hold commit_hold
prep -top uln_formal_fe_records
# the slot and ring arrays are written in loops and come out as memories with many
# write ports, so they are mapped to flip-flops here, before the model is built
memory_map -formal
prove: opt -keepdc -fast
# no cell of the units cut out may remain in the model
select -assert-none t:* a:src=*uln_regs.sv:* %i
select -assert-none t:* a:src=*uln_ring_fetch.sv:* %i
select -assert-none t:* a:src=*uln_queue_arb.sv:* %i
select -assert-none t:* a:src=*uln_harq_lock.sv:* %i
select -assert-none t:* a:src=*uln_irq_coalesce.sv:* %i

[files]
rtl/uln_pkg.sv
rtl/if/uln_dma_rd_if.sv
rtl/if/uln_dma_wr_if.sv
rtl/if/uln_job_if.sv
rtl/if/uln_job_done_if.sv
rtl/lib/uln_fifo.sv
rtl/fe/uln_regs.sv
rtl/fe/uln_queue_arb.sv
rtl/fe/uln_ring_fetch.sv
rtl/fe/uln_job_table.sv
rtl/fe/uln_harq_lock.sv
rtl/fe/uln_completion.sv
rtl/fe/uln_irq_coalesce.sv
rtl/fe/uln_job_fe.sv
formal/uln_formal_pkg.sv
formal/uln_formal_fe_model.sv
formal/uln_formal_fe_inst.svh
formal/uln_formal_fe_records.sv
