[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G POST=1 --top lb_fv_mbist_bus lb_mbist_pkg.sv lb_mbist_seq.sv lb_fv_mbist_bus.sv
prep -top lb_fv_mbist_bus

[files]
../../rtl/lb_mbist_pkg.sv
../../rtl/lb_mbist_seq.sv
lb_fv_mbist_bus.sv
