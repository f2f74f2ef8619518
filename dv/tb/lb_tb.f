// Testbench of the field build, after rtl/lb_field.f and the CUT model
dv/tb/lb_tb_cfg_pkg.sv
dv/tb/lb_tb_model_pkg.sv
dv/tb/lb_tb_sb_pkg.sv
dv/tb/lb_tb_clock.sv
dv/tb/lb_tb_apb_bfm.sv
dv/tb/lb_tb_pmu.sv
dv/tb/lb_tb_checks.sv
dv/tb/lb_tb_timing_checks.sv
dv/tb/lb_tb_cover.sv
dv/tb/lb_tb_top.sv
+incdir+dv/tb
+incdir+dv/netlist
+incdir+dv/toggle
dv/netlist/lb_tb_pattern_log.sv
