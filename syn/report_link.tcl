# OpenSTA on the full top: the netlist without cores linked with the core netlist

source [file join [file dirname [info script]] report_procs.tcl]
read_slow_corner

# core instances
# Every core instance is the same module, since the core number is a tied input, so the core
# module of the core netlist is copied under the black-box name of each instance in the top.
set core_name {\uln_dec_core$uln_core_top.u_core}
set file [open $::env(CORE_NETLIST) r]
set core_text [read $file]
close $file
set file [open $::env(REST_NETLIST) r]
set rest_text [read $file]
close $file
set core_start [string first "module $core_name " $core_text]
if {$core_start < 0} {
  error "no module $core_name in $::env(CORE_NETLIST)"
}
set core_end [string first "endmodule" $core_text $core_start]
set core_module [string range $core_text $core_start [expr {$core_end + [string length endmodule] - 1}]]
set instance_types [lsort -unique [regexp -all -inline {\\uln_dec_core\$[^ ]+} $rest_text]]
if {[llength $instance_types] == 0} {
  error "no black-box core instance in $::env(REST_NETLIST)"
}
set linked $::env(RESULTS_DIR)/cores_linked.v
set file [open $linked w]
puts $file $core_text
foreach type $instance_types {
  puts $file [string map [list "module $core_name " "module $type "] $core_module]
}
close $file
unset core_text rest_text core_module

read_verilog $::env(REST_NETLIST)
read_verilog $linked
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set report_file $::env(REPORTS_DIR)/uln_synth.rpt
set out [open $report_file w]
puts $out "core netlist $::env(CORE_NETLIST) linked as [join $instance_types {, }]"

# OpenSTA cannot buffer, so every figure below is of the unbuffered synthesized netlists. The
# core's own report gives the core's figure after repair_design, which is quoted here under its
# own label so that the two are not mixed up.
puts $out "figures of this report: unbuffered, both netlists as synthesized"
set core_summary ""
if {[file exists $::env(CORE_REPORT)]} {
  set file [open $::env(CORE_REPORT) r]
  foreach line [split [read $file] "\n"] {
    if {[string match "worst slack * before buffering, * after repair_design" $line]} {
      set core_summary $line
    }
  }
  close $file
}
if {$core_summary == ""} {
  puts $out "core alone after repair_design: no figure in $::env(CORE_REPORT)"
} else {
  puts $out "core alone, from $::env(CORE_REPORT): $core_summary"
}
puts $out ""

report_cells $out liberty_area "um2 of the liberty cells, macros counted in cells"
report_reset_paths $out
set worst_slack [report_setup $out "before buffering"]

report_verdict $out $worst_slack "before buffering"
close $out
puts "report written to $report_file"
