// Lockstep comparator: the main core's outputs are compared with the checker's,
// which runs DELAY cycles behind, and only compared requests reach the system.
// The system's response word is registered once here, and that one register
// feeds the main core directly and the checker through a delay line, so the two
// cores always see the same inputs.
module lb_lockstep
  import lb_lockstep_pkg::*;
#(
    parameter lb_lockstep_cfg_t CFG = LB_LOCKSTEP_CFG_DEFAULT,
    parameter type req_t = lb_lockstep_pkg::lb_lockstep_bus_req_t,
    parameter type rsp_t = lb_lockstep_pkg::lb_lockstep_bus_rsp_t,
    parameter type side_t = lb_lockstep_pkg::lb_lockstep_side_t,
    parameter type apb_req_t = lb_lockstep_pkg::lb_lockstep_apb_req_t,
    parameter type apb_rsp_t = lb_lockstep_pkg::lb_lockstep_apb_rsp_t,
    localparam int unsigned DELAY = int'(CFG.delay),
    localparam int unsigned QUEUE_DEPTH = int'(CFG.queue_depth),
    localparam int unsigned GROUP_BITS = int'(CFG.group_bits),
    localparam int unsigned MAX_OUTSTANDING = int'(CFG.max_outstanding),
    localparam int unsigned REQ_W = $bits(req_t),
    localparam int unsigned SIDE_W = $bits(side_t),
    localparam int unsigned WIDTH = REQ_W + SIDE_W,
    localparam int unsigned GROUPS = groups(WIDTH, GROUP_BITS),
    localparam int unsigned STICKY_W = STATUS_PROTOCOL_ERROR + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic core_reset_req,
    output logic main_rst_n,
    output logic chk_rst_n,

    input  req_t  main_req,
    input  side_t main_side,
    output rsp_t  main_rsp,
    input  req_t  chk_req,
    input  side_t chk_side,
    output rsp_t  chk_rsp,

    output req_t  sys_req,
    output side_t sys_side,
    input  rsp_t  sys_rsp,

    output logic err,
    output logic err_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp
);

  // Response register and the checker's inputs
  rsp_t                                  rsp_q;
  logic                                  rsp_deliver;

  // Compare
  logic                [      WIDTH-1:0] main_word;
  logic                [      WIDTH-1:0] chk_word;
  logic                                  main_accept;
  logic                [      WIDTH-1:0] walk_flip;
  logic                [      WIDTH-1:0] inject_flip;
  logic                                  armed;
  logic                                  fault;
  logic                                  clear;
  logic                [     GROUPS-1:0] flags;
  logic                                  accept_cmp;
  logic                [      WIDTH-1:0] word_cmp;

  // Queue
  logic                                  allow;
  logic                                  held;
  logic                                  ready;
  logic                                  push_ok;
  req_t                                  push_req;
  side_t                                 push_side;
  logic                                  queue_error;
  logic                                  protocol_error;

  // Registers
  logic                                  inject;
  logic                [BIT_INDEX_W-1:0] inject_bit;
  logic                                  inject_ok;
  logic                [   STICKY_W-1:0] clear_status;
  lb_lockstep_status_t                   status;

  // Response register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= sys_rsp;
    end
  end

  always_comb begin
    main_rsp        = rsp_q;
    main_rsp.ready  = ready;
    main_rsp.rvalid = rsp_q.rvalid && rsp_deliver;
  end

  lb_lockstep_delay #(
      .data_t     (rsp_t),
      .DEPTH      (DELAY),
      .RESET_VALUE('0)
  ) u_chk_rsp_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (main_rsp),
      .data_out(chk_rsp)
  );

  // Compare words, the request channel in the low bits
  assign main_word   = {main_side, main_req};
  assign chk_word    = {chk_side, chk_req};
  assign main_accept = main_req.valid && ready;

  lb_lockstep_cmp #(
      .WIDTH     (WIDTH),
      .DELAY     (DELAY),
      .GROUP_BITS(GROUP_BITS)
  ) u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .main_word  (main_word),
      .chk_word   (chk_word),
      .main_accept(main_accept),
      .walk_flip  (walk_flip),
      .inject_flip(inject_flip),
      .armed      (armed),
      .fault      (fault),
      .clear      (clear),
      .flags      (flags),
      .accept_cmp (accept_cmp),
      .word_cmp   (word_cmp),
      .err        (err),
      .err_n      (err_n)
  );

  // Containment queue, fed with the checker's copy of the compared word
  assign push_req  = req_t'(word_cmp[REQ_W-1:0]);
  assign push_side = side_t'(word_cmp[WIDTH-1:REQ_W]);

  lb_lockstep_queue #(
      .req_t          (req_t),
      .side_t         (side_t),
      .DEPTH          (QUEUE_DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .allow         (allow),
      .held          (held),
      .main_valid    (main_req.valid),
      .ready         (ready),
      .push_valid    (accept_cmp),
      .push_ok       (push_ok),
      .push_req      (push_req),
      .push_side     (push_side),
      .sys_req       (sys_req),
      .sys_side      (sys_side),
      .sys_ready     (sys_rsp.ready),
      .rsp_valid     (rsp_q.rvalid),
      .rsp_deliver   (rsp_deliver),
      .queue_error   (queue_error),
      .protocol_error(protocol_error)
  );

  lb_lockstep_ctrl #(
      .WIDTH     (WIDTH),
      .DELAY     (DELAY),
      .GROUP_BITS(GROUP_BITS)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_reset_req(core_reset_req),
      .main_rst_n    (main_rst_n),
      .chk_rst_n     (chk_rst_n),
      .flags         (flags),
      .err           (err),
      .queue_error   (queue_error),
      .protocol_error(protocol_error),
      .walk_flip     (walk_flip),
      .inject_flip   (inject_flip),
      .armed         (armed),
      .fault         (fault),
      .clear         (clear),
      .allow         (allow),
      .held          (held),
      .push_ok       (push_ok),
      .inject        (inject),
      .inject_bit    (inject_bit),
      .inject_ok     (inject_ok),
      .clear_status  (clear_status),
      .status        (status)
  );

  lb_lockstep_regs #(
      .CFG      (CFG),
      .WIDTH    (WIDTH),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .status      (status),
      .inject_ok   (inject_ok),
      .inject      (inject),
      .inject_bit  (inject_bit),
      .clear_status(clear_status)
  );

  // Configuration limits
  if (DELAY < 1 || DELAY > MAX_DELAY) begin : g_bad_delay
    $error("lb_lockstep: delay is %0d, the limit is 1 to %0d", DELAY, MAX_DELAY);
  end
  if (QUEUE_DEPTH < DELAY + MIN_QUEUE_SLACK || QUEUE_DEPTH > MAX_QUEUE_DEPTH) begin : g_bad_queue_depth
    $error(
        "lb_lockstep: queue_depth is %0d, the limit is %0d to %0d",
        QUEUE_DEPTH,
        DELAY + MIN_QUEUE_SLACK,
        MAX_QUEUE_DEPTH
    );
  end
  if (GROUP_BITS < MIN_GROUP_BITS || GROUP_BITS > MAX_GROUP_BITS) begin : g_bad_group_bits
    $error(
        "lb_lockstep: group_bits is %0d, the limit is %0d to %0d",
        GROUP_BITS,
        MIN_GROUP_BITS,
        MAX_GROUP_BITS
    );
  end
  if (MAX_OUTSTANDING < 1) begin : g_bad_max_outstanding
    $error("lb_lockstep: max_outstanding is %0d, it must be at least 1", MAX_OUTSTANDING);
  end
  if (WIDTH > MAX_WIDTH) begin : g_bad_width
    $error("lb_lockstep: the compare word has %0d bits, the limit is %0d", WIDTH, MAX_WIDTH);
  end
  if (GROUPS > MAX_GROUPS) begin : g_bad_groups
    $error("lb_lockstep: the compare word has %0d groups, the limit is %0d", GROUPS, MAX_GROUPS);
  end

