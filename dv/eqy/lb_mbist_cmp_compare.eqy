# Equivalence of a mutated lb_mbist_cmp (gate, this tree) with the clean copy
# (gold, ../base), run by make mutants in the mutant's copy. The compare
# register and the valid flags are left unmatched, so that PDR proves that its
# reset value is overwritten before the compare reads it. Each signal gets one
# partition for all its bits, so PDR sees the compare register only in the
# partitions that read it. One partition of the whole unit takes PDR 20 minutes.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_mbist_pkg.sv ../base/rtl/lb_mbist_cmp.sv --top lb_mbist_cmp
prep -top lb_mbist_cmp

[gate]
read_slang -D SYNTHESIS rtl/lb_mbist_pkg.sv rtl/lb_mbist_cmp.sv --top lb_mbist_cmp
prep -top lb_mbist_cmp

[match lb_mbist_cmp]
gold-nomatch read_valid,compare_data,mismatch

[collect lb_mbist_cmp]
group * \1

[strategy pdr]
use sby
depth 4
engine abc pdr
