rtl/core/uln_code_rom_pkg.sv
rtl/core/uln_core_pkg.sv
rtl/core/uln_qc_shifter.sv
rtl/core/uln_cnu_min.sv
rtl/core/uln_cnu_upd.sv
rtl/core/uln_chan_mem.sv
