# Timing constraints of lb_mbist_top at 600 MHz on ASAP7 (times in ps, loads in fF)
current_design lb_mbist_top

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every neighbour is a flop of the clk domain: the APB master, the power
# manager's start, and each memory's functional user. A port gets 30% of the
# period for the outside logic, and the minimum delays are zero, which is the
# worst case for our own hold checks.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The resets are asserted asynchronously and released synchronously by the
# integrator's synchronizers. Their nets are unbuffered before clock tree
# synthesis, so they are timed from then on (mbist_reset_timing.tcl).
set_false_path -from [get_ports {rst_n fn_rst_n*}]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
