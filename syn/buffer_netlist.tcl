source $::env(SCRIPTS_DIR)/util.tcl

proc read_text {path} {
  set file [open $path r]
  set text [read $file]
  close $file
  return $text
}

# ports of the first module whose name starts with the prefix, as {direction name msb lsb}
proc module_ports {text prefix} {
  set start [string first "module $prefix" $text]
  if {$start < 0} {
    error "no module $prefix in the core netlist"
  }
  set end [string first "endmodule" $text $start]
  set ports {}
  foreach line [split [string range $text $start $end] "\n"] {
    if {[regexp {^\s*(input|output|inout)\s+(?:\[(-?[0-9]+):(-?[0-9]+)\]\s+)?\\?(\S+)\s*;} $line -> \
      direction msb lsb name]} {
      lappend ports [list $direction $name $msb $lsb]
    }
  }
  if {[llength $ports] == 0} {
    error "module $prefix has no ports"
  }
  return $ports
}

# One abstract LEF macro per black-box type, with a pin for every bit of the core's ports. The
# Verilog reader escapes the brackets of an instance type, so the macro name carries them escaped.
proc write_blackbox_lef {path types ports} {
  set file [open $path w]
  puts $file "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
  foreach type $types {
    set macro [string map {\[ \\\[ \] \\\]} $type]
    puts $file "MACRO $macro\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 10 BY 10 ;"
    foreach port $ports {
      lassign $port direction name msb lsb
      if {$msb == ""} {
        set pins [list $name]
      } else {
        set pins {}
        set step [expr {$msb >= $lsb ? -1 : 1}]
        for {set bit $msb} {$bit != $lsb + $step} {incr bit $step} {
          lappend pins "$name\[$bit\]"
        }
      }
      foreach pin $pins {
        puts $file "  PIN $pin\n    DIRECTION [string toupper $direction] ;\n    USE SIGNAL ;"
        puts $file "    PORT\n      LAYER M2 ;\n        RECT 0 0 0.018 0.018 ;\n    END\n  END $pin"
      }
    }
    puts $file "END $macro"
  }
  puts $file "END LIBRARY"
  close $file
}

# libraries and cells
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}

# The core is buffered as its own module, without the wrapper that ties its core number, so that
# the one buffered module can stand for both cores. The top is buffered with the cores as black
# boxes.
set core_prefix {\uln_dec_core$}
set netlist_text [read_text $::env(ULN_NETLIST)]
if {$::env(ULN_BUFFER) == "core"} {
  if {![regexp {module \\(uln_dec_core\$\S+)} $netlist_text -> top]} {
    error "no core module in $::env(ULN_NETLIST)"
  }
} else {
  set top uln_top
  set types [lsort -unique [regexp -all -inline {\\uln_dec_core\$\S+} $netlist_text]]
  set types [lmap type $types {string range $type 1 end}]
  if {[llength $types] == 0} {
    error "no black-box core in $::env(ULN_NETLIST)"
  }
  set ports [module_ports [read_text $::env(ULN_CORE_BUFFERED)] $core_prefix]
  set lef [file rootname $::env(ULN_OUTPUT)]_blackbox.lef
  write_blackbox_lef $lef $types $ports
  read_lef $lef
}
unset netlist_text

read_verilog $::env(ULN_NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# same repair as the core report
# The top's own ports get the buffers the flow puts on them at placement, because repair_design
# leaves a net driven by an input port alone. rst_n would otherwise drive every reset tree root
# and both cores from the port.
set_dont_use $::env(DONT_USE_CELLS)
set cells_before [sta::network_leaf_instance_count]
if {$::env(ULN_BUFFER) == "rest"} {
  buffer_ports
}
repair_design -pre_placement
puts [format "buffered %s: %d cells before, %d after repair_design -pre_placement" $top $cells_before \
  [sta::network_leaf_instance_count]]
write_verilog $::env(ULN_OUTPUT)
