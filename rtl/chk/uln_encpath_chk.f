rtl/chk/uln_encpath_chk.sv
rtl/chk/uln_encpath_chk_bind.sv
rtl/chk/uln_enc_stage_chk.sv
rtl/chk/uln_enc_stage_bind.sv
