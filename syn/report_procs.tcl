proc unit_of {name} {
  set top [lindex [split $name "/"] 0]
  # port buffers and repair buffers at the top level of a flat netlist
  if {[regexp {^(input|output|gain|split|wire|load_slew|max_cap|max_length|fanout|rebuffer|buffer)[0-9]+$} $top]} {
    return top_buffers
  }
  foreach {pattern unit} {
    {*u_core*} core
    {*u_fe*} front_end
    {*u_dma_data*} data_master
    {*u_dma_harq*} harq_master
    {*u_seg*} seg_concat
    {*u_split*} seg_concat
    {*u_seq*} seg_concat
    {*u_concat*} seg_concat
    {*u_done_arb*} seg_concat
    {*u_input*} input_path
    {*u_harq*} harq_combiner
    {*u_enc*} encoder
  } {
    if {[string match $pattern $top]} {
      if {$unit == "core" && [regexp {g_core\\?\[([0-9]+)\\?\]} $top -> index]} {
        return core$index
      }
      return $unit
    }
  }
  return top_glue
}

# slow corner libraries, for the OpenSTA reports
proc read_slow_corner {} {
  define_corners WC
  foreach lib $::env(WC_LIB_FILES) {
    read_liberty -corner WC $lib
  }
}

# cell areas
proc liberty_area {ref} {
  set lib_cell [get_lib_cells -quiet */$ref]
  return [expr {[llength $lib_cell] ? [get_property [lindex $lib_cell 0] area] : 0.0}]
}

