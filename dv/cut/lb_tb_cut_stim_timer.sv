// Rate timer and train counter of one stimulation program
module lb_tb_cut_stim_timer
  import lb_tb_cut_pkg::*;
(
    input  lb_tb_stim_program_t               state_q,
    input  logic                              enable,
    input  logic                              period_tick,
    input  logic                [COUNT_W-1:0] period,
    input  logic                [COUNT_W-1:0] train_length,
    input  logic                              trigger,
    input  logic                              grant,
    output lb_tb_stim_program_t               state_d
);

  logic train_open;

  // A zero train length runs without limit
  assign train_open = (train_length == '0) || (state_q.pulse_count != train_length);

  always_comb begin
    state_d = state_q;
    if (!enable) begin
      state_d = '0;
    end else begin
      if (period_tick) begin
        if (state_q.period_count == '0) begin
          state_d.period_count = period;
          if (train_open) state_d.request = 1'b1;
        end else begin
          state_d.period_count = state_q.period_count - 1'b1;
        end
      end
      if (trigger) state_d.request = 1'b1;
      if (grant) begin
        state_d.request = 1'b0;
        state_d.pulse_count = state_q.pulse_count + 1'b1;
      end
    end
  end

endmodule
