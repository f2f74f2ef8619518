# Constraints from clock tree synthesis on, sourced before CTS and the report.
# The reset tree is buffered by now, so the false path through the reset
# synchronizer output is dropped, and recovery, removal and its two data loads
# are timed. The SDC that CTS writes keeps this for the later stages.
source [file join [file dirname [info script]] gating_check.tcl]

set reset_out [get_pins -of_objects [get_cells u_core.u_rst_sync.rst_out_n* \
  -filter "ref_name =~ DFF*"] -filter "direction == output"]
if { [llength $reset_out] != 1 } {
  error "reset synchronizer output not found"
}
unset_path_exceptions -through $reset_out
