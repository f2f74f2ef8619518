`verilator_config
// Lint waivers for every build, each with its reason

// The shared packages hold the constants and types of both builds and of the
// testbench, so a given build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/lb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lb_const_pkg.sv"

// The reset is used synchronously only in the disable iff clauses of the
// concurrent assertions, which are not synthesized.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*n*"

// The field build has no JTAG start, so the accept output of its tied-off
// request is left open.
lint_off -rule UNUSEDSIGNAL -file "*/lb_field.sv" -match "*jtag_start_ok*"
