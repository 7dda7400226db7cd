source [file join [file dirname [info script]] report_procs.tcl]
read_slow_corner

proc read_text {path} {
  set file [open $path r]
  set text [read $file]
  close $file
  return $text
}

# core instances
# Every core instance is the same module, since the core number is a tied input, so the buffered
# core module is copied under the black-box name of each instance in the top.
set core_text [read_text $::env(CORE_NETLIST)]
if {![regexp {module (\\uln_dec_core\$\S+) } $core_text -> core_name]} {
  error "no core module in $::env(CORE_NETLIST)"
}
set instance_types [lsort -unique [regexp -all -inline {\\uln_dec_core\$\S+} \
  [read_text $::env(REST_NETLIST)]]]
if {[llength $instance_types] == 0} {
  error "no black-box core instance in $::env(REST_NETLIST)"
}
set linked $::env(RESULTS_DIR)/cores_linked.v
set file [open $linked w]
foreach type $instance_types {
  puts $file [string map [list "module $core_name " "module $type "] $core_text]
}
close $file
unset core_text

read_verilog $::env(REST_NETLIST)
read_verilog $linked
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set out [open $::env(REPORT_FILE) w]
puts $out "core netlist $::env(CORE_SOURCE)"
puts $out "top netlist without cores $::env(REST_SOURCE)"
puts $out "both after repair_design -pre_placement, the core linked as [join $instance_types {, }]"
puts $out ""

report_cells $out liberty_area "um2 of the liberty cells, macros counted in cells"
set reset_slacks [report_reset_paths $out "linked after repair_design"]
set worst_slack [report_setup $out "linked after repair_design"]

report_verdict $out $worst_slack "linked after repair_design" $reset_slacks
close $out
puts "report written to $::env(REPORT_FILE)"
