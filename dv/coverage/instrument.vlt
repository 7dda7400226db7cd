`verilator_config

// testbench, bound checkers and the generated code table are left out of the line and branch
// figures whole; their cover properties are still counted
coverage_off -file "*dv/tb/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/core/uln_code_rom_pkg.sv"
