rtl/chk/uln_fe_cover.sv
rtl/chk/uln_fe_cover_abort.sv
rtl/chk/uln_fe_cover_lock.sv
rtl/chk/uln_fe_cover_cpl.sv
rtl/chk/uln_fe_cover_irq.sv
rtl/chk/uln_seg_cover.sv
rtl/chk/uln_seq_cover.sv
rtl/chk/uln_core_cover.sv
rtl/chk/uln_harq_cover.sv
rtl/chk/uln_rr_cover.sv
rtl/chk/uln_enc_cover.sv
rtl/chk/uln_enc_out_cover.sv
rtl/chk/uln_job_cover.sv
rtl/chk/uln_cover_bind.sv
