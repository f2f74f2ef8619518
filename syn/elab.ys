# Elaboration checks of a build that the caller has read with read_slang and
# checked with hierarchy, run from the repository root
proc
flatten

# Latches, every one and those of the clock gate wrapper
log ==== section latches
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
log ==== end latches
log ==== section gate_latches
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_* %u %u %u %u a:src=*lb_clk_gate.sv:* %i
log ==== end gate_latches
printattrs t:$dlatch t:$adlatch t:$dlatchsr

log ==== section check
check
log ==== end check

# The frontend drives an undriven variable, and a register bit that is only
# written under reset, through a buffer from x. We give each such buffer a
# driver of its own and list the nets it reaches.
setundef -anyseq t:$buf
opt_clean
log ==== section undriven
select -list t:$anyseq %co1 w:* %i
log ==== end undriven

log ==== section stat
stat
log ==== end stat
