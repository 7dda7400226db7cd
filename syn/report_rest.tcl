# OpenSTA on the top with black-box cores, which the flow's database cannot hold

define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

set report_file $::env(REPORTS_DIR)/uln_synth.rpt
set out [open $report_file w]

source [file join [file dirname [info script]] report_units.tcl]

# cells and liberty area per unit
array set cells {}
array set area {}
array set macros {}
array set ref_area {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists ref_area($ref)]} {
    set lib_cell [get_lib_cells -quiet */$ref]
    set ref_area($ref) [expr {[llength $lib_cell] ? [get_property $lib_cell area] : 0.0}]
  }
  set unit [unit_of [get_full_name $cell]]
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
}
puts $out "== cells and area per unit (um2, macros counted in cells, black-box cores left out)"
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  puts $out [format "%-16s %9d cells %6d macros %12.1f um2" $unit $cells($unit) $macros($unit) $area($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts $out [format "%-16s %9d cells %6s        %12.1f um2" total $total_cells "" $total_area]

source [file join [file dirname [info script]] report_timing.tcl]
