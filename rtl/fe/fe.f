rtl/fe/uln_regs.sv
rtl/fe/uln_queue_arb.sv
rtl/fe/uln_ring_fetch.sv
rtl/fe/uln_job_table.sv
rtl/fe/uln_harq_lock.sv
rtl/fe/uln_completion.sv
rtl/fe/uln_irq_coalesce.sv
rtl/fe/uln_job_fe.sv
