// Memory BIST testbench on the default configuration without POST
+define+LB_MBIST_TB_NO_POST
-f dv/mbist/lb_mbist_tb_common.f
