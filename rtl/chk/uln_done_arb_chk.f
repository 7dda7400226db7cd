rtl/chk/uln_done_arb_chk.sv
rtl/chk/uln_done_arb_bind.sv
