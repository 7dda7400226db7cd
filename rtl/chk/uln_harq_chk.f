rtl/chk/uln_harq_chk.sv
rtl/chk/uln_harq_bind.sv
