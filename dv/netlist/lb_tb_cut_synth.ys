# Gate netlist of the testbench CUT for kyupy, run from the repository root

# The clock gates and the RAM stay blackboxes, and their pins become ports, so the
# flop clocks are two inputs and the RAM read data are free inputs
read_slang rtl/lb_pkg.sv -f dv/cut/lb_tb_cut.f --top lb_tb_cut --blackboxed-module lb_tb_clk_gate
synth -flatten -noabc -top lb_tb_cut
expose -evert t:lb_tb_ram t:lb_tb_clk_gate

# Plain flops with asynchronous reset and simple gates, which the kyupy library maps
dfflegalize -cell $_DFF_P_ 01 -cell $_DFF_PN0_ 01 -cell $_DFF_PN1_ 01
abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
opt_clean -purge
check -assert
