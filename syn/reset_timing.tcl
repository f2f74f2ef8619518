# Constraints from clock tree synthesis on, sourced before CTS and the report.
# The reset tree is buffered by now, so the false path from the reset
# synchronizer is dropped, and recovery, removal and its two data loads are
# timed.
# The SDC that CTS writes keeps this for the later stages.
source [file join [file dirname [info script]] gating_check.tcl]

set reset_flop [get_cells u_core.u_rst_sync.rst_out_n*]
if { [llength $reset_flop] != 1 } {
  error "reset synchronizer output flop not found"
}
unset_path_exceptions -from $reset_flop
