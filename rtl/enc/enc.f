rtl/enc/uln_rm_pkg.sv
rtl/enc/uln_tb_segment.sv
rtl/enc/uln_rm_setup.sv
rtl/enc/uln_rm_select.sv
rtl/enc/uln_rm_interleave.sv
rtl/enc/uln_enc_pack.sv
rtl/enc/uln_enc_pkg.sv
rtl/enc/uln_enc_steps.sv
rtl/enc/uln_enc_bank.sv
rtl/enc/uln_enc_core.sv
rtl/enc/uln_enc_path.sv
