[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G ISOLATION=1 --top lb_fv_seq lb_pkg.sv lb_sync.sv lb_seq_timer.sv lb_seq_check.sv lb_seq_sched.sv lb_seq.sv lb_pwr.sv lb_fv_seq.sv
prep -top lb_fv_seq

[files]
../../rtl/lb_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_seq_timer.sv
../../rtl/lb_seq_check.sv
../../rtl/lb_seq_sched.sv
../../rtl/lb_seq.sv
../../rtl/lb_pwr.sv
lb_fv_seq.sv
