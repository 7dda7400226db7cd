rtl/enc/uln_enc_path.sv
