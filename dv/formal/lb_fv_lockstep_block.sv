// lb_lockstep with free cores and a free system, following marked requests
module lb_fv_lockstep_block
  import lb_lockstep_pkg::*;
#(
    parameter int unsigned DELAY = 2,
    parameter int unsigned PAYLOAD_W = 2,
    parameter int unsigned SIDE_W = 2,
    parameter int unsigned MAX_OUTSTANDING = 4,
    // 0 release, 1 order, 2 credit, 3 error, 4 selftest, 5 order of two
    parameter int unsigned PROPERTY = 0,
    localparam int unsigned WIDTH = 1 + PAYLOAD_W + SIDE_W
) (
    input logic clk,
    input logic rst_n,
    input logic core_reset_req,

    // Core outputs while running, and the word both cores hold in reset
    input logic                 main_valid_in,
    input logic [PAYLOAD_W-1:0] main_payload_in,
    input logic [   SIDE_W-1:0] main_side_in,
    input logic                 chk_valid_in,
    input logic [PAYLOAD_W-1:0] chk_payload_in,
    input logic [   SIDE_W-1:0] chk_side_in,
    input logic [    WIDTH-1:0] reset_word_in,
    input logic [    WIDTH-1:0] chk_fault_in,

    // System
    input logic sys_ready_in,
    input logic sys_rvalid_in,
    input logic sys_data_in,

    // Marker payload
    input logic [PAYLOAD_W-1:0] marker_in
);

  localparam int unsigned PROPERTY_RELEASE = 0;
  localparam int unsigned PROPERTY_ORDER = 1;
  localparam int unsigned PROPERTY_CREDIT = 2;
  localparam int unsigned PROPERTY_ERROR = 3;
  localparam int unsigned PROPERTY_SELFTEST = 4;
  localparam int unsigned PROPERTY_PAIR = 5;

  localparam int unsigned QUEUE_DEPTH = DELAY + MIN_QUEUE_SLACK;
  localparam int unsigned GROUP_BITS = MIN_GROUP_BITS;
  localparam int unsigned GROUPS = groups(WIDTH, GROUP_BITS);
  localparam int unsigned TRACK_W = 5;

  // The error pair shows a mismatch of checker cycle c from cycle c + 3. The
  // cores are released W + 3 cycles after the walk starts, which is N + 2
  // cycles or more into the checker reset and a cycle or more after the
  // request is seen low.
  localparam int unsigned ERROR_LAG = 3;
  localparam int unsigned WALK_TO_RELEASE = WIDTH + 3;
  localparam int unsigned RESET_BEFORE_RELEASE = DELAY + WIDTH + 5;
  localparam int unsigned QUIET_BEFORE_RELEASE = WIDTH + 4;

  if (PAYLOAD_W < 2) begin : g_bad_payload
    $error("lb_fv_lockstep_block: PAYLOAD_W must be at least 2 for the marked payloads");
  end

  function automatic lb_lockstep_cfg_t fv_cfg();
    lb_lockstep_cfg_t cfg;
    cfg.delay           = 3'(DELAY);
    cfg.queue_depth     = 5'(QUEUE_DEPTH);
    cfg.group_bits      = 6'(GROUP_BITS);
    cfg.max_outstanding = 8'(MAX_OUTSTANDING);
    return cfg;
  endfunction

  localparam lb_lockstep_cfg_t CFG = fv_cfg();

  typedef struct packed {
    logic                 valid;
    logic [PAYLOAD_W-1:0] payload;
  } req_t;

  typedef struct packed {
    logic ready;
    logic rvalid;
    logic data;
  } rsp_t;

  typedef struct packed {logic [SIDE_W-1:0] level;} side_t;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [TRACK_W-1:0] count_t;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Reset word and marker, taken in the first cycle and then held
  word_t                 reset_word_q;
  word_t                 reset_word;
  logic  [PAYLOAD_W-1:0] marker_q;
  logic  [PAYLOAD_W-1:0] marker;

  assign reset_word = started ? reset_word_q : reset_word_in;
  assign marker     = started ? marker_q : marker_in;

  always_ff @(posedge clk) begin
    reset_word_q <= reset_word;
    marker_q     <= marker;
  end

  // Block
  logic                 main_rst_n;
  logic                 chk_rst_n;
  req_t                 main_req;
  side_t                main_side;
  rsp_t                 main_rsp;
  req_t                 chk_req;
  side_t                chk_side;
  rsp_t                 chk_rsp;
  req_t                 sys_req;
  side_t                sys_side;
  rsp_t                 sys_rsp;
  logic                 err;
  logic                 err_n;
  lb_lockstep_apb_rsp_t apb_rsp;

  lb_lockstep #(
      .CFG   (CFG),
      .req_t (req_t),
      .rsp_t (rsp_t),
      .side_t(side_t)
  ) u_lockstep (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_reset_req(core_reset_req),
      .main_rst_n    (main_rst_n),
      .chk_rst_n     (chk_rst_n),
      .main_req      (main_req),
      .main_side     (main_side),
      .main_rsp      (main_rsp),
      .chk_req       (chk_req),
      .chk_side      (chk_side),
      .chk_rsp       (chk_rsp),
      .sys_req       (sys_req),
      .sys_side      (sys_side),
      .sys_rsp       (sys_rsp),
      .err           (err),
      .err_n         (err_n),
      .apb_req       ('0),
      .apb_rsp       (apb_rsp)
  );

  // Cores. A core in reset shows the reset word, and in the self-test proof
  // the checker may show any other word then, as a broken checker would. The
  // main core gives the marker payload (first) to at most one accepted
  // request, so the marker names that request. In the pair proof a second
  // payload marks at most one later request, and a payload that may not come
  // is turned into an unmarked one.
  logic                  main_accept;
  logic                  first_taken_q;
  logic                  second_taken_q;
  logic  [PAYLOAD_W-1:0] second;
  logic                  marked_late;
  logic  [PAYLOAD_W-1:0] main_payload;
  word_t                 main_word;
  word_t                 chk_word;
  word_t                 chk_fault;

  assign second = marker ^ PAYLOAD_W'(1);
  assign marked_late = (PROPERTY != PROPERTY_CREDIT && PROPERTY != PROPERTY_ERROR
      && PROPERTY != PROPERTY_SELFTEST && main_payload_in == marker && first_taken_q)
      || (PROPERTY == PROPERTY_PAIR && main_payload_in == second
      && (!first_taken_q || second_taken_q));
  assign main_payload = marked_late ? main_payload_in ^ PAYLOAD_W'(2) : main_payload_in;
  assign chk_fault = PROPERTY == PROPERTY_SELFTEST ? chk_fault_in : '0;
  assign main_word = main_rst_n ? {main_side_in, main_valid_in, main_payload} : reset_word;
  assign chk_word = chk_rst_n ? {chk_side_in, chk_valid_in, chk_payload_in}
      : reset_word ^ chk_fault;
  assign main_req = req_t'(main_word[1+PAYLOAD_W-1:0]);
  assign main_side = side_t'(main_word[WIDTH-1:1+PAYLOAD_W]);
  assign chk_req = req_t'(chk_word[1+PAYLOAD_W-1:0]);
  assign chk_side = side_t'(chk_word[WIDTH-1:1+PAYLOAD_W]);
  assign main_accept = main_req.valid && main_rsp.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_taken_q  <= 1'b0;
      second_taken_q <= 1'b0;
    end else if (main_accept) begin
      first_taken_q  <= first_taken_q || main_req.payload == marker;
      second_taken_q <= second_taken_q || main_req.payload == second;
    end
  end

  // System
  always_comb begin
    sys_rsp        = '0;
    sys_rsp.ready  = sys_ready_in;
    sys_rsp.rvalid = sys_rvalid_in;
    sys_rsp.data   = sys_data_in;
  end

  // Main core words of the last N cycles, each with whether it was accepted
  // and whether the block has been out of reset since
  typedef struct packed {
    logic  live;
    logic  running;
    logic  accept;
    word_t word;
  } stage_t;

  stage_t stage_q[DELAY];

  always_ff @(posedge clk) begin
    stage_q[0] <= '{live: rst_n, running: main_rst_n, accept: main_accept, word: main_word};
    for (int k = 1; k < DELAY; k++) begin
      stage_q[k]      <= stage_q[k-1];
      stage_q[k].live <= stage_q[k-1].live && rst_n;
    end
  end

  // Compare of main cycle c - N with checker cycle c
  stage_t              oldest;
  logic                compared;
  word_t               diff;
  logic                diverged;
  logic   [GROUPS-1:0] group_diff;

  assign oldest   = stage_q[DELAY-1];
  assign compared = started && rst_n && oldest.live;
  assign diff     = chk_word ^ oldest.word;
  assign diverged = compared && diff != '0;

  always_comb begin
    group_diff = '0;
    for (int b = 0; b < int'(WIDTH); b++) begin
      group_diff[b/GROUP_BITS] = group_diff[b/GROUP_BITS] || (compared && diff[b]);
    end
  end

  // A request is kept unless its own compare or an earlier one of the same
  // run of the main core diverged
  logic run_bad_q;
  logic kept;
  logic dropped_now;

  always_ff @(posedge clk) begin
    run_bad_q <= compared && oldest.running && (run_bad_q || diverged);
  end

  assign kept        = compared && oldest.accept && !diverged && !run_bad_q;
  assign dropped_now = compared && oldest.accept && !kept;

  // Marked requests: compared, kept, and handed to the system
  typedef struct packed {
    logic checked;
    logic clean;
    logic kept;
    logic handed;
  } mark_t;

  logic  handed;
  logic  first_out;
  logic  second_out;
  mark_t first_q;
  mark_t second_q;
  req_t  oldest_req;

  assign handed     = sys_req.valid && sys_rsp.ready;
  assign first_out  = handed && sys_req.payload == marker;
  assign second_out = handed && sys_req.payload == second;
  assign oldest_req = req_t'(oldest.word[1+PAYLOAD_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      if (compared && oldest.accept && oldest_req.payload == marker) begin
        first_q.checked <= 1'b1;
        first_q.clean   <= chk_req == oldest_req;
        first_q.kept    <= kept;
      end
      if (compared && oldest.accept && oldest_req.payload == second) begin
        second_q.checked <= 1'b1;
        second_q.kept    <= kept;
      end
      if (first_out) first_q.handed <= 1'b1;
      if (second_out) second_q.handed <= 1'b1;
    end
  end

  // Queue and open counts, with drops at the compare, N + 2 cycles after the
  // acceptance
  logic   [1:0] drop_q;
  logic         rsp_held_q;
  logic         answered;
  count_t       queued_q;
  count_t       open_q;
  count_t       awaited_q;

  assign answered = rsp_held_q && awaited_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q     <= '0;
      rsp_held_q <= 1'b0;
      queued_q   <= '0;
      open_q     <= '0;
      awaited_q  <= '0;
    end else begin
      drop_q     <= {drop_q[0], dropped_now};
      rsp_held_q <= sys_rsp.rvalid;
      queued_q   <= queued_q + count_t'(main_accept) - count_t'(handed) - count_t'(drop_q[1]);
      open_q     <= open_q + count_t'(main_accept) - count_t'(drop_q[1]) - count_t'(answered);
      awaited_q  <= awaited_q + count_t'(handed) - count_t'(answered);
    end
  end

  // Error pair due for a mismatch of a running main core
  logic [ERROR_LAG-1:0] due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[ERROR_LAG-2:0], diverged && oldest.running};
    end
  end

  // Release of the main core: how long the checker has been in reset, how
  // long the request has been seen low, and the group differences of the
  // last cycles
  localparam int unsigned HISTORY = WALK_TO_RELEASE;

  logic                           running_q;
  logic                           released;
  logic [        7:0]             reset_cycles_q;
  logic                           request_meta_q;
  logic                           request_seen_q;
  logic [        7:0]             quiet_cycles_q;
  logic [HISTORY-1:0][GROUPS-1:0] history_q;
  logic                           walk_clean;

  assign released = main_rst_n && !running_q;

  always_ff @(posedge clk) begin
    running_q      <= rst_n && main_rst_n;
    request_meta_q <= rst_n && core_reset_req;
    request_seen_q <= rst_n && request_meta_q;
    history_q      <= {history_q[HISTORY-2:0], group_diff};
    if (!rst_n || chk_rst_n) begin
      reset_cycles_q <= '0;
    end else if (reset_cycles_q != '1) begin
      reset_cycles_q <= reset_cycles_q + 8'd1;
    end
    if (!rst_n || request_seen_q) begin
      quiet_cycles_q <= '0;
    end else if (quiet_cycles_q != '1) begin
      quiet_cycles_q <= quiet_cycles_q + 8'd1;
    end
  end

  // Check i of the walk flips bit i, so only its group may differ then, and
  // nothing may differ in the check without a flip
  always_comb begin
    walk_clean = history_q[2] == '0;
    for (int i = 0; i < int'(WIDTH); i++) begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (g != i / int'(GROUP_BITS) && history_q[WIDTH+2-i][g]) begin
          walk_clean = 1'b0;
        end
      end
    end
  end

  // Checks, each one expression
  logic checking;
  logic marker_known;
  logic first_in_turn;
  logic second_in_turn;
  logic queue_bound;
  logic open_bound;
  logic error_shown;
  logic rails_differ;
  logic released_after_reset;
  logic released_after_request;
  logic released_after_walk;

  assign checking = started && rst_n;
  assign marker_known = !first_out || (first_q.checked && first_q.clean && !first_q.handed);
  assign first_in_turn = !first_out || (first_q.kept && !first_q.handed);
  assign second_in_turn = !second_out ||
      (second_q.kept && !second_q.handed && (first_q.handed || !first_q.kept));
  assign queue_bound = queued_q <= count_t'(QUEUE_DEPTH);
  assign open_bound = open_q <= count_t'(MAX_OUTSTANDING);
  assign error_shown = !due_q[ERROR_LAG-1] || (err && !err_n);
  assign rails_differ = err != err_n;
  assign released_after_reset = !released || reset_cycles_q >= 8'(RESET_BEFORE_RELEASE);
  assign released_after_request = !released || quiet_cycles_q >= 8'(QUIET_BEFORE_RELEASE);
  assign released_after_walk = !released || walk_clean;

  always_comb begin
    if (!started) assume (!rst_n);

`ifdef FORMAL
    if (checking) begin
      if (PROPERTY == PROPERTY_RELEASE) begin
        // The marker request reaches the system only once, after its compare,
        // and only when the checker gave the same request N cycles later
        assert (marker_known);
      end
      if (PROPERTY == PROPERTY_ORDER) begin
        // The marked request reaches the system once and only when kept
        assert (first_in_turn);
      end
      if (PROPERTY == PROPERTY_PAIR) begin
        // The second marked request likewise, and never ahead of a kept first
        assert (second_in_turn);
      end
      if (PROPERTY == PROPERTY_CREDIT) begin
        assert (queue_bound);
        assert (open_bound);
      end
      if (PROPERTY == PROPERTY_ERROR) begin
        assert (error_shown);
        assert (rails_differ);
      end
      if (PROPERTY == PROPERTY_SELFTEST) begin
        assert (released_after_reset);
        assert (released_after_request);
        assert (released_after_walk);
      end
    end
`endif
  end

`ifndef FORMAL
  if (PROPERTY == PROPERTY_RELEASE) begin : g_release_checks
    a_marker_known :
    assert property (@(posedge clk) checking |-> marker_known);
  end
  if (PROPERTY == PROPERTY_ORDER) begin : g_order_checks
    a_first_in_turn :
    assert property (@(posedge clk) checking |-> first_in_turn);
  end
  if (PROPERTY == PROPERTY_PAIR) begin : g_pair_checks
    a_second_in_turn :
    assert property (@(posedge clk) checking |-> second_in_turn);
  end
  if (PROPERTY == PROPERTY_CREDIT) begin : g_credit_checks
    a_queue_bound :
    assert property (@(posedge clk) checking |-> queue_bound);
    a_open_bound :
    assert property (@(posedge clk) checking |-> open_bound);
  end
  if (PROPERTY == PROPERTY_ERROR) begin : g_error_checks
    a_error_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
        diverged && oldest.running |-> ##ERROR_LAG err && !err_n);
    a_rails_differ :
    assert property (@(posedge clk) checking |-> rails_differ);
  end
  if (PROPERTY == PROPERTY_SELFTEST) begin : g_selftest_checks
    a_released_after_reset :
    assert property (@(posedge clk) checking |-> released_after_reset);
    a_released_after_request :
    assert property (@(posedge clk) checking |-> released_after_request);
    a_released_after_walk :
    assert property (@(posedge clk) checking |-> released_after_walk);
  end
`endif

endmodule
