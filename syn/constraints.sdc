# Timing constraints of lb_field at 600 MHz on ASAP7 (times in ps, loads in fF)
current_design lb_field

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Pattern datapath clock
# lb_clk_gate maps to a low-transparent latch and an AND cell. We let clk
# propagate through the AND, so the gated flops are timed against clk and STA
# infers a gating check on the AND (a generated clock on its output would drop
# that check). The latch and AND are separate cells that can see different
# clock skew, so the check gets margins. The hold margin stays below the
# latch's clock-to-output until hold fixing can pad the enable.
set_clock_gating_check -setup 50 -hold 10

# Port budgets
# Every synchronous neighbour is a flop of the clk domain, the CUT included
# (cut_rsp.half_phase is a clk-synchronous level like the scan outputs). It
# gets 30% of the period on each port. The minimum delays are zero, which is
# the worst case for our own hold checks.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The CUT clock enables (cut_req.clk_en_core and clk_en_half) feed latch-based
# gates at the root of the CUT clock tree, which see the edge ahead of the
# leaf flops. They get 40% of the period to cover that insertion delay.
set clock_enables [get_ports {cut_req[35] cut_req[34]}]
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $clock_enables

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# Reset
# rst_n only reaches the asynchronous pins of lb_rst_sync. The synchronized
# reset (u_core.rst_sync_n) drives the asynchronous pins of every flop and two
# data loads (pready and the APB transfer qualifier). Before placement that net
# is one unbuffered driver with about 3,000 loads, so we cut every path through
# it and time data pins only. Recovery, removal and the two data loads must be
# timed again once the reset tree is built.
set_false_path -from [get_ports rst_n]
set_false_path -through [get_nets u_core.rst_sync_n]

# PMU handshake
# pmu_gnt and pmu_abort are asynchronous, and each goes straight into the first
# flop of its own lb_sync. The abort bound allows one clk edge of missed setup
# at that flop, so we bound the pin-to-flop path to one period instead of
# cutting it. The input delay is zero because the PMU has no clock relation to
# clk. Hold is cut because a late sample is already in the bound.
set pmu_inputs [get_ports {pmu_gnt pmu_abort}]
set_input_delay -clock clk -max 0 $pmu_inputs
set_input_delay -clock clk -min 0 $pmu_inputs
set_max_delay $clk_period -from $pmu_inputs
set_false_path -hold -from $pmu_inputs
