# Timing constraints of lb_mbist_top at 600 MHz on ASAP7 (times in ps, loads in fF)
current_design lb_mbist_top

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every neighbour is a flop of the clk domain: the APB master, the power
# manager's start, and each memory's functional user. A port gets 30% of the
# period for the outside logic. The neighbours hang on the same clock tree as
# our flops, so their launch edge comes with about our own insertion delay
# (270 to 350 ps at the fast corner). The input minimum delays credit 150 ps
# of it, less than half, so hold fixing still pads every input path that skew
# could expose. With zero input minimum delays every data input needed a full
# insertion delay of padding and hold repair stalled. The output minimum
# delays are zero.
set io_max [expr {0.30 * $clk_period}]
set input_min 150
set output_min 0

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The resets are asserted asynchronously and released synchronously by the
# integrator's synchronizers. Their nets are unbuffered before clock tree
# synthesis, so they are timed from then on (mbist_reset_timing.tcl).
set_false_path -from [get_ports {rst_n fn_rst_n*}]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
