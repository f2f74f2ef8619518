# Collar synchronizer inputs of lb_mbist_top, read and checked by the caller
proc
opt_clean
splitnets

# First flop of every lb_sync, its input net and that net's driver
select -set first w:*.meta %ci1 t:* %i a:src=*lb_sync.sv:* %i
select -set input @first %ci1:+[D] w:* %i
select -set driver @input %ci1 t:* %i

# One synchronizer in each of the three default collars, each on a net of its own
select -assert-count 3 @first
select -assert-count 3 @input

# A controller reset may move the input of a synchronizer, but never through a
# gate that combines two bits, so every input is a flop output of lb_mbist
select -assert-none @driver t:$*dff t:$*dffe %u %d
select -assert-none @driver c:$driver$u_mbist.* %d
