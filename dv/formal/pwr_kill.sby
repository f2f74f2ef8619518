[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top lb_fv_pwr_kill lb_pkg.sv lb_sync.sv lb_pwr.sv lb_fv_pwr_kill.sv
prep -top lb_fv_pwr_kill

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_pwr.sv
lb_fv_pwr_kill.sv
