# Equivalence of a mutated lb_mbist_bira (gate, this tree) with the clean copy
# (gold, ../base), run by make mutants in the mutant's copy. The spare row slots
# are left unmatched, so that PDR proves that the reset value of a slot rank
# never reaches the record. Each signal gets one partition for all its bits, so
# PDR sees the slots only in the partitions that read them. One partition of the
# whole unit takes PDR over 20 minutes.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_mbist_pkg.sv ../base/rtl/lb_mbist_bira_sub.sv ../base/rtl/lb_mbist_bira.sv --top lb_mbist_bira
prep -top lb_mbist_bira

[gate]
read_slang -D SYNTHESIS rtl/lb_mbist_pkg.sv rtl/lb_mbist_bira_sub.sv rtl/lb_mbist_bira.sv --top lb_mbist_bira
prep -top lb_mbist_bira

[match lb_mbist_bira]
gold-nomatch slot_good,slot_rank

[collect lb_mbist_bira]
group * \1

[strategy pdr]
use sby
depth 4
engine abc pdr
