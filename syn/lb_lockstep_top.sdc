# Timing constraints of lb_lockstep_top at 600 MHz on ASAP7 (times in ps, loads in fF)
current_design lb_lockstep_top

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Minimum delays
# Every synchronous neighbour (both cores, the system, the APB master and the
# safety manager) is a flop of the clk domain. An input can come straight from
# such a flop, so its minimum delay is the fastest clock-to-output of a library
# flop at the fast corner (about 32 ps), with no logic and no clock skew
# credited. An output may change at the clock edge at the port, so the output
# minimum delays are zero.
set input_min 30
set output_min 0

# Core outputs
# The request channel and side-band outputs of both cores come out of the
# cores' logic late in the cycle, so they get 50% of the period. Inside the
# block they reach the compare input registers, the accept bit and the credit
# count.
set core_out [get_ports {main_req* main_side* chk_req* chk_side*}]
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $core_out
set_input_delay -clock clk -min $input_min $core_out

# Core inputs
# main_rsp and chk_rsp feed the cores' logic, which needs most of the cycle
# after them, so the cores get 50% of the period. Every bit comes from a flop
# here, rvalid through one gate.
set core_in [get_ports {main_rsp* chk_rsp*}]
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $core_in
set_output_delay -clock clk -min $output_min $core_in

# System and APB
# sys_rsp, sys_req and sys_side meet the system's interconnect, and the APB
# port meets the APB master. Each gets 30% of the period for the logic outside,
# as the other blocks' ports do. sys_rsp.ready is the one system input with
# logic behind it here (the hand-over of the release register).
set system_in [get_ports {sys_rsp* apb_req*}]
set system_out [get_ports {sys_req* sys_side* apb_rsp*}]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $system_in
set_input_delay -clock clk -min $input_min $system_in
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $system_out
set_output_delay -clock clk -min $output_min $system_out

# Error pair
# err and err_n are flops read by the safety manager, 30% of the period.
set error_pair [get_ports {err err_n}]
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $error_pair
set_output_delay -clock clk -min $output_min $error_pair

# Core resets
# main_rst_n and chk_rst_n come from flops and are released in step with clk,
# because the checker's release must land exactly DELAY cycles after the main
# core's. Each drives a core's reset tree, whose recovery check needs most of
# the cycle, so the cores get 50% of the period.
set core_resets [get_ports {main_rst_n chk_rst_n}]
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $core_resets
set_output_delay -clock clk -min $output_min $core_resets

# Core reset request
# core_reset_req is asynchronous to clk and goes straight into the first flop
# of an lb_sync. The input delays are zero because the requester has no clock
# relation to clk. The specification counts every core reset from the edge at
# which the synchronizer samples the request, so a sample one edge late only
# moves that count. We still bound the pin-to-flop wire to one period, so that
# the flop's D pin is timed and a long route cannot add a further edge. Hold is
# cut because a late sample is already in that bound.
set reset_request [get_ports core_reset_req]
set_input_delay -clock clk -max 0 $reset_request
set_input_delay -clock clk -min 0 $reset_request
set_max_delay $clk_period -from $reset_request
set_false_path -hold -from $reset_request

# Block reset
# rst_n is asserted asynchronously and released synchronously by the
# integrator's synchronizer, a flop of the clk domain like the other neighbours.
# Its net is unbuffered before clock tree synthesis, so the path from the port
# is cut up to then, and lockstep_reset_timing.tcl drops the cut so that
# recovery and removal are timed from clock tree synthesis on.
set block_reset [get_ports rst_n]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $block_reset
set_input_delay -clock clk -min $input_min $block_reset
set_false_path -from $block_reset

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
