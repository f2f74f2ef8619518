# Constraints from clock tree synthesis on, sourced before CTS and the report.
# The reset nets are buffered by now, so the false paths from the reset ports
# are dropped and recovery and removal are timed. The SDC that CTS writes keeps
# this for the later stages.
set reset_ports [get_ports {rst_n fn_rst_n*}]
if { [llength $reset_ports] < 2 } {
  error "reset ports not found"
}
unset_path_exceptions -from $reset_ports
