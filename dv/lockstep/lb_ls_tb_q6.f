// Lockstep comparator testbench with the smallest queue, N + 4 entries
+define+LB_LS_TB_QUEUE_DEPTH=6
-f dv/lockstep/lb_ls_tb_common.f
