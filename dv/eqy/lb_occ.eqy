# Equivalence of a mutated lb_occ (gate, this tree) with the clean copy (gold,
# ../base), run by make mutants in the mutant's copy. The sequencer state is
# left unmatched, so that its reachable states are proved by PDR and not cut.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_pkg.sv ../base/rtl/lb_occ.sv --top lb_occ
prep -top lb_occ

[gate]
read_slang -D SYNTHESIS rtl/lb_pkg.sv rtl/lb_occ.sv --top lb_occ
prep -top lb_occ

[match lb_occ]
gold-nomatch state_q,state_d,window_count_q,window_count_d,window_last,se_on_hit
gold-nomatch in_window,in_load,in_fill,load_state,load_last,fill_last,shift_edge
gold-nomatch ahead,ahead.*,period_ahead

[strategy pdr]
use sby
depth 4
engine abc pdr
