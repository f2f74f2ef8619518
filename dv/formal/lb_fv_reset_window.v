// Window after a clk reset in which an Update-DR may still read RESULT 3
module lb_fv_reset_window #(
    parameter FALL_CLK_EDGES = 6,
    parameter FALL_TCK_EDGES = 8,
    parameter RISE_CLK_EDGES = 6,
    parameter RISE_TCK_EDGES = 4
) (
    input  clk_toggle,
    input  tck_toggle,
    input  rst_n,
    output report_open
);

  // The window closes at the later of FALL_TCK_EDGES tck edges after the
  // FALL_CLK_EDGES-th clk edge after rst_n falls, and RISE_TCK_EDGES tck edges
  // after the RISE_CLK_EDGES-th clk edge after it rises. Only the global step
  // order tells whether a tck edge comes after a clk edge or with it, so this
  // is plain Verilog on $global_clock. The clk and tck edges are seen as the
  // toggles of one flop of each domain. A tck edge in the same step as that
  // clk edge is not after it.
  reg        first = 1'b1;
  reg        clk_seen = 1'b0;
  reg        tck_seen = 1'b0;
  reg        rst_held = 1'b0;
  reg  [3:0] fall_clk_held = 4'd0;
  reg  [3:0] fall_tck_held = 4'd0;
  reg  [3:0] rise_clk_held = 4'd0;
  reg  [3:0] rise_tck_held = 4'd0;

  // A domain that starts in reset starts the window, one that starts out of
  // reset starts with it closed
  wire       rst_seen = first ? rst_n : rst_held;
  wire [3:0] fall_clk = first ? (rst_n ? FALL_CLK_EDGES : 4'd0) : fall_clk_held;
  wire [3:0] fall_tck = first ? (rst_n ? FALL_TCK_EDGES : 4'd0) : fall_tck_held;
  wire [3:0] rise_clk = first ? (rst_n ? RISE_CLK_EDGES : 4'd0) : rise_clk_held;
  wire [3:0] rise_tck = first ? (rst_n ? RISE_TCK_EDGES : 4'd0) : rise_tck_held;

  wire       clk_edge = clk_toggle != clk_seen;
  wire       tck_edge = tck_toggle != tck_seen;

  // Counts as of this step, this step's edges included
  reg  [3:0] fall_clk_now;
  reg  [3:0] fall_tck_now;
  reg  [3:0] rise_clk_now;
  reg  [3:0] rise_tck_now;

  always @* begin
    if (rst_seen && !rst_n) begin
      fall_clk_now = 4'd0;
    end else if (clk_edge && (fall_clk != FALL_CLK_EDGES)) begin
      fall_clk_now = fall_clk + 4'd1;
    end else begin
      fall_clk_now = fall_clk;
    end

    if (fall_clk_now != FALL_CLK_EDGES) begin
      fall_tck_now = 4'd0;
    end else if (tck_edge && (fall_clk == FALL_CLK_EDGES) && (fall_tck != FALL_TCK_EDGES)) begin
      fall_tck_now = fall_tck + 4'd1;
    end else begin
      fall_tck_now = fall_tck;
    end

    if (!rst_n || !rst_seen) begin
      rise_clk_now = 4'd0;
    end else if (clk_edge && (rise_clk != RISE_CLK_EDGES)) begin
      rise_clk_now = rise_clk + 4'd1;
    end else begin
      rise_clk_now = rise_clk;
    end

    if (rise_clk_now != RISE_CLK_EDGES) begin
      rise_tck_now = 4'd0;
    end else if (tck_edge && (rise_clk == RISE_CLK_EDGES) && (rise_tck != RISE_TCK_EDGES)) begin
      rise_tck_now = rise_tck + 4'd1;
    end else begin
      rise_tck_now = rise_tck;
    end
  end

  always @($global_clock) begin
    first         <= 1'b0;
    clk_seen      <= clk_toggle;
    tck_seen      <= tck_toggle;
    rst_held      <= rst_n;
    fall_clk_held <= fall_clk_now;
    fall_tck_held <= fall_tck_now;
    rise_clk_held <= rise_clk_now;
    rise_tck_held <= rise_tck_now;
  end

  // Open for a tck edge in the next step
  assign report_open = (fall_tck_now != FALL_TCK_EDGES) || (rise_tck_now != RISE_TCK_EDGES);

endmodule