`ifndef SYNTHESIS
  // Edges since the block reset, up to DELAY, for the checks that look back
  localparam int unsigned FILL_W = $clog2(MAX_DELAY + 1);

  logic [FILL_W-1:0] filled;
  rsp_t              main_rsp_bare;
  rsp_t              rsp_bare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (filled != FILL_W'(DELAY)) begin
      filled <= filled + FILL_W'(1);
    end
  end

  // Response words without the two fields that the block replaces
  always_comb begin
    main_rsp_bare        = main_rsp;
    main_rsp_bare.ready  = 1'b0;
    main_rsp_bare.rvalid = 1'b0;
    rsp_bare             = rsp_q;
    rsp_bare.ready       = 1'b0;
    rsp_bare.rvalid      = 1'b0;
  end

  // The flops may start from any state, and the first clock edge in reset is
  // the one that clears them, so the checks in reset start at the next edge
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  property p_reset_quiet;
    @(posedge clk) reset_seen && !rst_n |->
        !main_rsp.ready && !sys_req.valid && !main_rst_n && !chk_rst_n;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet);

  property p_ready_needs_running;
    @(posedge clk) reset_seen && !main_rst_n |-> !main_rsp.ready;
  endproperty
  a_ready_needs_running :
  assert property (p_ready_needs_running);

  property p_response_registered;
    @(posedge clk) disable iff (!rst_n) filled != '0 |-> rsp_q == $past(
        sys_rsp
    );
  endproperty
  a_response_registered :
  assert property (p_response_registered);

  // Both cores take their inputs from the response register
  property p_main_from_register;
    @(posedge clk) disable iff (!rst_n)
        main_rsp_bare == rsp_bare && (main_rsp.rvalid -> rsp_q.rvalid);
  endproperty
  a_main_from_register :
  assert property (p_main_from_register);

  // A fault-injection run upsets the checker's delay line on purpose and
  // turns this check off with +lb_lockstep_upsets.
  bit upsets;

  initial upsets = $test$plusargs("lb_lockstep_upsets");

  property p_checker_delayed;
    @(posedge clk) disable iff (!rst_n || upsets) filled == FILL_W'(DELAY) |-> chk_rsp == $past(
        main_rsp, DELAY
    );
  endproperty
  a_checker_delayed :
  assert property (p_checker_delayed);

  property p_checker_reset_words;
    @(posedge clk) disable iff (!rst_n) filled != FILL_W'(DELAY) |-> chk_rsp == '0;
  endproperty
  a_checker_reset_words :
  assert property (p_checker_reset_words);
`endif

endmodule
