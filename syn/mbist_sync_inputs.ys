# Collar synchronizer and ready flop inputs of lb_mbist_top, read and checked by the caller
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

# The own and free fields are the top six of the 170 bits of the default bus,
# own[m] at bit 167 + m and free[m] at bit 164 + m
select -assert-none w:u_mbist.u_seq.bus_q?170?
select -assert-count 3 c:$driver$u_mbist.u_seq.bus_q.own %co1:+[Q] w:* %i w:u_mbist.u_seq.bus_q?16[789]? %i
select -assert-count 3 c:$driver$u_mbist.u_seq.bus_q.free %co1:+[Q] w:* %i w:u_mbist.u_seq.bus_q?16[456]? %i

# A controller reset can clear own[m] at any point of a cycle, so the D pin of
# the ready flop sees the bus only through own[m] and the synchronizer output,
# with no other bus bit, decode or input port, and each synchronizer takes
# free[m] of its own memory
select -set ready0 w:g_collar?0?.u_collar.ready %ci1 t:$aldff %i
select -set cone0 @ready0 %ci1:+[D] w:* %i %cie*
select -set feed0 @cone0 %ci1 @cone0 %d
select -assert-count 1 @ready0
select -assert-count 2 @feed0
select -assert-count 1 @feed0 c:$driver$g_collar?0?.u_collar.u_release.data_out %i
select -assert-count 1 @feed0 c:$driver$u_mbist.u_seq.bus_q.own %i
select -assert-count 1 @cone0 c:$driver$u_mbist.u_seq.bus_q.own %co1:+[Q] w:* %i %i
select -assert-count 1 @cone0 w:u_mbist.u_seq.bus_q?167? %i
select -assert-none @cone0 x:* %i
select -assert-count 1 @input w:g_collar?0?.u_collar.u_release.meta %ci1 t:* %i %ci1:+[D] w:* %i %i w:u_mbist.u_seq.bus_q?164? %i

select -set ready1 w:g_collar?1?.u_collar.ready %ci1 t:$aldff %i
select -set cone1 @ready1 %ci1:+[D] w:* %i %cie*
select -set feed1 @cone1 %ci1 @cone1 %d
select -assert-count 1 @ready1
select -assert-count 2 @feed1
select -assert-count 1 @feed1 c:$driver$g_collar?1?.u_collar.u_release.data_out %i
select -assert-count 1 @feed1 c:$driver$u_mbist.u_seq.bus_q.own %i
select -assert-count 1 @cone1 c:$driver$u_mbist.u_seq.bus_q.own %co1:+[Q] w:* %i %i
select -assert-count 1 @cone1 w:u_mbist.u_seq.bus_q?168? %i
select -assert-none @cone1 x:* %i
select -assert-count 1 @input w:g_collar?1?.u_collar.u_release.meta %ci1 t:* %i %ci1:+[D] w:* %i %i w:u_mbist.u_seq.bus_q?165? %i

select -set ready2 w:g_collar?2?.u_collar.ready %ci1 t:$aldff %i
select -set cone2 @ready2 %ci1:+[D] w:* %i %cie*
select -set feed2 @cone2 %ci1 @cone2 %d
select -assert-count 1 @ready2
select -assert-count 2 @feed2
select -assert-count 1 @feed2 c:$driver$g_collar?2?.u_collar.u_release.data_out %i
select -assert-count 1 @feed2 c:$driver$u_mbist.u_seq.bus_q.own %i
select -assert-count 1 @cone2 c:$driver$u_mbist.u_seq.bus_q.own %co1:+[Q] w:* %i %i
select -assert-count 1 @cone2 w:u_mbist.u_seq.bus_q?169? %i
select -assert-none @cone2 x:* %i
select -assert-count 1 @input w:g_collar?2?.u_collar.u_release.meta %ci1 t:* %i %ci1:+[D] w:* %i %i w:u_mbist.u_seq.bus_q?166? %i
