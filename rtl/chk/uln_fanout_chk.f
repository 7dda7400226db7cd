rtl/chk/uln_fanout_chk.sv
rtl/chk/uln_fanout_bind.sv
