// Lockstep comparator testbench with 8-bit compare groups
+define+LB_LS_TB_GROUP_BITS=8
-f dv/lockstep/lb_ls_tb_common.f