proc lef_area {ref} {
  set master [[ord::get_db] findMaster $ref]
  if {$master == "NULL"} {
    return 0.0
  }
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# cells, macros and area per unit, and per block inside each core
proc report_cells {out area_proc title} {
  array set ref_area {}
  array set cells {}
  array set area {}
  array set macros {}
  array set sub_cells {}
  array set sub_area {}
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set ref [get_property $cell ref_name]
    if {![info exists ref_area($ref)]} {
      set ref_area($ref) [$area_proc $ref]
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

  puts $out "== cells and area per unit ($title)"
  set total_cells 0
  set total_area 0.0
  foreach unit [lsort [array names cells]] {
    puts $out [format "%-16s %9d cells %6d macros %12.1f um2" $unit $cells($unit) $macros($unit) \
      $area($unit)]
    incr total_cells $cells($unit)
    set total_area [expr {$total_area + $area($unit)}]
  }
  puts $out [format "%-16s %9d cells %6s        %12.1f um2" total $total_cells "" $total_area]
  if {[array size sub_cells]} {
    puts $out "\n== cells and area per core block"
    foreach sub [lsort [array names sub_cells]] {
      puts $out [format "%-28s %9d cells %12.1f um2" $sub $sub_cells($sub) $sub_area($sub)]
    }
  }
}

proc macro_input_pins {} {
  return [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] \
    -filter "direction == input"]
}

# reset paths
# rst_n is timed like any other input, so its paths to registers and macros count in every setup
# section and in the verdict. The worst path of each kind is also written here in full. Returns
# the worst slack in ps of each kind, or none where rst_n reaches no such pin.
proc report_reset_paths {out title} {
  puts $out "\n== reset paths to registers and macros $title, corner WC"
  set slacks {}
  set full_paths {}
  foreach {kind sinks} [list registers [all_registers -data_pins] macros [macro_input_pins]] {
    set path_end ""
    if {[llength $sinks]} {
      set path_end [lindex [find_timing_paths -from [get_ports rst_n] -to $sinks -path_delay max \
        -corner WC] 0]
    }
    if {$path_end == ""} {
      puts $out "worst rst_n slack to $kind none"
      lappend slacks $kind none
      continue
    }
    set slack [get_property $path_end slack]
    set endpoint [get_property $path_end endpoint]
    puts $out [format "worst rst_n slack to %s %.1f ps at %s" $kind $slack \
      [get_full_name $endpoint]]
    lappend slacks $kind $slack
    lappend full_paths $kind $endpoint
  }
  foreach {kind endpoint} $full_paths {
    puts $out "\n-- worst rst_n path to $kind, $title"
    sta::redirect_string_begin
    report_checks -corner WC -path_delay max -from [get_ports rst_n] -to $endpoint \
      -fields {fanout cap slew} -digits 1
    puts -nonewline $out [sta::redirect_string_end]
  }

  puts $out "\n== reset paths to outputs $title, corner WC"
  foreach path_end [find_timing_paths -from [get_ports rst_n] -to [all_outputs] -path_delay max \
    -corner WC -group_path_count 8 -endpoint_path_count 1] {
    puts $out [format "rst_n slack %.1f ps to %s" [get_property $path_end slack] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  return $slacks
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

# setup at the slow corner, with the worst endpoints grouped by the unit that holds them
# The worst path of each unit is written in full to the log. Returns the worst slack in ps.
proc report_setup {out title} {
  set period [format %.0f [get_property [get_clocks clk] period]]
  puts $out "\n== setup $title, corner WC, clock period $period ps"
  set worst_slack [expr {[sta::worst_slack_cmd max] * 1e12}]
  puts $out [format "worst slack %.1f ps" $worst_slack]
  puts $out [format "tns %.1f ps" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]

  set path_limit 100000
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
    -endpoint_path_count 1 -sort_by_slack]
  puts $out "endpoints listed [llength $paths] (limit $path_limit)"

  array set fail_count {}
  array set unit_worst {}
  array set unit_tns {}
  array set worst_path {}
  array set seen {}
  foreach path_end $paths {
    set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
    set slack [get_property $path_end slack]
    if {![info exists fail_count($unit)]} {
      set fail_count($unit) 0
      set unit_worst($unit) $slack
      set unit_tns($unit) 0.0
      set worst_path($unit) {}
    }
    set unit_worst($unit) [expr {min($unit_worst($unit), $slack)}]
    if {$slack < 0} {
      incr fail_count($unit)
      set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    }
    # one path per pair of buses, bit indices aside
    set key [regsub -all {\[[0-9]+\]} "[get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]" {}]
    if {[llength $worst_path($unit)] < 5 && ![info exists seen($key)]} {
      set seen($key) 1
      lappend worst_path($unit) $path_end
    }
  }

  puts $out "\n-- endpoints per unit, $title (worst slack and tns in ps over the endpoints listed)"
  foreach unit [lsort [array names fail_count]] {
    puts $out [format "%-16s worst %9.1f tns %12.1f failing %7d" $unit $unit_worst($unit) \
      $unit_tns($unit) $fail_count($unit)]
  }

  puts $out "\n-- worst paths per endpoint unit, $title (slack ps, cells on the path)"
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
  report_macro_controls $out $title
  puts $out [format "setup %s %s" $title [expr {$worst_slack < 0 ? "FAILED" : "met"}]]

  set current ""
  foreach entry $listed {
    lassign $entry unit slack start end
    if {$unit != $current} {
      puts "== $title: $unit"
      report_checks -corner WC -path_delay max -through [terminal $start] -to [terminal $end] \
        -fields {fanout cap slew} -digits 1
      set current $unit
    }
  }
  return $worst_slack
}

# worst slack into the control pins of each RAM, the macros of one wrapper taken together
proc report_macro_controls {out title} {
  set controls {}
  foreach pin [macro_input_pins] {
    if {[regexp {/(ren_in|raddr_in|wen_in|waddr_in|ce_in|we_in|addr_in)(\[[0-9]+\])?$} \
      [get_full_name $pin]]} {
      lappend controls $pin
    }
  }
  puts $out "\n-- RAM control pins, $title (worst slack ps, pin, startpoint)"
  if {[llength $controls] == 0} {
    puts $out "no RAM macro"
    return
  }
  array set worst {}
  foreach path_end [find_timing_paths -to $controls -path_delay max -corner WC \
    -group_path_count [llength $controls] -endpoint_path_count 1] {
    set pin [get_full_name [get_property $path_end endpoint]]
    set ram [regsub {/g_macro.*$} $pin {}]
    set slack [get_property $path_end slack]
    if {![info exists worst($ram)] || $slack < [lindex $worst($ram) 0]} {
      set worst($ram) [list $slack [regsub {^.*/u_macro/} $pin {}] \
        [get_full_name [get_property $path_end startpoint]]]
    }
  }
  foreach ram [lsort [array names worst]] {
    lassign $worst($ram) slack pin start
    puts $out [format "  %8.1f  %-40s %-12s from %s" $slack $ram $pin $start]
  }
}

# a slack that can be judged, a finite number
proc slack_known {slack} {
  return [expr {[string is double -strict $slack] && $slack == $slack && abs($slack) < 1e12}]
}

# the verdict line that make greps for, from the setup section named and the reset paths
# rst_n must reach registers, because every control register is reset. It need not reach a RAM
# macro, whose inputs may all come from flops, so none is accepted there. Any other figure that is
# missing or not a number fails.
proc report_verdict {out worst_slack title reset_slacks} {
  puts $out "\nverdict from the setup section $title and the reset paths"
  set met [expr {[slack_known $worst_slack] && $worst_slack >= 0}]
  foreach kind {registers macros} {
    if {![dict exists $reset_slacks $kind]} {
      puts $out "reset paths to $kind not reported"
      set met 0
      continue
    }
    set slack [dict get $reset_slacks $kind]
    if {$kind == "macros" && $slack == "none"} {
      continue
    }
    if {![slack_known $slack] || $slack < 0} {
      puts $out "reset paths to $kind FAILED ($slack)"
      set met 0
    }
  }
  if {$met} {
    puts $out "setup met"
  } else {
    puts $out "setup FAILED"
  }
}
