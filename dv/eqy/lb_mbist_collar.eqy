# Equivalence of a mutated lb_mbist_collar (gate, this tree) with the clean copy
# (gold, ../base), run by make mutants in the mutant's copy. The collar of
# memory 0 is read with its RAM wrappers as black boxes, so that their pins are
# compared in every cycle. FORMAL keeps the ASAP7 macros out of the wrapper. The
# test bus copy's valid flag and write enable are left unmatched, so that PDR
# proves which of their states are reachable. Grouping the nets keeps the
# partitions few.

[gold]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module lb_mbist_ram ../base/rtl/lb_mbist_pkg.sv ../base/rtl/lb_sync.sv ../base/rtl/lb_mbist_ram.sv ../base/rtl/lb_mbist_collar.sv --top lb_mbist_collar
prep -top lb_mbist_collar

[gate]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module lb_mbist_ram rtl/lb_mbist_pkg.sv rtl/lb_sync.sv rtl/lb_mbist_ram.sv rtl/lb_mbist_collar.sv --top lb_mbist_collar
prep -top lb_mbist_collar

[match lb_mbist_collar]
gold-nomatch test_valid,test_write

[collect lb_mbist_collar]
group *

[strategy pdr]
use sby
depth 4
engine abc pdr
