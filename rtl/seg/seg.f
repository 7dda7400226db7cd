rtl/seg/uln_cb_pkg.sv
rtl/seg/uln_cb_if.sv
rtl/seg/uln_crc.sv
rtl/seg/uln_seg_mul.sv
rtl/seg/uln_seg_lift.sv
rtl/seg/uln_seg_emit.sv
rtl/seg/uln_seg_calc.sv
rtl/seg/uln_dec_seq.sv
rtl/seg/uln_cb_writer.sv
rtl/seg/uln_cb_pack.sv
rtl/seg/uln_cb_concat.sv
rtl/seg/uln_blk_split.sv
rtl/seg/uln_done_arb.sv
