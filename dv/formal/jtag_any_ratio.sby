[options]
mode bmc
depth 72
multiclock on

[engines]
abc bmc3

[script]
read_verilog -formal lb_fv_reset_window.v
read_slang -D SYNTHESIS --top lb_fv_jtag lb_pkg.sv lb_sync.sv lb_tap.sv lb_jtag_bridge.sv lb_fv_jtag.sv
prep -top lb_fv_jtag

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_tap.sv
../../rtl/lb_jtag_bridge.sv
lb_fv_jtag.sv
lb_fv_reset_window.v
