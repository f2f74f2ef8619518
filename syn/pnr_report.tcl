# Sign-off checks of a routed build, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl

load_design 6_final.odb 6_final.sdc

set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  error "extracted parasitics $spef_file are missing"
}
read_spef $spef_file
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] gating_check.tcl]

set report_dir $::env(REPORTS_DIR)
set log_dir $::env(LOG_DIR)
set summary_file $report_dir/pnr_summary.txt
set check_file $report_dir/pnr_check_setup.rpt
set path_file $report_dir/pnr_paths.rpt
set corners {WC BC}
set failures {}

proc read_file { file_name } {
  if { ![file exists $file_name] } {
    error "report $file_name is missing"
  }
  set channel [open $file_name r]
  set text [read $channel]
  close $channel
  return $text
}

# Cells and area, fill and tap cells left out
set block [ord::get_db_block]
set cell_count 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] ne "CORE" || [string match TAPCELL* [$master getName]] } {
    continue
  }
  incr cell_count
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
if { $cell_count == 0 } {
  error "no standard cells in 6_final.odb"
}

# Unrouted signal nets, every net with two or more pins needs a wire
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}

# Router DRC, from the report of the last iteration and the router log
set drc_text [read_file $report_dir/5_route_drc.rpt]
set drc_count [regexp -all -line {^\s*violation type:} $drc_text]
set route_log [read_file $log_dir/5_2_route.log]
set logged [regexp -all -inline {Number of violations = ([0-9]+)} $route_log]
if { [llength $logged] == 0 } {
  error "no violation count in 5_2_route.log"
}
set drc_logged [lindex $logged end]
if { $drc_logged != $drc_count } {
  error "router log reports $drc_logged violations, 5_route_drc.rpt lists $drc_count"
}

# Constraints, every endpoint timed
check_setup -verbose > $check_file
set check_text [string trim [read_file $check_file]]
if { $check_text ne "" } {
  error "check_setup reports: $check_text"
}

# The synchronized reset is timed after CTS, in the builds that synchronize
# their own reset (RESET_SYNC_CELLS)
if { [info exists ::env(RESET_SYNC_CELLS)] && $::env(RESET_SYNC_CELLS) ne "" } {
  set reset_flop [get_cells $::env(RESET_SYNC_CELLS) -filter "ref_name =~ DFF*"]
  set reset_paths [find_timing_paths -from $reset_flop -path_delay max]
  if { [llength $reset_paths] == 0 } {
    error "no timed path from the reset synchronizer"
  }
}

# Macros, as many as the build places (MACRO_COUNT)
set macro_count 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] eq "BLOCK" } {
    incr macro_count
    if { ![$inst isPlaced] } {
      lappend failures "macro [$inst getName] is not placed"
    }
  }
}
set expected_macros [expr { [info exists ::env(MACRO_COUNT)] ? $::env(MACRO_COUNT) : 0 }]
if { $macro_count != $expected_macros } {
  lappend failures "$macro_count macros placed, $expected_macros expected"
}

# Slack per corner
set lines [list "cells $cell_count" [format "area_um2 %.1f" $area] "macros $macro_count"]
set redirect ">"
foreach corner $corners {
  foreach {check min_max path_delay} {setup -max max hold -min min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    if { ![string is double -strict $slack] || abs($slack) > 1e6 } {
      error "no $check slack at $corner"
    }
    lappend lines [format "%s_%s_worst_slack_ps %.2f" $check $corner $slack]
    if { $slack < 0 } {
      lappend failures "negative $check slack at $corner"
    }
    report_checks -path_delay $path_delay -corner $corner -group_path_count 5 \
      -endpoint_path_count 1 {*}$redirect $path_file
    set redirect ">>"
  }
}

lappend lines "drc_violations $drc_count" "unrouted_nets [llength $unrouted]"
if { $drc_count > 0 } {
  lappend failures "$drc_count router DRC violations"
}
if { [llength $unrouted] > 0 } {
  lappend failures "unrouted nets: [lrange $unrouted 0 9]"
}

set channel [open $summary_file w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]

if { [llength $failures] > 0 } {
  error [join $failures "; "]
}
