`verilator_config
// package constants are shared by every unit and not all of them are used in each build
lint_off -rule UNUSEDPARAM -file "*rtl/uln_pkg.sv"
