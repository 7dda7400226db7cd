rtl/enc/uln_enc_pkg.sv
rtl/enc/uln_enc_steps.sv
rtl/enc/uln_enc_bank.sv
rtl/enc/uln_enc_core.sv
rtl/enc/uln_enc_path.sv
