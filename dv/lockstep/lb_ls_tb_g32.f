// Lockstep comparator testbench with 32-bit compare groups
+define+LB_LS_TB_GROUP_BITS=32
-f dv/lockstep/lb_ls_tb_common.f
