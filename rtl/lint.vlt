`verilator_config
// package constants are shared by every unit and not all of them are used in each build
lint_off -rule UNUSEDPARAM -file "*rtl/uln_pkg.sv"
// the build without HARQ combining ties the harq master off, so nothing reads its inputs or harq_base
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/uln_top.sv" -match "*m_axi_harq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/uln_top.sv" -match "*harq_base*"
// only the encoder's payload reader uses the byte count of a read response, so the build without
// the encoder and the front end alone read it nowhere
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/uln_dma_rd_if.sv" -match "*rsp_count*"
