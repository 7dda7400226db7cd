rtl/chk/uln_seg_chk_calc.sv
rtl/chk/uln_seg_chk_seq.sv
rtl/chk/uln_seg_chk_concat.sv
rtl/chk/uln_seg_chk_bind.sv
