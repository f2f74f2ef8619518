[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top lb_fv_occ lb_pkg.sv lb_occ.sv lb_fv_occ.sv
prep -top lb_fv_occ

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_occ.sv
lb_fv_occ.sv
