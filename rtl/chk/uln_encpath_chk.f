rtl/chk/uln_encpath_chk.sv
rtl/chk/uln_encpath_chk_bind.sv
