# timing part of the synthesis reports, sourced after the design, the SDC and $out are set up

# reset paths
# rst_n has no buffer tree before placement, so its paths to registers and macros are listed on
# their own and then left out. Its paths to output ports stay in the figures below, timed with the
# input delay the SDC gives rst_n.
set macro_inputs [get_pins -quiet -of_objects [get_cells -quiet -hierarchical \
  -filter "ref_name =~ fake*"] -filter "direction == input && is_register_clock == false"]
set reset_sinks [concat [all_registers -data_pins] $macro_inputs]
puts $out "\n== reset paths to registers before placement (rst_n unbuffered, left out below)"
set reset_paths [find_timing_paths -from [get_ports rst_n] -to $reset_sinks -path_delay max \
  -corner WC]
foreach path_end $reset_paths {
  puts $out [format "worst rst_n slack %.1f ps to %s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end endpoint]]]
}
puts $out "\n== reset paths to outputs (timed below)"
set reset_paths [find_timing_paths -from [get_ports rst_n] -to [all_outputs] -path_delay max \
  -corner WC -group_path_count 8 -endpoint_path_count 1]
foreach path_end $reset_paths {
  puts $out [format "rst_n slack %.1f ps to %s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end endpoint]]]
}
set_false_path -from [get_ports rst_n] -to $reset_sinks

# setup at the slow corner
puts $out "\n== setup, corner WC, clock period [format %.0f [get_property [get_clocks clk] period]] ps"
set worst_slack [expr {[sta::worst_slack_cmd max] * 1e12}]
puts $out [format "worst slack %.1f ps" $worst_slack]
puts $out [format "tns %.1f ps" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]

# worst endpoints, grouped by the unit that holds the endpoint
set path_limit 100000
set paths [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
  -endpoint_path_count 1 -sort_by_slack]
puts $out "endpoints listed [llength $paths] (limit $path_limit)"

array set fail_count {}
array set worst_path {}
foreach path_end $paths {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  if {![info exists fail_count($unit)]} {
    set fail_count($unit) 0
    set worst_path($unit) {}
  }
  if {[get_property $path_end slack] < 0} {
    incr fail_count($unit)
  }
  # one path per pair of buses, bit indices aside
  set key [regsub -all {\[[0-9]+\]} "[get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]" {}]
  if {[llength $worst_path($unit)] < 5 && ![info exists seen($key)]} {
    set seen($key) 1
    lappend worst_path($unit) $path_end
  }
}

proc terminal {name} {
  if {[llength [get_ports -quiet $name]]} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

proc instance_of {pin_name} {
  set slash [string last "/" $pin_name]
  if {$slash < 0} {
    return ""
  }
  return [string range $pin_name 0 [expr {$slash - 1}]]
}

# logic cells between the start and end registers, from a fresh search because the points of a
# listed path end are not kept
proc path_depth {start end} {
  set path_end [lindex [find_timing_paths -through [terminal $start] -to [terminal $end] \
    -path_delay max -corner WC] 0]
  if {$path_end == ""} {
    return "?"
  }
  set insts [list [instance_of $start] [instance_of $end]]
  set depth 0
  foreach point [get_property $path_end points] {
    set inst [instance_of [get_full_name [get_property $point pin]]]
    if {$inst != "" && [lsearch -exact $insts $inst] < 0} {
      lappend insts $inst
      incr depth
    }
  }
  return $depth
}

puts $out "\n== worst paths per endpoint unit (slack ps, cells on the path)"
set listed {}
foreach unit [lsort [array names fail_count]] {
  foreach path_end $worst_path($unit) {
    lappend listed [list $unit [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
set current ""
foreach entry $listed {
  lassign $entry unit slack start end
  if {$unit != $current} {
    puts $out "-- $unit: $fail_count($unit) failing endpoints among those listed"
    set current $unit
  }
  puts $out [format "  %8.1f depth %3s  %s -> %s" $slack [path_depth $start $end] $start $end]
}

if {$worst_slack < 0} {
  puts $out "\nsetup FAILED"
} else {
  puts $out "\nsetup met"
}
close $out

# full path of the worst endpoint in each unit
set current ""
foreach entry $listed {
  lassign $entry unit slack start end
  if {$unit != $current} {
    puts "== $unit"
    report_checks -corner WC -path_delay max -through [terminal $start] -to [terminal $end] \
      -fields {fanout cap slew} -digits 1
    set current $unit
  }
}
puts "report written to $report_file"
