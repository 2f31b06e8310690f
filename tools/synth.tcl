# ============================================================================
# synth.tcl : gatesyn synthesis of one top against ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
set top      ""
set top_list ""
set out_dir  ""
set sdc_file ""
set threads  1
set skipped  {}
set params   {}
set libs     {}
set dont_use {}
set boxes    {}
set effort   medium
set gate     ""

foreach {option value} $argv {
  switch -- $option {
    -top      { set top $value }
    -list     { set top_list $value }
    -out      { set out_dir $value }
    -sdc      { set sdc_file $value }
    -threads  { set threads $value }
    -skip     { lappend skipped $value }
    -param    { lappend params $value }
    -lib      { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -blackbox { lappend boxes $value }
    -effort   { set effort $value }
    -gate     { set gate $value }
    default   { error "synth.tcl: unknown option $option" }
  }
}

foreach required {top top_list out_dir sdc_file} {
  if {[set $required] eq ""} {
    error "synth.tcl: -[string map {top_list list out_dir out sdc_file sdc} $required] is required"
  }
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# The shipped lists carry the macros' simulation models through a nested
# list. Those lists are given with -skip, so that the macros stay library
# cells from their Liberty views and are never built from the models.
proc read_list {path skipped sources_name defines_name} {
  upvar $sources_name sources
  upvar $defines_name defines
  set channel [open $path r]
  set text [read $channel]
  close $channel

  foreach line [split $text "\n"] {
    regsub {//.*$|#.*$} $line "" line
    foreach word $line {
      if {[info exists nested]} {
        if {[lsearch -exact $skipped $word] < 0} {
          read_list $word $skipped sources defines
        }
        unset nested
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word "+"] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set defines {}
read_list $top_list $skipped sources defines

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The first library sets the time unit, so the standard cells (ps) must come
# ahead of the macros (ns).
set_thread_count $threads
read_liberty $libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
foreach param $params {
  lappend read_options -parameter $param
}
# Units that are synthesized in runs of their own stay instances here
foreach box $boxes {
  lappend read_options -blackbox $box
}
read_rtl {*}$read_options $sources

# Registers keep their polarity so that the netlist can be proved against
# the RTL register by register.
set_design_rules -same_polarity

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
synthesize -effort $effort

file mkdir $out_dir
write_netlist $out_dir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results                            > $out_dir/results.rpt
report_checks -path_count 20              > $out_dir/timing.rpt
# The endpoint list takes tens of minutes where black boxes join wide buses
# at full size, and no summary field reads it, so it is left out there.
if {[llength $boxes] == 0} {
  report_checks -format end -path_count 200 > $out_dir/endpoints.rpt
}
report_estimate -path_count 4             > $out_dir/estimate.rpt
report_cell_usage                         > $out_dir/cells.rpt
report_memories                           > $out_dir/memories.rpt

# ----------------------------------------------------------------------------
# Latches
# ----------------------------------------------------------------------------
# The timer does not count the clock gate cell as a register, so every
# level-sensitive register is a latch of the RTL, and the run fails on it.
set latches [all_registers -level_sensitive -cells]
set channel [open $out_dir/latches.rpt w]
foreach cell $latches {
  puts $channel "[get_full_name $cell] [get_property $cell ref_name]"
}
close $channel

set gate_count 0
if {$gate ne ""} {
  set gate_count [llength [get_cells -quiet -filter "ref_name == $gate" *]]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set results [read_text $out_dir/results.rpt]
regexp -line {^cells\s+(\d+)}     $results -> cell_count
regexp -line {^registers\s+(\d+)} $results -> register_count
regexp -line {^area\s+(\S+)}      $results -> area
# Black boxes are instances of units run alone, neither cells nor macros here
set box_count   0
set macro_count 0
foreach cell [get_cells -quiet -filter "is_macro==true" *] {
  if {[lsearch -exact $boxes [get_property $cell ref_name]] >= 0} {
    incr box_count
  } else {
    incr macro_count
  }
}
set cell_count [expr {$cell_count - $box_count}]
set period      [get_property [lindex [get_clocks clk] 0] period]

# Ideal clock, wires by fan-out
set ideal_slack [worst_slack -max]
set ideal_start ""
set ideal_end   ""
regexp -line {^Endpoint\s+(\S+),}  [read_text $out_dir/timing.rpt] -> ideal_end
regexp -line {^Startpoint\s+(\S+),} [read_text $out_dir/timing.rpt] -> ideal_start

# Layout estimate: clock tree, placed wires and port buffers
set estimate_slack 1e30
set estimate_start ""
set estimate_end   ""
foreach {-> from to slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} [read_text $out_dir/estimate.rpt]] {
  if {$slack < $estimate_slack} {
    set estimate_slack $slack
    set estimate_start $from
    set estimate_end   $to
  }
}

proc slack_text {slack} {
  if {$slack >= 1e29} { return "none (no timed path)" }
  return [format "%.1f" $slack]
}

set channel [open $out_dir/summary.txt w]
puts $channel [format "%-22s %s" top $top]
puts $channel [format "%-22s %s" list $top_list]
puts $channel [format "%-22s %s" parameters [expr {[llength $params] ? [join $params " "] : "default"}]]
puts $channel [format "%-22s %s" black_boxes [expr {[llength $boxes] ? [join $boxes " "] : "none"}]]
puts $channel [format "%-22s %s" period_ps $period]
puts $channel [format "%-22s %s" cells $cell_count]
puts $channel [format "%-22s %s" registers $register_count]
puts $channel [format "%-22s %s" macros $macro_count]
puts $channel [format "%-22s %s" clock_gates $gate_count]
puts $channel [format "%-22s %s" latches [llength $latches]]
puts $channel [format "%-22s %s" area_um2 $area]
puts $channel [format "%-22s %s" setup_slack_ps [slack_text $estimate_slack]]
if {$estimate_slack < 0} {
  puts $channel [format "%-22s %s" worst_start $estimate_start]
  puts $channel [format "%-22s %s" worst_end $estimate_end]
}
puts $channel [format "%-22s %s" ideal_setup_slack_ps [slack_text $ideal_slack]]
if {$ideal_slack < 0} {
  puts $channel [format "%-22s %s" ideal_worst_start $ideal_start]
  puts $channel [format "%-22s %s" ideal_worst_end $ideal_end]
}
close $channel

if {[llength $latches] > 0} {
  error "synth.tcl: [llength $latches] latches, listed in $out_dir/latches.rpt"
}
