source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(ULN_PNR_STAGE)
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

# the flow's own extraction of the routed wires, or placement estimates for an earlier stage
if {$stage == "6_final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set out [open $::env(REPORTS_DIR)/uln_pnr.rpt w]
} else {
  estimate_parasitics -placement
  set out [open $::env(REPORTS_DIR)/uln_pnr_$stage.rpt w]
}
set block [ord::get_db_block]

# One path per endpoint is asked for, with room for every endpoint of the design, so the count
# cannot be cut short.
proc negative_endpoints {corner delay} {
  set failing [dict create]
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
    -group_path_count [expr {max(1, [sta::endpoint_count])}] -endpoint_path_count 1] {
    if {[get_property $path_end slack] < 0} {
      dict set failing [get_full_name [get_property $path_end endpoint]] 1
    }
  }
  return [dict size $failing]
}

# worst path of a corner over every path group, written in full to the log
# The path ends of a search are freed by the next search, so each one is printed at once.
proc report_worst_path {out corner check kind args} {
  set delay [expr {$check == "setup" ? "max" : "min"}]
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
    {*}$args] 0]
  if {$path_end == ""} {
    puts $out "$corner $check $kind none"
    return
  }
  set endpoint [get_property $path_end endpoint]
  puts $out [format "%s %s %s %.1f %s to %s" $corner $check $kind [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name $endpoint]]
  puts "\n== $corner $check, worst $kind"
  report_checks -path_delay $delay -corner $corner -to $endpoint -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1
}

# slack per corner
puts $out "== slack per corner (ps)"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $out [format "%s %s worst %.1f tns %.1f negative endpoints %d" $corner $check \
      [sta::worst_slack -corner $corner -$delay] \
      [sta::total_negative_slack -corner $corner -$delay] [negative_endpoints $corner $delay]]
    report_worst_path $out $corner $check path
    report_worst_path $out $corner $check output -to [all_outputs]
    if {$check == "hold"} {
      report_worst_path $out $corner $check input -from [all_inputs -no_clocks]
    }
  }
}

# placement
puts $out "\n== placement"
set unplaced 0
foreach inst [$block getInsts] {
  if {[lsearch -exact {NONE UNPLACED} [$inst getPlacementStatus]] >= 0} {
    incr unplaced
  }
}
puts $out "instances [llength [$block getInsts]] unplaced $unplaced"

# routing
# A signal net with two or more terminals must carry a routed wire. Power nets are left out
# because they are special nets.
puts $out "\n== routing"
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts $out "unrouted net [$net getName]"
    }
  }
}
puts $out "signal nets $signal_nets unrouted $unrouted"

# reset tree
# The tree is followed from the rst_n port through buffers and inverters. The first net must feed
# buffers only, and no net of the tree may drive more than 64 loads.
proc net_sinks {net} {
  set sinks {}
  foreach iterm [$net getITerms] {
    if {[$iterm isInputSignal]} {
      lappend sinks $iterm
    }
  }
  return $sinks
}

proc is_buffer {inst} {
  set master [$inst getMaster]
  return [expr {[$master getType] == "CORE" && [regexp {^(BUF|INV|HB)} [$master getName]]}]
}

puts $out "\n== reset tree"
set port [$block findBTerm rst_n]
if {$port == "NULL"} {
  error "no rst_n port in [$block getName]"
}
set port_net [$port getNet]
set port_sinks [net_sinks $port_net]
set port_other 0
foreach iterm $port_sinks {
  if {![is_buffer [$iterm getInst]]} {
    incr port_other
  }
}
set tree_nets 0
set tree_buffers 0
set tree_fanout 0
set pending [list $port_net]
while {[llength $pending]} {
  set net [lindex $pending 0]
  set pending [lrange $pending 1 end]
  incr tree_nets
  set sinks [net_sinks $net]
  set tree_fanout [expr {max($tree_fanout, [llength $sinks])}]
  foreach iterm $sinks {
    set inst [$iterm getInst]
    if {[is_buffer $inst]} {
      incr tree_buffers
      foreach output [$inst getITerms] {
        if {[$output isOutputSignal] && [$output getNet] != "NULL"} {
          lappend pending [$output getNet]
        }
      }
    }
  }
}
puts $out "port sinks [llength $port_sinks] not buffers $port_other"
puts $out "tree nets $tree_nets buffers $tree_buffers largest fanout $tree_fanout limit 64"

# hold buffers per unit
# The repair names its hold buffers hold<n>. Each is counted at the unit of the first pin behind
# its chain that is not another hold buffer, and a top-level sink is an input buffer of a port.
proc is_hold_buffer {inst} {
  return [regexp {(^|/)hold[0-9]+$} [$inst getName]]
}

