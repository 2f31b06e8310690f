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
