# OpenSTA on the full top: the netlist without cores linked with the core netlist

define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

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

source [file join [file dirname [info script]] report_units.tcl]

# cells and liberty area per unit, and per block inside each core
array set cells {}
array set area {}
array set macros {}
array set ref_area {}
array set sub_cells {}
array set sub_area {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists ref_area($ref)]} {
    set lib_cell [get_lib_cells -quiet */$ref]
    set ref_area($ref) [expr {[llength $lib_cell] ? [get_property $lib_cell area] : 0.0}]
  }
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + $ref_area($ref)}]
  if {[string match fake* $ref]} {
    incr macros($unit)
  }
  if {[string match core* $unit]} {
    set parts [split $name "/"]
    set sub "$unit/[expr {[llength $parts] > 2 ? [lindex $parts 1] : {control}}]"
    if {![info exists sub_cells($sub)]} {
      set sub_cells($sub) 0
      set sub_area($sub) 0.0
    }
    incr sub_cells($sub)
    set sub_area($sub) [expr {$sub_area($sub) + $ref_area($ref)}]
  }
}
puts $out "== cells and area per unit (um2, macros counted in cells)"
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  puts $out [format "%-16s %9d cells %6d macros %12.1f um2" $unit $cells($unit) $macros($unit) $area($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts $out [format "%-16s %9d cells %6s        %12.1f um2" total $total_cells "" $total_area]
puts $out "\n== cells and area per core block"
foreach sub [lsort [array names sub_cells]] {
  puts $out [format "%-28s %9d cells %12.1f um2" $sub $sub_cells($sub) $sub_area($sub)]
}

source [file join [file dirname [info script]] report_timing.tcl]