proc hold_sink_unit {inst} {
  set visited 0
  while {$visited < 1000} {
    incr visited
    set next ""
    foreach output [$inst getITerms] {
      if {![$output isOutputSignal] || [$output getNet] == "NULL"} {
        continue
      }
      foreach sink [net_sinks [$output getNet]] {
        if {[is_hold_buffer [$sink getInst]]} {
          set next [$sink getInst]
          continue
        }
        set parts [split [[$sink getInst] getName] "/"]
        if {[llength $parts] == 1} {
          return ports
        }
        if {[llength $parts] == 2} {
          return [lindex $parts 0]
        }
        return [join [lrange $parts 0 1] "/"]
      }
      foreach bterm [[$output getNet] getBTerms] {
        return ports
      }
    }
    if {$next == ""} {
      return unconnected
    }
    set inst $next
  }
  return unconnected
}

puts $out "\n== hold buffers per unit"
array set hold_count {}
set hold_total 0
foreach inst [$block getInsts] {
  if {![is_hold_buffer $inst]} {
    continue
  }
  set unit [hold_sink_unit $inst]
  regsub {\[[0-9]+\].*$} $unit {} unit
  if {![info exists hold_count($unit)]} {
    set hold_count($unit) 0
  }
  incr hold_count($unit)
  incr hold_total
}
foreach unit [lsort [array names hold_count]] {
  puts $out [format "%-32s %6d" $unit $hold_count($unit)]
}
puts $out [format "%-32s %6d" total $hold_total]

# flow stages
# Time and peak resident memory are read from the last line of each stage's log, because the
# metrics files of the stages hold neither. A stage still running has only its .tmp.log, so it is
# listed as missing. The expected logs are those of the flow release in use.
set stage_groups {
  synthesis {^1_} {1_1_yosys_canonicalize 1_2_yosys 1_synth}
  floorplan {^2_} {2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn}
  placement {^3_} {3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized 3_5_place_dp}
  clock_tree {^4_} {4_1_cts}
  global_routing {^5_1_} {5_1_grt}
  detailed_routing {^5_2_} {5_2_route}
  rest {^[0-9]} {5_3_fillcell 6_1_fill 6_1_merge 6_report}
}

proc log_figures {path} {
  set file [open $path]
  set figures ""
  foreach line [split [read $file] "\n"] {
    if {[regexp {^Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: ([0-9]+)KB\.} $line -> \
      elapsed memory]} {
      set seconds 0.0
      foreach part [split $elapsed ":"] {
        set seconds [expr {$seconds * 60 + [scan $part %f]}]
      }
      set figures [list $seconds $memory]
    }
  }
  close $file
  return $figures
}

proc format_time {seconds} {
  set seconds [expr {round($seconds)}]
  return [format "%d:%02d:%02d" [expr {$seconds / 3600}] [expr {$seconds / 60 % 60}] \
    [expr {$seconds % 60}]]
}

puts $out "\n== flow stages (time h:mm:ss, peak memory MB)"
foreach {group pattern expected} $stage_groups {
  set group_of($group) {}
}
foreach path [lsort [glob -nocomplain -directory $::env(LOG_DIR) {[0-9]_*.log}]] {
  set name [file rootname [file tail $path]]
  if {[string match *.tmp $name]} {
    continue
  }
  foreach {group pattern expected} $stage_groups {
    if {[regexp $pattern $name]} {
      lappend group_of($group) $name
      break
    }
  }
}
set total_seconds 0.0
set total_memory 0
set total_counted 0
set partial 0
foreach {group pattern expected} $stage_groups {
  set missing {}
  foreach name $expected {
    if {[lsearch -exact $group_of($group) $name] < 0} {
      lappend missing $name
    }
  }
  set unreadable {}
  set seconds 0.0
  set memory 0
  set counted 0
  foreach name $group_of($group) {
    set figures [log_figures $::env(LOG_DIR)/$name.log]
    if {$figures == ""} {
      lappend unreadable $name
      continue
    }
    set seconds [expr {$seconds + [lindex $figures 0]}]
    set memory [expr {max($memory, [lindex $figures 1] / 1024)}]
    incr counted
  }
  if {$counted} {
    set line [format "%-17s %s %6d logs %d" $group [format_time $seconds] $memory $counted]
  } else {
    set line [format "%-17s none" $group]
  }
  if {[llength $missing]} {
    append line " missing [join $missing]"
  }
  if {[llength $unreadable]} {
    append line " no figures [join $unreadable]"
  }
  puts $out $line
  set total_seconds [expr {$total_seconds + $seconds}]
  set total_memory [expr {max($total_memory, $memory)}]
  incr total_counted $counted
  if {[llength $missing] || [llength $unreadable]} {
    set partial 1
  }
}
puts $out [format "%-17s %s %6d logs %d%s" total [format_time $total_seconds] $total_memory \
  $total_counted [expr {$partial ? " partial" : ""}]]

close $out
