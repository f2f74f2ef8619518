// Periodic start timer. A prescaler gives a tick every TIMER_PRESCALE + 1
// cycles and a period counter raises a one-cycle start on every
// TIMER_PERIOD-th tick. Both count down, and both reload while the timer is
// disabled, so the first start comes (TIMER_PRESCALE + 1) x TIMER_PERIOD
// cycles after PERIOD_EN is set.
module lb_seq_timer
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  logic [PRESCALE_W-1:0] prescale,
    input  logic [  PERIOD_W-1:0] period,
    output logic                  start
);

  // The counters reset to the POST program, so a timer that is enabled from
  // reset counts its first period from the reset release.
  localparam logic [PRESCALE_W-1:0] RESET_PRESCALE = CFG.post.timer_prescale;
  localparam logic [PERIOD_W-1:0] RESET_PERIOD = CFG.post.timer_period;

  logic [PRESCALE_W-1:0] prescale_count_q;
  logic [  PERIOD_W-1:0] period_count_q;
  logic                  tick;
  logic                  period_last;
  logic                  period_reload;
  logic                  start_q;

  assign tick          = enable && (prescale_count_q == '0);
  assign period_last   = (period_count_q == PERIOD_W'(1));
  assign period_reload = (period_count_q[PERIOD_W-1:1] == '0);

  // Prescaler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count_q <= RESET_PRESCALE;
    end else if (!enable || tick) begin
      prescale_count_q <= prescale;
    end else begin
      prescale_count_q <= prescale_count_q - PRESCALE_W'(1);
    end
  end

  // Period counter, a period of zero never starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count_q <= RESET_PERIOD;
    end else if (!enable) begin
      period_count_q <= period;
    end else if (tick) begin
      if (period_reload) begin
        period_count_q <= period;
      end else begin
        period_count_q <= period_count_q - PERIOD_W'(1);
      end
    end
  end

  // Start strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= tick && period_last;
    end
  end

  assign start = start_q && enable;

`ifndef SYNTHESIS
  property p_start_follows_tick;
    @(posedge clk) disable iff (!rst_n) start |-> $past(
        tick
    );
  endproperty
  a_start_follows_tick :
  assert property (p_start_follows_tick);

  property p_disabled_reloads;
    @(posedge clk) disable iff (!rst_n) !enable |=> (prescale_count_q == $past(
        prescale
    ));
  endproperty
  a_disabled_reloads :
  assert property (p_disabled_reloads);
`endif

endmodule
