# Constraints of lb_lockstep_top from clock tree synthesis on, sourced before
# CTS. The rst_n net is buffered by now, so the false path from the port is
# dropped and recovery and removal are timed. The SDC that CTS writes keeps
# this for the later stages.
set block_reset [get_ports rst_n]
if { [llength $block_reset] != 1 } {
  error "reset port not found"
}
unset_path_exceptions -from $block_reset
