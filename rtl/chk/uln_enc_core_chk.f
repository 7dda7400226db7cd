rtl/chk/uln_enc_core_chk.sv
rtl/chk/uln_enc_core_bind.sv
