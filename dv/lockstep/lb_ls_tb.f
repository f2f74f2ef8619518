// Lockstep comparator testbench on the default configuration
-f dv/lockstep/lb_ls_tb_common.f
