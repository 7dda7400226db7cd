source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set report_file $::env(REPORTS_DIR)/uln_synth.rpt
set out [open $report_file w]

source [file join [file dirname [info script]] report_units.tcl]

# cells and area per unit
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
array set cells {}
array set area {}
array set macros {}
array set sub_cells {}
array set sub_area {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set unit [unit_of [$inst getName]]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + $inst_area}]
  if {[$master isBlock]} {
    incr macros($unit)
  }

  # blocks inside a core
  if {[string match core* $unit]} {
    set parts [split [$inst getName] "/"]
    set sub "$unit/[expr {[llength $parts] > 2 ? [lindex $parts 1] : {control}}]"
    if {![info exists sub_cells($sub)]} {
      set sub_cells($sub) 0
      set sub_area($sub) 0.0
    }
    incr sub_cells($sub)
    set sub_area($sub) [expr {$sub_area($sub) + $inst_area}]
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
