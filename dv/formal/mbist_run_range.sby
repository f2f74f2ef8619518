[options]
mode bmc
depth 36

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -G FIXED=0 --top lb_fv_mbist_run lb_mbist_pkg.sv lb_mbist_agen.sv lb_mbist_seq.sv lb_fv_mbist_run.sv
prep -top lb_fv_mbist_run

[files]
../../rtl/lb_mbist_pkg.sv
../../rtl/lb_mbist_agen.sv
../../rtl/lb_mbist_seq.sv
lb_fv_mbist_run.sv
