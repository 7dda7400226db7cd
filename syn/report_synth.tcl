source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc
source [file join [file dirname [info script]] report_procs.tcl]

set report_file $::env(REPORTS_DIR)/uln_synth.rpt
set out [open $report_file w]

report_cells $out lef_area "synthesized netlist, um2 of the cell outlines, macros counted in cells"
report_reset_paths $out "before buffering"
set unbuffered_slack [report_setup $out "before buffering"]

# buffered nets
# Synthesis leaves every net unbuffered, and nets into tens of macro pins then show delays that
# the flow removes at floorplan and placement. repair_design -pre_placement buffers the unplaced
# netlist by fanout gain, slew and capacitance. No wire load is counted and no cell is sized for
# timing.
set_dont_use $::env(DONT_USE_CELLS)
set cells_before [sta::network_leaf_instance_count]
repair_design -pre_placement
puts $out "\n== repair_design -pre_placement on the unplaced netlist"
puts $out "cells before [format %d $cells_before] after [sta::network_leaf_instance_count]"
set reset_slacks [report_reset_paths $out "after repair_design"]
set buffered_slack [report_setup $out "after repair_design"]

puts $out [format "\nworst slack %.1f ps before buffering, %.1f ps after repair_design" \
  $unbuffered_slack $buffered_slack]
report_verdict $out $buffered_slack "after repair_design" $reset_slacks
close $out
puts "report written to $report_file"
