// Delay line of DEPTH registers, every stage reset to RESET_VALUE
module lb_lockstep_delay #(
    parameter type data_t = logic,
    parameter int unsigned DEPTH = 1,
    parameter data_t RESET_VALUE = '0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  data_t data_in,
    output data_t data_out
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("lb_lockstep_delay: DEPTH is %0d, it must be at least 1", DEPTH);
  end

  data_t stage_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q[0] <= RESET_VALUE;
    end else begin
      stage_q[0] <= data_in;
    end
  end

  for (genvar s = 1; s < DEPTH; s++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[s] <= RESET_VALUE;
      end else begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign data_out = stage_q[DEPTH-1];

`ifndef SYNTHESIS
  // A fault-injection run plants upsets in the stages on purpose, so it turns
  // these checks off with +lb_lockstep_upsets.
  bit upsets;

  initial upsets = $test$plusargs("lb_lockstep_upsets");

  // Edges since the reset, up to DEPTH
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  logic [FILL_W-1:0] filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (filled != FILL_W'(DEPTH)) begin
      filled <= filled + FILL_W'(1);
    end
  end

  property p_reset_value;
    @(posedge clk) disable iff (!rst_n || upsets) filled != FILL_W'(DEPTH) |-> data_out == RESET_VALUE;
  endproperty
  a_reset_value :
  assert property (p_reset_value);

  property p_delayed;
    @(posedge clk) disable iff (!rst_n || upsets) filled == FILL_W'(DEPTH) |-> data_out == $past(
        data_in, DEPTH
    );
  endproperty
  a_delayed :
  assert property (p_delayed);
`endif

endmodule
