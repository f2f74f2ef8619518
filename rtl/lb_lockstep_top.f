// Lockstep comparator reference integration, paths from the repository root
rtl/lb_lockstep_pkg.sv
rtl/lb_sync.sv
rtl/lb_lockstep_delay.sv
rtl/lb_lockstep_cmp.sv
rtl/lb_lockstep_queue.sv
rtl/lb_lockstep_ctrl.sv
rtl/lb_lockstep_regs.sv
rtl/lb_lockstep.sv
rtl/lb_lockstep_top.sv
