rtl/chk/uln_core_chk.sv
rtl/chk/uln_core_issue_chk.sv
rtl/chk/uln_core_bind.sv
