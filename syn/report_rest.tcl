# OpenSTA on the top with black-box cores, which the flow's database cannot hold

source [file join [file dirname [info script]] report_procs.tcl]
read_slow_corner
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

set report_file $::env(REPORTS_DIR)/uln_synth.rpt
set out [open $report_file w]

report_cells $out liberty_area "um2 of the liberty cells, macros counted in cells, black-box cores left out"
set reset_slacks [report_reset_paths $out "before buffering"]
set worst_slack [report_setup $out "before buffering"]

report_verdict $out $worst_slack "before buffering" $reset_slacks
close $out
puts "report written to $report_file"
