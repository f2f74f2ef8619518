// Manufacturing testbench on the synthesized lb_mfg, after the CUT model: the netlist's
// configuration and its wrapper in place of rtl/lb_mfg.f, and no coverage binds into RTL
dv/tb/lb_tb_model_pkg.sv
dv/tb/lb_tb_sb_pkg.sv
dv/tb/lb_tb_clock.sv
dv/tb/lb_tb_apb_bfm.sv
dv/tb/lb_tb_pmu.sv
dv/tb/lb_tb_checks.sv
dv/gls/lb_gls_mfg_cfg_pkg.sv
dv/mfg/lb_mfg_model_pkg.sv
dv/mfg/lb_mfg_jtag_bfm.sv
dv/mfg/lb_mfg_tester.sv
dv/mfg/lb_mfg_tb_top.sv
dv/gls/lb_gls_mfg.sv
