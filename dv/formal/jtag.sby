[options]
mode bmc
depth 220
multiclock on

[engines]
abc scorr; dc2; dretime; dc2; bmc3

[script]
read_verilog -formal lb_fv_reset_window.v
read_slang -D SYNTHESIS -G TAP_RESET_CLK_EDGES=0 -G START_IN_SCAN=1 --top lb_fv_jtag lb_pkg.sv lb_sync.sv lb_tap.sv lb_jtag_bridge.sv lb_fv_jtag.sv
read_verilog -formal lb_fv_jtag_paced.v
prep -top lb_fv_jtag_paced

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_tap.sv
../../rtl/lb_jtag_bridge.sv
lb_fv_jtag.sv
lb_fv_reset_window.v
lb_fv_jtag_paced.v
