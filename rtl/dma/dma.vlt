`verilator_config
// the shared package holds constants for every unit, the data mover uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/uln_pkg.sv"
