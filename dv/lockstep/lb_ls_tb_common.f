// Lockstep comparator testbench, paths from the repository root. Warnings are shown but do
// not stop the build, because make lint checks the RTL.
-Wno-fatal
+incdir+dv/lockstep/tests
-f rtl/lb_lockstep_top.f
dv/lockstep/lb_ls_tb_pkg.sv
dv/lockstep/lb_ls_model_pkg.sv
dv/lockstep/lb_ls_tb_if.sv
dv/lockstep/lb_ls_fault_if.sv
dv/lockstep/lb_ls_env_pkg.sv
dv/lockstep/lb_ls_test_pkg.sv
dv/lockstep/lb_ls_tb_core.sv
dv/lockstep/lb_ls_tb_faults.sv
dv/lockstep/lb_ls_tb_cover.sv
dv/lockstep/lb_ls_tb_top.sv
dv/lb_coverage_exit.cpp
