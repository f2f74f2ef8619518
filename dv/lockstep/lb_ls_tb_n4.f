// Lockstep comparator testbench with the checker four cycles behind
+define+LB_LS_TB_DELAY=4
-f dv/lockstep/lb_ls_tb_common.f
