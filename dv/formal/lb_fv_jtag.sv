// JTAG register access of lb_jtag_bridge and lb_tap, tck and clk as two free clocks
module lb_fv_jtag
  import lb_pkg::*;
#(
    parameter int unsigned TAP_RESET_CLK_EDGES = 7,
    parameter bit          START_IN_SCAN = 1'b0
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
  localparam logic [1:0] TCK_IDLE = 2'd0;
  localparam logic [1:0] CLK_IDLE = 2'd1;
  localparam logic [3:0] TAP_EXIT1_DR = 4'h1;
  localparam logic [3:0] IR_REGACC = 4'b0010;

  // Resets change only at an edge of their own clock and last at least one period
  logic started_tck = 1'b0;
  logic started_clk = 1'b0;
  logic trst_n = START_IN_SCAN;
  logic rst_n = START_IN_SCAN;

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
  logic [      EPOCH_W-1:0] caught_epoch = '0;
  logic [ACCESS_WAIT_W-1:0] valid_cycles = '0;

  // tck side state, declared ahead of the clk side that reads it
  logic               outstanding = 1'b0;
  logic [ PERF_W-1:0] base = '0;
  logic [EPOCH_W-1:0] epoch_at_take = '0;
  logic               reset_near_take = 1'b0;
  logic               tck_toggle = 1'b0;
  logic [EPOCH_W-1:0] caught_at_take = '0;
  logic [ EDGE_W-1:0] edges_at_tap_reset = '0;
  logic               tap_hold = 1'b0;
  logic               tap_wait = 1'b0;
  logic [ EDGE_W-1:0] edges_since_tap_reset;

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
  end

  // An Update-DR may read RESULT 3 while rst_n is low and until tck has had
  // time to see the reset report withdrawn, with the bound of the specification
  logic report_open;

  lb_fv_reset_window u_reset_window (
      .clk_toggle (clk_edges[0]),
      .tck_toggle (tck_toggle),
      .rst_n      (rst_n),
      .report_open(report_open)
  );

  // tck side: the access in flight
  always_ff @(posedge tck) begin
    tck_toggle <= !tck_toggle;
    if (!trst_n || tap_reset) begin
      edges_at_tap_reset <= clk_edges;
      tap_hold           <= 1'b1;
      tap_wait           <= 1'b1;
      outstanding        <= 1'b0;
    end else if (take) begin
      outstanding     <= 1'b1;
      base            <= performed;
      epoch_at_take   <= reset_epoch;
      reset_near_take <= report_open;
      caught_at_take  <= caught_epoch;
    end else if (result != RESULT_BUSY) begin
      outstanding <= 1'b0;
    end
    if (trst_n && !tap_reset) begin
      if (edges_since_tap_reset >= EDGE_W'(TAP_RESET_CLK_EDGES)) begin
        tap_hold <= 1'b0;
      end
      if (!tap_hold) begin
        tap_wait <= 1'b0;
      end
    end
  end

  // lb_acc answers a valid access within two cycles, and after a TAP reset the
  // next Update-DR comes at the third tck edge after TAP_RESET_CLK_EDGES clk
  // edges or later, more than two tck periods after them. The edge count wraps,
  // which can only lengthen the wait. The reset counts may not wrap during an
  // access, so an access meets at most three clk resets.
  always_comb begin
    if (!started_tck && !START_IN_SCAN) assume (!trst_in);
    if (!started_clk && !START_IN_SCAN) assume (!rst_in);
    assume (!access_done || access_valid);
    assume (!access_valid || access_done || (valid_cycles < ACCESS_WAIT_W'(ACCESS_LATENCY)));
    if (take) assume (!tap_wait);
    if (outstanding && rst_n && !rst_in) assume (EPOCH_W'(reset_epoch - epoch_at_take) != '1);
    if (outstanding && (!rst_n || !rst_in)) assume (EPOCH_W'(caught_epoch - caught_at_take) != '1);
  end

  // START_IN_SCAN starts where the first access after a TAP reset can start,
  // with the TAP in Exit1-DR of a REGACC scan and both sides of the bridge
  // quiet: no access taken, no clk reset reported, every synchronizer low.
  // clk may reset from its first edge on. This skips the TAP reset and the IR
  // scan, about 220 solver steps.
  always_comb begin
    if (START_IN_SCAN && !started_tck) begin
      assume (u_bridge.u_tap.state_q == TAP_EXIT1_DR);
      assume (u_bridge.u_tap.instruction_q == IR_REGACC);
      assume (u_bridge.tck_state_q == TCK_IDLE);
      assume (!u_bridge.request_q);
      assume (u_bridge.result_q == RESULT_DONE);
      assume (!u_bridge.u_sync_acknowledge.meta && !u_bridge.acknowledge_seen);
      assume (!u_bridge.u_sync_report.meta && !u_bridge.report_seen);
      assume (!u_bridge.report_ack_q);
    end
    if (START_IN_SCAN && !started_clk) begin
      assume (u_bridge.clk_state_q == CLK_IDLE);
      assume (!u_bridge.report_q && !u_bridge.acknowledge_q);
      assume (!u_bridge.u_sync_request.meta && !u_bridge.request_seen);
      assume (!u_bridge.u_sync_report_ack.meta && !u_bridge.report_ack_seen);
    end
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
