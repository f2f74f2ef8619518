[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G PROPERTY=3 --top lb_fv_lockstep_block lb_lockstep_pkg.sv lb_sync.sv lb_lockstep_delay.sv lb_lockstep_cmp.sv lb_lockstep_queue.sv lb_lockstep_ctrl.sv lb_lockstep_regs.sv lb_lockstep.sv lb_fv_lockstep_block.sv
prep -top lb_fv_lockstep_block

[files]
../../rtl/lb_lockstep_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_lockstep_delay.sv
../../rtl/lb_lockstep_cmp.sv
../../rtl/lb_lockstep_queue.sv
../../rtl/lb_lockstep_ctrl.sv
../../rtl/lb_lockstep_regs.sv
../../rtl/lb_lockstep.sv
lb_fv_lockstep_block.sv
