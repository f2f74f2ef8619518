// JTAG access to the register file. Each REGACC Update-DR sends one access to
// clk through a four-phase handshake: the payload waits in tck flops while the
// request is high, clk serves it through the second port of lb_acc and raises
// the acknowledge with the result. A clk reset raises a report that clk holds
// until tck has answered it, and tck ends every access that is in flight or
// started while it sees the report with RESULT_ABANDONED, so clk never serves
// one. The STATUS bits cross by a third handshake, in which clk answers each
// request with a snapshot of one cycle, so a capture never mixes two cycles.
module lb_jtag_bridge
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    input logic clk,
    input logic rst_n,

    // Only the run bits are shown on the STATUS data register
    /* verilator lint_off UNUSEDSIGNAL */
    input lb_status_t status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Second access port of lb_acc
    output logic                  access_valid,
    output logic                  access_write,
    output logic [APB_ADDR_W-1:2] access_addr,
    output logic [APB_DATA_W-1:0] access_wdata,
    input  logic                  access_done,
    input  logic                  access_error,
    input  logic [APB_DATA_W-1:0] access_rdata
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam logic [WORD_ADDR_W-1:0] CTRL_WORD_ADDR = '0;
  localparam int unsigned CTRL_START = 0;

  // REGACC data register
  typedef enum logic [1:0] {
    RESULT_DONE      = 2'd0,
    RESULT_BUSY      = 2'd1,
    RESULT_REFUSED   = 2'd2,
    RESULT_ABANDONED = 2'd3
  } result_e;

  typedef struct packed {
    result_e                result;
    logic                   write;
    logic [WORD_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0]  data;
  } regacc_t;

  localparam int unsigned REGACC_W = $bits(regacc_t);

  // STATUS data register, bit 0 first
  typedef struct packed {
    logic abandoned;
    logic start_refused;
    logic post_pending;
    logic lock;
    logic fail;
    logic pass;
    logic done;
    logic busy;
  } jtag_status_t;

  localparam int unsigned STATUS_W = $bits(jtag_status_t);
  localparam int unsigned CLK_STATUS_W = STATUS_W - 1;

  typedef enum logic [1:0] {
    TCK_IDLE,
    TCK_WAIT,
    TCK_REQUEST,
    TCK_ABANDON
  } tck_state_e;

  typedef enum logic [1:0] {
    CLK_REPORT,
    CLK_IDLE,
    CLK_SERVE,
    CLK_ACK
  } clk_state_e;

  // TAP
  jtag_status_t                    tap_status;
  regacc_t                         regacc_capture;
  // The RESULT field shifted in is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  regacc_t                         regacc_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            regacc_update;
  logic                            tap_reset;

  // tck side
  tck_state_e                      tck_state_q;
  logic                            request_q;
  logic                            payload_valid_q;
  logic                            payload_write_q;
  logic         [ WORD_ADDR_W-1:0] payload_addr_q;
  logic         [  APB_DATA_W-1:0] payload_data_q;
  result_e                         result_q;
  logic         [  APB_DATA_W-1:0] read_data_q;
  logic                            abandoned_q;
  logic                            acknowledge_seen;
  logic                            report_seen;
  logic                            report_ack_q;
  logic                            report_window;
  logic         [CLK_STATUS_W-1:0] status_view_q;
  result_e                         result_view;

  // clk side
  clk_state_e                      clk_state_q;
  logic                            request_seen;
  logic                            acknowledge_q;
  logic                            report_q;
  logic                            report_ack_seen;
  result_e                         response_result_q;
  logic         [  APB_DATA_W-1:0] response_data_q;
  logic                            access_write_q;
  logic         [ WORD_ADDR_W-1:0] access_addr_q;
  logic         [  APB_DATA_W-1:0] access_wdata_q;
  logic                            start_access;
  logic                            start_refused_q;
  logic         [CLK_STATUS_W-1:0] snapshot_q;

  lb_tap #(
      .IDCODE  (CFG.idcode),
      .STATUS_W(STATUS_W),
      .REGACC_W(REGACC_W)
  ) u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .status        (tap_status),
      .regacc_capture(regacc_capture),
      .regacc_value  (regacc_value),
      .regacc_update (regacc_update),
      .tap_reset     (tap_reset)
  );

  // Handshake synchronizers. The acknowledge resets to 1, so that after a TAP
  // reset tck starts no request before it has seen the real acknowledge low,
  // and the report resets to 1, so that tck takes the clk side as reset until
  // it has seen the real report.
  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (request_q),
      .data_out(request_seen)
  );

  lb_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_acknowledge (
      .clk     (tck),
      .rst_n   (trst_n),
      .data_in (acknowledge_q),
      .data_out(acknowledge_seen)
  );

  lb_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_report (
      .clk     (tck),
      .rst_n   (trst_n),
      .data_in (report_q),
      .data_out(report_seen)
  );

  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_report_ack (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (report_ack_q),
      .data_out(report_ack_seen)
  );

  // Reset report answer. tck echoes the report, and an update taken while
  // either is high is abandoned without a request. A second clk reset that
  // meets an echo still high is therefore covered by the same answer.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      report_ack_q <= 1'b0;
    end else begin
      report_ack_q <= report_seen;
    end
  end

  assign report_window = report_seen || report_ack_q;

  // tck side of the handshake. A TAP reset drops the request at once. The
  // payload has no reset, so that a TAP reset cannot change it while clk may
  // still be taking its copy.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_state_q     <= TCK_IDLE;
      request_q       <= 1'b0;
      payload_valid_q <= 1'b0;
      result_q        <= RESULT_DONE;
      read_data_q     <= '0;
      abandoned_q     <= 1'b0;
    end else if (tap_reset) begin
      tck_state_q     <= TCK_IDLE;
      request_q       <= 1'b0;
      payload_valid_q <= 1'b0;
      result_q        <= RESULT_DONE;
      read_data_q     <= '0;
      abandoned_q     <= 1'b0;
    end else begin
      unique case (tck_state_q)
        // The update edge raises the request itself, because tck may stop in
        // Run-Test/Idle right after it.
        TCK_IDLE: begin
          if (regacc_update) begin
            payload_valid_q <= 1'b1;
            read_data_q     <= '0;
            if (report_window) begin
              tck_state_q <= TCK_ABANDON;
            end else if (acknowledge_seen) begin
              tck_state_q <= TCK_WAIT;
            end else begin
              tck_state_q <= TCK_REQUEST;
              request_q   <= 1'b1;
            end
          end
        end
        // The acknowledge of the last access can still be seen high when that
        // access ended a few edges before the update, after a TAP reset, or
        // while clk is stopped, and must fall first.
        TCK_WAIT: begin
          if (report_seen) begin
            tck_state_q <= TCK_ABANDON;
          end else if (!acknowledge_seen) begin
            tck_state_q <= TCK_REQUEST;
            request_q   <= 1'b1;
          end
        end
        // A report seen with the acknowledge gives RESULT_ABANDONED, which
        // the reset has made true even for an access that clk performed.
        TCK_REQUEST: begin
          if (report_seen) begin
            tck_state_q <= TCK_ABANDON;
            request_q   <= 1'b0;
          end else if (acknowledge_seen) begin
            tck_state_q <= TCK_IDLE;
            request_q   <= 1'b0;
            result_q    <= response_result_q;
            read_data_q <= response_data_q;
          end
        end
        // Busy until clk has withdrawn the report
        TCK_ABANDON: begin
          if (!report_seen) begin
            tck_state_q <= TCK_IDLE;
            result_q    <= RESULT_ABANDONED;
            abandoned_q <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge tck) begin
    if ((tck_state_q == TCK_IDLE) && regacc_update && !tap_reset) begin
      payload_write_q <= regacc_value.write;
      payload_addr_q  <= regacc_value.addr;
      payload_data_q  <= regacc_value.data;
    end
  end

  // Capture view, zero after a TAP reset
  assign result_view = (tck_state_q == TCK_IDLE) ? result_q : RESULT_BUSY;

  always_comb begin
    regacc_capture        = '0;
    regacc_capture.result = result_view;
    if (payload_valid_q) begin
      regacc_capture.write = payload_write_q;
      regacc_capture.addr  = payload_addr_q;
      regacc_capture.data  = payload_write_q ? payload_data_q : read_data_q;
    end
  end

  // clk side of the handshake
  assign start_access = access_write_q && (access_addr_q == CTRL_WORD_ADDR)
      && access_wdata_q[CTRL_START];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_state_q     <= CLK_REPORT;
      report_q        <= 1'b1;
      acknowledge_q   <= 1'b0;
      start_refused_q <= 1'b0;
    end else begin
      unique case (clk_state_q)
        // tck drops the request no later than it answers the report, but the
        // two cross apart, so the request must be seen low as well.
        CLK_REPORT: begin
          if (report_ack_seen && !request_seen) begin
            clk_state_q <= CLK_IDLE;
            report_q    <= 1'b0;
          end
        end
        CLK_IDLE: begin
          if (request_seen) begin
            clk_state_q <= CLK_SERVE;
          end
        end
        CLK_SERVE: begin
          if (access_done) begin
            clk_state_q   <= CLK_ACK;
            acknowledge_q <= 1'b1;
            if (start_access) begin
              start_refused_q <= access_error;
            end
          end
        end
        CLK_ACK: begin
          if (!request_seen) begin
            clk_state_q   <= CLK_IDLE;
            acknowledge_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Response of the access. It has no reset, so that a clk reset cannot change
  // it while tck may be taking it.
  always_ff @(posedge clk) begin
    if ((clk_state_q == CLK_SERVE) && access_done) begin
      response_result_q <= access_error ? RESULT_REFUSED : RESULT_DONE;
      response_data_q   <= access_write_q ? '0 : access_rdata;
    end
  end

  // Copy of the payload, taken while the request is seen high
  always_ff @(posedge clk) begin
    if ((clk_state_q == CLK_IDLE) && request_seen) begin
      access_write_q <= payload_write_q;
      access_addr_q  <= payload_addr_q;
      access_wdata_q <= payload_data_q;
    end
  end

  assign access_valid = (clk_state_q == CLK_SERVE);
  assign access_write = access_write_q;
  assign access_addr  = access_addr_q;
  assign access_wdata = access_wdata_q;

  // STATUS snapshot handshake. tck keeps asking, clk answers each request with
  // every bit of one cycle and holds them until the request falls, and tck
  // takes them when it sees the acknowledge.
  localparam logic [CLK_STATUS_W-1:0] SNAPSHOT_RESET = {
    1'b0, CFG.post_enable, 4'b0000, CFG.post_enable
  };

  logic                    status_request_q;
  logic                    status_request_seen;
  logic                    status_acknowledge_q;
  logic                    status_acknowledge_seen;
  logic [CLK_STATUS_W-1:0] status_live;
  logic [CLK_STATUS_W-1:0] status_stage_q;
  logic [CLK_STATUS_W-1:0] status_check_q;

  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_status_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (status_request_q),
      .data_out(status_request_seen)
  );

  lb_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_status_acknowledge (
      .clk     (tck),
      .rst_n   (trst_n),
      .data_in (status_acknowledge_q),
      .data_out(status_acknowledge_seen)
  );

  // clk side
  assign status_live = {
    start_refused_q,
    status.post_pending,
    status.lock,
    status.fail,
    status.pass,
    status.done,
    status.busy
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_acknowledge_q <= 1'b0;
      snapshot_q           <= SNAPSHOT_RESET;
    end else if (!status_acknowledge_q && status_request_seen) begin
      status_acknowledge_q <= 1'b1;
      snapshot_q           <= status_live;
    end else if (status_acknowledge_q && !status_request_seen) begin
      status_acknowledge_q <= 1'b0;
    end
  end

  // tck side. The snapshot is sampled on every edge, and a take keeps it only
  // when the last two samples agree. A clk reset can change the snapshot while
  // an acknowledge that it cut short is still crossing, and that take is dropped.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_stage_q <= '0;
      status_check_q <= '0;
    end else begin
      status_stage_q <= snapshot_q;
      status_check_q <= status_stage_q;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_request_q <= 1'b0;
      status_view_q    <= '0;
    end else if (!status_request_q && !status_acknowledge_seen) begin
      status_request_q <= 1'b1;
    end else if (status_request_q && status_acknowledge_seen) begin
      status_request_q <= 1'b0;
      if (status_stage_q == status_check_q) begin
        status_view_q <= status_stage_q;
      end
    end
  end

  assign tap_status = {abandoned_q, status_view_q};

`ifndef SYNTHESIS
  property p_request_held;
    @(posedge tck) disable iff (!trst_n || tap_reset)
        request_q && !acknowledge_seen && !report_seen |=> request_q;
  endproperty
  a_request_held :
  assert property (p_request_held);

  // The update edge raises the request, and TCK_WAIT holds it back only
  // while the old acknowledge is seen high
  property p_request_at_update;
    @(posedge tck) disable iff (!trst_n || tap_reset)
        !report_window && !acknowledge_seen
        && (((tck_state_q == TCK_IDLE) && regacc_update) || (tck_state_q == TCK_WAIT))
        |=> request_q;
  endproperty
  a_request_at_update :
  assert property (p_request_at_update);

  property p_wait_for_acknowledge;
    @(posedge tck) disable iff (!trst_n) (tck_state_q == TCK_WAIT) |-> $past(
        acknowledge_seen
    );
  endproperty
  a_wait_for_acknowledge :
  assert property (p_wait_for_acknowledge);

  property p_request_outside_report;
    @(posedge tck) disable iff (!trst_n) !request_q && !tap_reset ##1 request_q |-> $past(
        !report_window
    );
  endproperty
  a_request_outside_report :
  assert property (p_request_outside_report);

  property p_report_quiet;
    @(posedge clk) disable iff (!rst_n) report_q |-> !access_valid && !acknowledge_q;
  endproperty
  a_report_quiet :
  assert property (p_report_quiet);

  property p_payload_stable;
    @(posedge tck) disable iff (!trst_n) request_q |=> $stable(
        {payload_write_q, payload_addr_q, payload_data_q}
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable);

  property p_acknowledge_held;
    @(posedge clk) disable iff (!rst_n) acknowledge_q && request_seen |=> acknowledge_q;
  endproperty
  a_acknowledge_held :
  assert property (p_acknowledge_held);

  property p_response_stable;
    @(posedge clk) disable iff (!rst_n) acknowledge_q |=> !acknowledge_q || $stable(
        {response_result_q, response_data_q}
    );
  endproperty
  a_response_stable :
  assert property (p_response_stable);

  property p_serve_once;
    @(posedge clk) disable iff (!rst_n) access_done |-> access_valid ##1 !access_valid;
  endproperty
  a_serve_once :
  assert property (p_serve_once);

  // Formal twins: each accepted Update-DR gives at most one access, a done or
  // refused access was performed once, and an abandoned one met a clk reset or
  // was taken while the report of one was up or within REPORT_EDGES tck edges
  // of its fall, which covers its two synchronizer stages and the echo.
  // The counters cross domains freely, which only simulation allows.
  localparam int unsigned TRACK_W = 3;
  localparam int unsigned REPORT_EDGES = 5;

  logic [TRACK_W-1:0] performed_q;
  logic [TRACK_W-1:0] clk_resets_q;
  logic [TRACK_W-1:0] performed_base_q;
  logic [TRACK_W-1:0] clk_resets_base_q;
  logic               in_flight_q;
  logic [TRACK_W-1:0] tck_since_report_q;
  logic               reset_near_update_q;

  always_ff @(posedge clk or negedge trst_n) begin
    if (!trst_n) begin
      performed_q <= '0;
    end else if (rst_n && access_valid && access_done) begin
      performed_q <= performed_q + 1'b1;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_since_report_q <= '0;
    end else if (report_q) begin
      tck_since_report_q <= '0;
    end else if (tck_since_report_q != '1) begin
      tck_since_report_q <= tck_since_report_q + 1'b1;
    end
  end

  always_ff @(negedge rst_n or negedge trst_n) begin
    if (!trst_n) begin
      clk_resets_q <= '0;
    end else begin
      clk_resets_q <= clk_resets_q + 1'b1;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      in_flight_q         <= 1'b0;
      performed_base_q    <= '0;
      clk_resets_base_q   <= '0;
      reset_near_update_q <= 1'b0;
    end else if (tap_reset) begin
      in_flight_q <= 1'b0;
    end else if ((tck_state_q == TCK_IDLE) && regacc_update) begin
      in_flight_q         <= 1'b1;
      performed_base_q    <= performed_q;
      clk_resets_base_q   <= clk_resets_q;
      reset_near_update_q <= report_q || (tck_since_report_q < TRACK_W'(REPORT_EDGES));
    end else if (tck_state_q == TCK_IDLE) begin
      in_flight_q <= 1'b0;
    end
  end

  property p_one_access_per_update;
    @(posedge tck) disable iff (!trst_n) in_flight_q |->
        TRACK_W'(performed_q - performed_base_q) <= TRACK_W'(1);
  endproperty
  a_one_access_per_update :
  assert property (p_one_access_per_update);

  property p_result_matches_access;
    @(posedge tck) disable iff (!trst_n || tap_reset)
        in_flight_q && (tck_state_q == TCK_IDLE) |->
        ((result_q == RESULT_ABANDONED) ? ((clk_resets_q != clk_resets_base_q) || reset_near_update_q)
        : (TRACK_W'(performed_q - performed_base_q) == TRACK_W'(1)));
  endproperty
  a_result_matches_access :
  assert property (p_result_matches_access);
  // A TAP reset between two edges drops the request and sets the synchronized
  // acknowledge to its reset value, which the consequent allows.
  property p_status_request_held;
    @(posedge tck) disable iff (!trst_n)
        status_request_q && !status_acknowledge_seen |=> status_request_q || status_acknowledge_seen;
  endproperty
  a_status_request_held :
  assert property (p_status_request_held);

  property p_status_acknowledge_held;
    @(posedge clk) disable iff (!rst_n) status_acknowledge_q && status_request_seen |=> status_acknowledge_q;
  endproperty
  a_status_acknowledge_held :
  assert property (p_status_acknowledge_held);

  property p_snapshot_held;
    @(posedge clk) disable iff (!rst_n) status_acknowledge_q || !status_request_seen |=> $stable(
        snapshot_q
    );
  endproperty
  a_snapshot_held :
  assert property (p_snapshot_held);
`endif

endmodule
