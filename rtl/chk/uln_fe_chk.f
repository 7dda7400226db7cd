rtl/chk/uln_fe_chk.sv
rtl/chk/uln_harq_hold_chk.sv
rtl/chk/uln_fe_bind.sv
rtl/chk/uln_queue_arb_chk.sv
rtl/chk/uln_queue_arb_bind.sv
