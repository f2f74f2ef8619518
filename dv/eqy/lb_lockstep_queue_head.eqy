# Equivalence of a mutated lb_lockstep_queue (gate, this tree) with the clean
# copy (gold, ../base), run by make mutants in the mutant's copy, at the default
# depth of 8 entries. Every register is matched, so each partition is
# combinational and SAT proves it in one step.

[gold]
read_slang -D SYNTHESIS ../base/rtl/lb_lockstep_pkg.sv ../base/rtl/lb_lockstep_queue.sv --top lb_lockstep_queue
prep -top lb_lockstep_queue

[gate]
read_slang -D SYNTHESIS rtl/lb_lockstep_pkg.sv rtl/lb_lockstep_queue.sv --top lb_lockstep_queue
prep -top lb_lockstep_queue

[strategy sat]
use sat
depth 1
