`verilator_config
// Lint waivers for every build, each with its reason

// The shared packages hold the constants and types of both builds and of the
// testbench, so a given build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/lb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lb_const_pkg.sv"

// The reset is used synchronously only in the disable iff clauses of the
// concurrent assertions, which are not synthesized.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*n*"

// The field build ties off the manufacturing ports of lb_core, so their
// outputs are left open in lb_field and their inputs unread in lb_core.
lint_off -rule UNUSEDSIGNAL -file "*/lb_field.sv" -match "*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*tck*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*trst_n*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*tms*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*tdi*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*chan_in*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*jtag_start_ok*"
