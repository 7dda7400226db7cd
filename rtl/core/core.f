rtl/core/uln_layer_sched.sv
rtl/core/uln_core_issue.sv
rtl/core/uln_core_drain.sv
rtl/core/uln_term.sv
rtl/core/uln_core_crc.sv
rtl/core/uln_core_unload.sv
rtl/core/uln_dec_core.sv
