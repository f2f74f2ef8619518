# Timing report of the synthesized netlist, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl

# The flow's rewritten 1_synth.sdc drops set_clock_gating_check, so we read
# the verbatim copy of the build's SDC
load_design 1_synth.odb 1_2_yosys.sdc

# The mapped netlist has no buffer trees, and the slew of the unbuffered reset
# net spills into every data path that shares a gate with it. We buffer and
# size without placement first, as placement will, so that the figures are
# those of a repaired netlist.
repair_design -pre_placement

set setup_corner WC
set hold_corner BC
set path_count 10
set report_dir $::env(REPORTS_DIR)
set timing_file $report_dir/synth_timing.rpt
set setup_file $report_dir/synth_paths_setup.rpt
set hold_file $report_dir/synth_paths_hold.rpt
set gating_file $report_dir/synth_paths_gating.rpt
set internal_file $report_dir/synth_paths_internal.rpt
set stat_file $report_dir/synth_stat.txt
set check_file $report_dir/synth_check_setup.rpt
set summary_file $report_dir/synth_summary.txt

# Write the reports
proc write_section { channel name lines } {
  puts $channel "==== section $name"
  foreach line $lines {
    puts $channel $line
  }
  puts $channel "==== end $name"
}

set channel [open $timing_file w]
foreach {corner min_max} [list $setup_corner -max $hold_corner -min] {
  set check [expr { $min_max eq "-max" ? "setup" : "hold" }]
  write_section $channel "${check}_$corner" [list \
    [format "worst_slack %.2f" [sta::worst_slack -corner $corner $min_max]] \
    [format "wns %.2f" [sta::worst_negative_slack -corner $corner $min_max]] \
    [format "tns %.2f" [sta::total_negative_slack -corner $corner $min_max]]]
}
close $channel

check_setup -verbose > $check_file

report_checks -path_delay max -corner $setup_corner -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1 > $setup_file
report_checks -path_delay min -corner $hold_corner -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1 > $hold_file

report_checks -path_delay max -corner $setup_corner \
  -from [all_registers -edge_triggered -clock_pins] \
  -to [all_registers -edge_triggered -data_pins] > $internal_file

# The clock gate's enable, in the builds that have one (CLOCK_GATE_NET)
set gated [expr { [info exists ::env(CLOCK_GATE_NET)] && $::env(CLOCK_GATE_NET) ne "" }]
if { $gated } {
  set gate_enable [get_pins -of_objects [get_nets $::env(CLOCK_GATE_NET)] \
    -filter "direction == input"]
  if { [llength $gate_enable] == 0 } {
    error "clock gate enable $::env(CLOCK_GATE_NET) not found"
  }
  report_checks -path_delay max -corner $setup_corner -to $gate_enable > $gating_file
  report_checks -path_delay min -corner $hold_corner -to $gate_enable >> $gating_file
}

# Read them back
proc read_file { file_name } {
  if { ![file exists $file_name] } {
    error "report $file_name is missing"
  }
  set channel [open $file_name r]
  set text [read $channel]
  close $channel
  return $text
}

proc read_section { text name } {
  if { ![regexp "==== section $name\n(.*?)==== end $name" $text -> body] } {
    error "section $name is missing"
  }
  return $body
}

proc read_number { text key } {
  if { ![regexp -line "^$key (-?\[0-9.e+-\]+)$" $text -> value] } {
    error "no number for $key"
  }
  return $value
}

