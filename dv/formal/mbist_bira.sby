[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -G SPARE_ROWS=1 -G SPARE_IOS=1 --top lb_fv_mbist_bira lb_mbist_pkg.sv lb_mbist_bira_sub.sv lb_mbist_bira.sv lb_fv_mbist_bira.sv
prep -top lb_fv_mbist_bira

[files]
../../rtl/lb_mbist_pkg.sv
../../rtl/lb_mbist_bira_sub.sv
../../rtl/lb_mbist_bira.sv
lb_fv_mbist_bira.sv
