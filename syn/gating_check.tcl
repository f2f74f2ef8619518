# Clock gating check of lb_clk_gate, sourced before every flow stage that
# repairs or reports timing. The flow rewrites the SDC with write_sdc after each
# stage, and write_sdc drops set_clock_gating_check, so we apply it again.
set_clock_gating_check -setup 50 -hold 10
