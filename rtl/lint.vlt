`verilator_config
// package constants are shared by every unit and not all of them are used in each build
lint_off -rule UNUSEDPARAM -file "*rtl/uln_pkg.sv"
// the harq master is held idle until the combiner is built, so its inputs are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/uln_top.sv" -match "*m_axi_harq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/uln_top.sv" -match "*harq_base*"
// encoder and harq combiner are not built yet, so their build options select nothing
lint_off -rule UNUSEDPARAM -file "*rtl/top/uln_top.sv" -match "*ENCODER_EN*"
lint_off -rule UNUSEDPARAM -file "*rtl/top/uln_top.sv" -match "*HARQ_EN*"
// a descriptor fetch is one whole beat, so the fetch client reads neither the byte count nor the last flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/uln_dma_rd_if.sv" -match "*rsp_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/uln_dma_rd_if.sv" -match "*rsp_count*"
