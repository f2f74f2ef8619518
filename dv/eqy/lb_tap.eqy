# Equivalence of a mutated lb_tap (gate, this tree) with the clean copy (gold,
# ../base), run by make mutants in the mutant's copy. The controller state, the
# instruction and the data register are left unmatched, so that PDR sees the
# whole state machine. Each signal gets one partition for all its bits, so PDR
# works through that state machine once per signal and not once per bit.
# Both sides go through clk2fflogic, because tdo is on the falling edge of tck.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_tap.sv --top lb_tap
prep -top lb_tap
clk2fflogic

[gate]
read_slang -D SYNTHESIS rtl/lb_tap.sv --top lb_tap
prep -top lb_tap
clk2fflogic

[match lb_tap]
gold-nomatch state_q,state_d,instruction_q,dr_captured,dr_shifted,serial_out,dr_q

[collect lb_tap]
group * \1

[strategy pdr]
use sby
depth 4
engine abc pdr
