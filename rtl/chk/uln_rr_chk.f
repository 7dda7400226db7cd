rtl/chk/uln_rr_chk.sv
rtl/chk/uln_rr_bind.sv
