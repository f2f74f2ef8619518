[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CLK_PER_TCK=10 -G ZERO_DATA=1 --top lb_fv_jtag lb_pkg.sv lb_sync.sv lb_tap.sv lb_jtag_bridge.sv lb_fv_jtag.sv
prep -top lb_fv_jtag

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_tap.sv
../../rtl/lb_jtag_bridge.sv
lb_fv_jtag.sv
