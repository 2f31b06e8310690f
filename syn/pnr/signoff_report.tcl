# ============================================================================
# signoff_report.tcl : slack, routing and limits after extraction
# ============================================================================

set signoff_report $::env(REPORTS_DIR)/6_signoff.rpt

proc signoff_section {path title} {
  set channel [open $path a]
  puts $channel "\n== $title"
  close $channel
}

close [open $signoff_report w]

# Worst path by corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_section $signoff_report "$check $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full -digits 2 >> $signoff_report
  }
}

# Clock gates and latches
# A clock gate cell holds the only latch of the design, and the timer takes
# it for a gate, not a register. Every level-sensitive register is therefore
# a latch of the RTL. A gate whose output carries another clock than its
# input, or none, would leave its registers on a clock of their own.
# Each corner has its own library, so a gate cell is found once by name.
set gate_names [lsort -unique [lmap lib_cell \
  [get_lib_cells -quiet -filter "is_clock_gate == 1" */*] {get_name $lib_cell}]]
set gate_cells {}
foreach name $gate_names {
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $name" *] {
    lappend gate_cells $cell
  }
}

set gate_enables {}
set gate_clock_faults {}
foreach cell $gate_cells {
  set clock_names {}
  set output_clock_names {}
  foreach pin [get_pins -of_objects $cell] {
    set names [lsort [lmap clock [get_property $pin clocks] {get_name $clock}]]
    if {[get_property $pin direction] eq "output"} {
      set output_clock_names $names
    } elseif {[llength $names] > 0} {
      set clock_names $names
    } else {
      lappend gate_enables $pin
    }
  }
  if {[llength $clock_names] == 0 || $clock_names ne $output_clock_names} {
    lappend gate_clock_faults [get_full_name $cell]
  }
}

set latches [all_registers -level_sensitive -cells]

set channel [open $signoff_report a]
puts $channel "\n== clock gates"
puts $channel "gates [llength $gate_cells]"
puts $channel "enables [llength $gate_enables]"
puts $channel "clock_faults [llength $gate_clock_faults]"
foreach name [lrange $gate_clock_faults 0 19] {
  puts $channel "  $name"
}
puts $channel "\n== latches"
puts $channel "latches [llength $latches]"
foreach cell [lrange $latches 0 19] {
  puts $channel "  [get_full_name $cell] [get_property $cell ref_name]"
}
close $channel

# Clock gating checks on the gate enables, by corner
if {[llength $gate_enables] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      signoff_section $signoff_report "gate $check $corner"
      report_checks -path_delay $delay -corner $corner -to $gate_enables \
        -format full -digits 2 >> $signoff_report
    }
  }
}

# Nets with two or more pins and no wire
set unrouted 0
set unrouted_names {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}

set channel [open $signoff_report a]
puts $channel "\n== unrouted nets"
puts $channel "unrouted $unrouted"
foreach name $unrouted_names {
  puts $channel "  $name"
}
close $channel

# Slew, load and fanout limits by corner, the worst pin of each and then
# every violator
foreach corner $::env(CORNERS) {
  signoff_section $signoff_report "limits $corner"
  report_check_types -max_slew -max_capacitance -max_fanout -corner $corner \
    -digits 2 -no_line_splits >> $signoff_report
  signoff_section $signoff_report "limit violations $corner"
  report_check_types -max_slew -max_capacitance -max_fanout -corner $corner \
    -violators -digits 2 -no_line_splits >> $signoff_report
}
