// Memory BIST reference integration, paths from the repository root
rtl/lb_mbist_pkg.sv
rtl/lb_sync.sv
rtl/lb_mbist_ram.sv
rtl/lb_mbist_collar.sv
rtl/lb_mbist_regs.sv
rtl/lb_mbist_agen.sv
rtl/lb_mbist_seq.sv
rtl/lb_mbist_cmp.sv
rtl/lb_mbist_bira_sub.sv
rtl/lb_mbist_bira.sv
rtl/lb_mbist.sv
rtl/lb_mbist_top.sv
