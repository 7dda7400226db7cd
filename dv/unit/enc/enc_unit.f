rtl/uln_pkg.sv
rtl/lib/uln_ram_1r1w.sv
rtl/core/uln_code_rom_pkg.sv
rtl/core/uln_qc_shifter.sv
rtl/enc/uln_enc_pkg.sv
rtl/enc/uln_enc_steps.sv
rtl/enc/uln_enc_bank.sv
rtl/enc/uln_enc_core.sv
