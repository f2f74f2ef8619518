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
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*jtag_done*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*jtag_error*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*jtag_rdata*"

// The field build has no signature store, so lb_acc leaves the signatures unread.
lint_off -rule UNUSEDSIGNAL -file "*/lb_acc.sv" -match "*sig_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_acc.sv" -match "*sig_interval*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_acc.sv" -match "*sig_value*"

// The field build has no decompressor or compactor, so the channel strobe and
// the masked samples that feed them are left unread in lb_core.
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*occ_chan_strobe*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*cmp_sample_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/lb_core.sv" -match "*cmp_sample_kept*"

// The memory BIST package holds the limits and helpers of every unit and of
// the testbench, and its geometry functions read only the fields they need.
lint_off -rule UNUSEDPARAM -file "*/lb_mbist_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lb_mbist_pkg.sv" -match "*function variable*"
