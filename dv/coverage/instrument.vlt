`verilator_config

// testbench, bound and formal checkers, the std package and the generated code table are left out
// of the line and branch figures whole; their cover properties are still counted
coverage_off -file "*dv/tb/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/core/uln_code_rom_pkg.sv"
coverage_off -file "*formal/*"
coverage_off -file "*verilated_std.sv"
