rtl/chk/uln_rr_chk.sv
rtl/chk/uln_rr_bind.sv
rtl/chk/uln_llr_scale_chk.sv
rtl/chk/uln_llr_scale_bind.sv
formal/uln_formal_rr_accum_chk.sv
rtl/chk/uln_rr_accum_bind.sv
