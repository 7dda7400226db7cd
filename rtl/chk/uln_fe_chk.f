rtl/chk/uln_fe_chk.sv
rtl/chk/uln_fe_bind.sv
