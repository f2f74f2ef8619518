# Equivalence of a mutated lb_jtag_bridge (gate, this tree) with the clean copy
# (gold, ../base), run by make mutants in the mutant's copy. The read data and
# its valid flag are left unmatched, so that PDR proves them together. Every
# flop they depend on is on tck, so one clock per step is exact here. Each signal
# gets one partition for all its bits, which keeps the partitions few.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_pkg.sv ../base/rtl/lb_sync.sv ../base/rtl/lb_tap.sv ../base/rtl/lb_jtag_bridge.sv --top lb_jtag_bridge
prep -flatten -top lb_jtag_bridge

[gate]
read_slang -D SYNTHESIS rtl/lb_pkg.sv rtl/lb_sync.sv rtl/lb_tap.sv rtl/lb_jtag_bridge.sv --top lb_jtag_bridge
prep -flatten -top lb_jtag_bridge

[match lb_jtag_bridge]
gold-nomatch read_data_q,payload_valid_q

[collect lb_jtag_bridge]
group * \1

[strategy pdr]
use sby
depth 4
engine abc pdr
