dv/cut/lb_tb_cut_plan_pkg.sv
dv/cut/lb_tb_cut_pkg.sv
dv/cut/lb_tb_scan_ff.sv
dv/cut/lb_tb_scan_chain.sv
dv/cut/lb_tb_clk_gate.sv
dv/cut/lb_tb_ram.sv
dv/cut/lb_tb_cut_regs.sv
dv/cut/lb_tb_cut_sense_channel.sv
dv/cut/lb_tb_cut_sense.sv
dv/cut/lb_tb_cut_detect.sv
dv/cut/lb_tb_cut_stim_timer.sv
dv/cut/lb_tb_cut_stim.sv
dv/cut/lb_tb_cut_electrode.sv
dv/cut/lb_tb_cut_safety.sv
dv/cut/lb_tb_cut_monitor.sv
dv/cut/lb_tb_cut_wave.sv
dv/cut/lb_tb_cut_host.sv
dv/cut/lb_tb_cut_telem.sv
dv/cut/lb_tb_cut_house.sv
dv/cut/lb_tb_cut.sv
