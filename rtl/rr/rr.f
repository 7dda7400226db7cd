rtl/rr/uln_rr_pkg.sv
rtl/rr/uln_rr_ctrl.sv
rtl/rr/uln_llr_scale.sv
rtl/rr/uln_rr_deinterleave.sv
rtl/rr/uln_rr_deselect.sv
rtl/rr/uln_rr_accum.sv
rtl/rr/uln_input_path.sv
