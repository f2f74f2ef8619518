// JTAG register access of lb_jtag_bridge and lb_tap, tck and clk as two free clocks
module lb_fv_jtag
  import lb_pkg::*;
#(
    parameter int unsigned TAP_RESET_CLK_EDGES = 8,
    parameter int unsigned CLK_PER_TCK = 0,
    parameter bit          ZERO_DATA = 1'b0
) (
    input logic                  tck,
    input logic                  clk,
    input logic                  trst_in,
    input logic                  rst_in,
    input logic                  tms,
    input logic                  tdi,
    input lb_status_t            status,
    input logic                  access_done,
    input logic                  access_error,
    input logic [APB_DATA_W-1:0] access_rdata
);

  localparam int unsigned PERF_W = 3;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned EDGE_W = 5;
  localparam int unsigned ACCESS_WAIT_W = 2;
  localparam int unsigned ACCESS_LATENCY = 2;
  localparam logic [1:0] RESULT_DONE = 2'd0;
  localparam logic [1:0] RESULT_BUSY = 2'd1;
  localparam logic [1:0] RESULT_REFUSED = 2'd2;
  localparam logic [1:0] RESULT_ABANDONED = 2'd3;

  // Resets change only at an edge of their own clock and last at least one period
  logic started_tck = 1'b0;
  logic started_clk = 1'b0;
  logic trst_n = 1'b0;
  logic rst_n = 1'b0;

  always_ff @(posedge tck) begin
    started_tck <= 1'b1;
    trst_n      <= trst_in;
  end

  always_ff @(posedge clk) begin
    started_clk <= 1'b1;
    rst_n       <= rst_in;
  end

  logic                  tdo;
  logic                  tdo_en;
  logic                  access_valid;
  logic                  access_write;
  logic [APB_ADDR_W-1:2] access_addr;
  logic [APB_DATA_W-1:0] access_wdata;

  lb_jtag_bridge u_bridge (
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .tdi         (tdi),
      .tdo         (tdo),
      .tdo_en      (tdo_en),
      .clk         (clk),
      .rst_n       (rst_n),
      .status      (status),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_addr (access_addr),
      .access_wdata(access_wdata),
      .access_done (access_done),
      .access_error(access_error),
      .access_rdata(access_rdata)
  );

  // Update-DR starts an access unless the capture would read BUSY
  logic [1:0] result;
  logic       take;
  logic       tap_reset;

  assign result    = u_bridge.regacc_capture.result;
  assign tap_reset = u_bridge.tap_reset;
  assign take      = u_bridge.regacc_update && (result != RESULT_BUSY);

  // clk side: accesses performed, resets and clk edges since a TAP reset
  logic [       PERF_W-1:0] performed = '0;
  logic [      EPOCH_W-1:0] reset_epoch = '0;
  logic [       EDGE_W-1:0] clk_edges = '0;
  logic [ACCESS_WAIT_W-1:0] clk_since_reset = '0;
  logic [      EPOCH_W-1:0] caught_epoch = '0;
  logic [ACCESS_WAIT_W-1:0] valid_cycles = '0;

  // tck side state, declared ahead of the clk side that reads it
  logic               outstanding = 1'b0;
  logic [ PERF_W-1:0] base = '0;
  logic [EPOCH_W-1:0] epoch_at_take = '0;
  logic               reset_near_take = 1'b0;
  logic [EPOCH_W-1:0] caught_at_take = '0;
  logic [ EDGE_W-1:0] edges_at_tap_reset = '0;
  logic               tap_wait = 1'b0;
  logic [ EDGE_W-1:0] edges_since_tap_reset;
  logic [ EDGE_W-1:0] edges_at_tck = '0;
  logic               ratio_kept = 1'b1;

  assign edges_since_tap_reset = clk_edges - edges_at_tap_reset;

  always_ff @(posedge clk) begin
    if (rst_n && access_valid && access_done) begin
      performed <= performed + 1'b1;
    end
    if (rst_n && !rst_in) begin
      reset_epoch <= reset_epoch + 1'b1;
    end
    if (!rst_n || !access_valid || access_done) begin
      valid_cycles <= '0;
    end else if (valid_cycles != '1) begin
      valid_cycles <= valid_cycles + 1'b1;
    end
    clk_edges <= clk_edges + 1'b1;
    // An access that lb_acc completes on the edge that starts a reset counts as
    // served, because the specification lets it read as abandoned
    if ((!rst_n || !rst_in) && u_bridge.request_q && outstanding && (performed == base)
        && !(rst_n && access_valid && access_done)) begin
      caught_epoch <= caught_epoch + 1'b1;
    end
    if (!rst_n) begin
      clk_since_reset <= '0;
    end else if (clk_since_reset != '1) begin
      clk_since_reset <= clk_since_reset + 1'b1;
    end
  end

  // tck side: the access in flight
  always_ff @(posedge tck) begin
    edges_at_tck <= clk_edges;
    if (EDGE_W'(clk_edges - edges_at_tck) < EDGE_W'(CLK_PER_TCK)) begin
      ratio_kept <= 1'b0;
    end
    if (!trst_n || tap_reset) begin
      edges_at_tap_reset <= clk_edges;
      tap_wait           <= 1'b1;
      outstanding        <= 1'b0;
    end else if (take) begin
      outstanding     <= 1'b1;
      base            <= performed;
      epoch_at_take   <= reset_epoch;
      reset_near_take <= !rst_n || (clk_since_reset != '1);
      caught_at_take  <= caught_epoch;
    end else if (result != RESULT_BUSY) begin
      outstanding <= 1'b0;
    end
    if (trst_n && !tap_reset && (edges_since_tap_reset >= EDGE_W'(TAP_RESET_CLK_EDGES))) begin
      tap_wait <= 1'b0;
    end
  end

  // lb_acc answers a valid access within two cycles, and a new access after a
  // TAP reset waits for TAP_RESET_CLK_EDGES clk edges. The edge count wraps,
  // which can only lengthen the wait. The reset counts may not wrap during an
  // access, so an access meets at most three clk resets. With CLK_PER_TCK set,
  // clk gives at least that many edges between two tck edges. ZERO_DATA keeps
  // tdi low outside Shift-IR and the read data at zero, because no control
  // decision of the bridge looks at the data (Shift-IR is 4'hA).
  always_comb begin
    assume (ratio_kept);
    if (ZERO_DATA) begin
      assume (access_rdata == '0);
      if (u_bridge.u_tap.state_q != 4'hA) assume (!tdi);
    end
    if (!started_tck) assume (!trst_in);
    if (!started_clk) assume (!rst_in);
    assume (!access_done || access_valid);
    assume (!access_valid || access_done || (valid_cycles < ACCESS_WAIT_W'(ACCESS_LATENCY)));
    if (take) assume (!tap_wait);
    if (outstanding && rst_n && !rst_in) assume (EPOCH_W'(reset_epoch - epoch_at_take) != '1);
    if (outstanding && (!rst_n || !rst_in)) assume (EPOCH_W'(caught_epoch - caught_at_take) != '1);
  end

  logic [PERF_W-1:0] served;
  logic              resolved;
  logic              reset_since_take;

  assign served           = performed - base;
  assign resolved         = outstanding && trst_n && !tap_reset && (result != RESULT_BUSY);
  assign reset_since_take = reset_epoch != epoch_at_take;

  always_comb begin
    if (started_tck && started_clk) begin
      // Never more than one access per accepted Update-DR
      assert (served <= PERF_W'(1));

      // Done or refused means performed exactly once
      assert (!(resolved && (result == RESULT_DONE || result == RESULT_REFUSED))
          || (served == PERF_W'(1)));

      // Abandoned only after a clk reset, or when the access started in or just
      // after one, and an access whose request a reset caught unserved stays so
      assert (!(resolved && (result == RESULT_ABANDONED)) || reset_since_take || reset_near_take);
      assert (!(resolved && (caught_epoch != caught_at_take))
          || ((result == RESULT_ABANDONED) && (served == '0)));
    end
  end

endmodule
