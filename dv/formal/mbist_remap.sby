[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G REMAP=1 --top lb_fv_mbist_collar lb_mbist_pkg.sv lb_sync.sv lb_fv_mbist_ram.sv lb_mbist_collar.sv lb_fv_mbist_collar.sv
hierarchy -top lb_fv_mbist_collar
setundef -undriven -anyseq w:*noise*
prep -top lb_fv_mbist_collar

[files]
../../rtl/lb_mbist_pkg.sv
../../rtl/lb_sync.sv
../../rtl/lb_mbist_collar.sv
lb_fv_mbist_ram.sv
lb_fv_mbist_collar.sv
