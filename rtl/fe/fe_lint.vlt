`verilator_config
`include "lint.vlt"
// the lock reads only the opcode, RETRY and HARQ fields of a job arriving in a slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/uln_harq_lock.sv" -match "*copy_job*"
// the unit bench does not check the HARQ_FORMAT output, the top-level register tests do
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fe/uln_job_fe_tb.sv" -match "*harq_format*"