# One row per path: start, end, slack and the number of cells between start
# and end, buffers included
proc read_paths { file_name } {
  set rows {}
  set blocks [lrange [split [string map {"Startpoint: " "\x01"} [read_file $file_name]] "\x01"] 1 end]
  foreach block $blocks {
    if {
      ![regexp {^(\S+)\s*\(([^)]*)\)} $block -> start start_kind]
      || ![regexp {Endpoint: (\S+)\s*\(([^)]*)\)} $block -> end end_kind]
      || ![regexp -line {^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $block -> slack]
      || ![regexp {\n-+\n(.*?)data arrival time} $block -> arrival]
    } {
      error "unparsed path in $file_name: [string range $block 0 200]"
    }
    set cells 0
    foreach line [split $arrival "\n"] {
      if { [regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+\S+\s+\(([^)]+)\)\s*$} $line -> cell] } {
        if { $cell ne "in" && $cell ne "out" } {
          incr cells
        }
      }
    }
    # Clock pin and output of a launching register, data pin of a capturing one
    if { ![string match "input port*" $start_kind] } {
      incr cells -2
    }
    if { ![string match "output port*" $end_kind] } {
      incr cells -1
    }
    if { $cells < 0 } {
      error "bad path depth in $file_name from $start to $end"
    }
    lappend rows [list $start $end $slack $cells]
  }
  return $rows
}

set timing [read_file $timing_file]
set setup [read_section $timing "setup_$setup_corner"]
set hold [read_section $timing "hold_$hold_corner"]

# Only unconstrained endpoints are expected, the loads cut with the reset net
set unconstrained {}
set warning ""
foreach line [split [read_file $check_file] "\n"] {
  if { [regexp {^Warning: (.*)$} $line -> warning] } {
    if { ![regexp {unconstrained endpoint} $warning] } {
      error "check_setup: $warning"
    }
  } elseif { [regexp {^\s+(\S+)$} $line -> name] && $warning ne "" } {
    lappend unconstrained $name
  } elseif { [string trim $line] ne "" } {
    error "unparsed line in $check_file: $line"
  }
}

set stat [read_file $stat_file]
if {
  ![regexp -line {^\s*([0-9]+)\s+\S+\s+cells$} $stat -> cell_count]
  || ![regexp "Chip area for module '\\\\$::env(DESIGN_NAME)': (\[0-9.\]+)" $stat -> area]
} {
  error "cell count or area missing from $stat_file"
}

set setup_paths [lrange [read_paths $setup_file] 0 [expr { $path_count - 1 }]]
set hold_paths [read_paths $hold_file]
set gating_paths [expr { $gated ? [read_paths $gating_file] : {} }]
# One path per clock group, tck adds its own in the manufacturing build
set internal_paths [lsort -real -index 2 [read_paths $internal_file]]
if { [llength $setup_paths] < $path_count || [llength $hold_paths] == 0
  || [llength $gating_paths] != 2 * $gated || [llength $internal_paths] == 0 } {
  error "too few paths in the path reports"
}

# Summary
set lines [list \
  "cells $cell_count" \
  "area_um2 $area" \
  "setup_${setup_corner}_worst_slack_ps [read_number $setup worst_slack]" \
  "setup_${setup_corner}_wns_ps [read_number $setup wns]" \
  "setup_${setup_corner}_tns_ps [read_number $setup tns]" \
  "hold_${hold_corner}_worst_slack_ps [read_number $hold worst_slack]" \
  "hold_${hold_corner}_wns_ps [read_number $hold wns]" \
  "hold_${hold_corner}_tns_ps [read_number $hold tns]" \
  "unconstrained_endpoints [join $unconstrained { }]" \
  "" \
  "worst flop to flop path at $setup_corner" \
  [format "%-8s %-6s %s -> %s" {*}[lrange [lindex $internal_paths 0] 2 3] \
    {*}[lrange [lindex $internal_paths 0] 0 1]] \
  "" \
  "$path_count worst setup paths at $setup_corner" \
  "" \
  [format "%-8s %-6s %s" slack_ps depth "start -> end"]]
foreach row $setup_paths {
  lassign $row start end slack cells
  lappend lines [format "%-8s %-6s %s -> %s" $slack $cells $start $end]
}
if { $gated } {
  set lines [linsert $lines 8 \
    "gating_setup_${setup_corner}_slack_ps [lindex $gating_paths 0 2]" \
    "gating_hold_${hold_corner}_slack_ps [lindex $gating_paths 1 2]"]
}
set channel [open $summary_file w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]

# Hold is only indicative before clock tree synthesis, setup must close
if { [read_number $setup wns] < 0 } {
  error "setup fails at $setup_corner"
}
