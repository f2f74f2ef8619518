// Lockstep comparator testbench with the checker one cycle behind
+define+LB_LS_TB_DELAY=1
-f dv/lockstep/lb_ls_tb_common.f
