// Manufacturing build, paths from the repository root
rtl/lb_pkg.sv
rtl/lb_const_pkg.sv
rtl/lb_sync.sv
rtl/lb_rst_sync.sv
rtl/lb_iso_cell.sv
rtl/lb_clk_gate.sv
rtl/lb_acc.sv
rtl/lb_tap.sv
rtl/lb_jtag_bridge.sv
rtl/lb_seq_check.sv
rtl/lb_seq_sched.sv
rtl/lb_seq_timer.sv
rtl/lb_seq.sv
rtl/lb_pwr.sv
rtl/lb_occ.sv
rtl/lb_prpg.sv
rtl/lb_hold.sv
rtl/lb_decomp.sv
rtl/lb_compact.sv
rtl/lb_cmp.sv
rtl/lb_core.sv
rtl/lb_mfg.sv
