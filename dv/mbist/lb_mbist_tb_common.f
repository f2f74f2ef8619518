// Memory BIST testbench, paths from the repository root. The fault model replaces
// rtl/lb_mbist_ram.sv, so that file is not listed. Warnings are shown but do not stop the
// build, because make lint checks the RTL.
-Wno-fatal
+incdir+dv/mbist/tests
rtl/lb_mbist_pkg.sv
rtl/lb_sync.sv
rtl/lb_mbist_collar.sv
rtl/lb_mbist_regs.sv
rtl/lb_mbist_agen.sv
rtl/lb_mbist_seq.sv
rtl/lb_mbist_cmp.sv
rtl/lb_mbist_bira_sub.sv
rtl/lb_mbist_bira.sv
rtl/lb_mbist.sv
rtl/lb_mbist_top.sv
dv/mbist/lb_mbist_fault_pkg.sv
dv/mbist/lb_mbist_ram.sv
dv/mbist/lb_mbist_model_pkg.sv
dv/mbist/lb_mbist_tb_pkg.sv
dv/mbist/lb_mbist_tb_if.sv
dv/mbist/lb_mbist_env_pkg.sv
dv/mbist/lb_mbist_test_pkg.sv
dv/mbist/lb_mbist_port_checks.sv
dv/mbist/lb_mbist_tb_cover.sv
dv/mbist/lb_mbist_tb_top.sv
dv/lb_coverage_exit.cpp
