// Testbench of the manufacturing build, after rtl/lb_mfg.f and the CUT model
dv/tb/lb_tb_model_pkg.sv
dv/tb/lb_tb_sb_pkg.sv
dv/tb/lb_tb_clock.sv
dv/tb/lb_tb_apb_bfm.sv
dv/tb/lb_tb_pmu.sv
dv/tb/lb_tb_checks.sv
dv/tb/lb_tb_cover.sv
dv/mfg/lb_mfg_cover.sv
dv/mfg/lb_mfg_cfg_pkg.sv
dv/mfg/lb_mfg_model_pkg.sv
dv/mfg/lb_mfg_jtag_bfm.sv
dv/mfg/lb_mfg_tester.sv
dv/mfg/lb_mfg_tb_top.sv
