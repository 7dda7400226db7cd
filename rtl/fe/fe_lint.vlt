`verilator_config
// package constants are shared by every unit and not all of them are used here
lint_off -rule UNUSEDPARAM -file "*rtl/uln_pkg.sv"
// a descriptor fetch is always one whole beat, so its byte count is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/uln_dma_rd_if.sv" -match "*rsp_count*"
