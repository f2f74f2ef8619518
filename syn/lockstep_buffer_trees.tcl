# Port buffers and fanout trees of lb_lockstep_top, built after the floorplan.
# rst_n reaches the asynchronous pin of every flop of the block. Left to
# placement, the resizer buffers a net that large as one chain, which fails
# recovery, so we build gain-based trees here, as report.tcl does for the
# synthesis figures, and global placement keeps them.
buffer_ports
repair_design -pre_placement
