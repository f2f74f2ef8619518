# Port buffers and fanout trees of lb_mbist_top, built after the floorplan.
# rst_n reaches about 2,300 asynchronous pins and each fn_rst_n several hundred.
# Left to placement, the resizer buffers such a net as one chain (14 stages on
# rst_n, 1.9 ns), which fails recovery. We buffer the ports and build gain-based
# trees here instead, as report.tcl does for the synthesis figures, and global
# placement runs without its own buffering so that the trees are kept.
buffer_ports
repair_design -pre_placement
