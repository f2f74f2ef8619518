// Memory BIST testbench on the default configuration, POST at every reset release
-f dv/mbist/lb_mbist_tb_common.f
