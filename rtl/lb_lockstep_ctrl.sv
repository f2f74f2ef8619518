// Lockstep control. It owns both core resets, tests the comparator before the
// cores run and keeps the containment state and the error status. The
// self-test starts once the reset request is low and the checker has been in
// reset long enough for both compare words to hold reset words. It then flips
// one checker bit a cycle and checks every flag vector against the group of
// the bit flipped two cycles before, and releases the cores when all pass.
module lb_lockstep_ctrl
  import lb_lockstep_pkg::*;
#(
    parameter int unsigned WIDTH = 78,
    parameter int unsigned DELAY = 2,
    parameter int unsigned GROUP_BITS = 16,
    localparam int unsigned GROUPS = groups(WIDTH, GROUP_BITS),
    localparam int unsigned STICKY_W = STATUS_PROTOCOL_ERROR + 1
) (
    input logic clk,
    input logic rst_n,

    // Core resets
    input  logic core_reset_req,
    output logic main_rst_n,
    output logic chk_rst_n,

    // Compare
    input  logic [GROUPS-1:0] flags,
    input  logic              err,
    output logic [ WIDTH-1:0] walk_flip,
    output logic [ WIDTH-1:0] inject_flip,
    output logic              armed,
    output logic              fault,
    output logic              clear,

    // Queue
    input  logic queue_error,
    input  logic protocol_error,
    output logic allow,
    output logic held,
    output logic push_ok,

    // Registers
    input  logic                                  inject,
    input  logic                [BIT_INDEX_W-1:0] inject_bit,
    output logic                                  inject_ok,
    input  logic                [   STICKY_W-1:0] clear_status,
    output lb_lockstep_status_t                   status
);

  // A flip shows in the flags two cycles later, and the cores are released in
  // the cycle after the last check.
  localparam int unsigned FLAG_LATENCY = T_CHECK - 1;
  localparam int unsigned LAST_BIT_CHECK = WIDTH - 1 + FLAG_LATENCY;
  localparam int unsigned LAST_CHECK = WIDTH + FLAG_LATENCY;
  localparam int unsigned WALK_W = $clog2(LAST_CHECK + 1);

  // The walk may start DELAY + T_FILL cycles into the checker reset, and the
  // start is decided one cycle ahead.
  localparam int unsigned FILL_CYCLES = DELAY + T_FILL - 1;
  localparam int unsigned FILL_W = $clog2(FILL_CYCLES + 1);

  localparam int unsigned OFFSET_W = $clog2(GROUP_BITS);

  // WAIT holds the cores after rst_n, through a request and for the fill
  typedef enum logic [1:0] {
    STATE_WAIT = 2'd0,
    STATE_WALK = 2'd1,
    STATE_RUN  = 2'd2,
    STATE_FAIL = 2'd3
  } state_e;

  // Reset request and core resets
  logic                     request_seen;
  logic                     main_rst_q;
  logic   [     FILL_W-1:0] fill_q;
  logic                     fill_done;

  // Sequence
  state_e                   state_q;
  state_e                   state_next;
  logic                     start;
  logic                     start_q;

  // Walk
  logic   [     WALK_W-1:0] walk_q;
  logic   [      WIDTH-1:0] flip_walk_q;
  logic   [     GROUPS-1:0] expect_q;
  logic   [   OFFSET_W-1:0] offset_q;
  logic                     checking;
  logic                     last_bit;
  logic                     last_check;
  logic                     check_fail;
  logic                     walk_pass;

  // Containment and injection
  logic                     armed_q;
  logic                     mismatch;
  logic                     contained_q;
  logic                     contained_next;
  logic   [      WIDTH-1:0] inject_decode;
  logic   [      WIDTH-1:0] flip_inject_q;

  // Status
  logic                     clear_mismatch;
  logic                     mismatch_q;
  logic                     queue_error_q;
  logic                     selftest_fail_q;
  logic                     protocol_error_q;
  logic                     selftest_done_q;
  logic                     selftest_pass_q;
  logic   [BIT_INDEX_W-1:0] fail_bit_q;
  logic   [     GROUPS-1:0] syndrome_q;
  logic   [    COUNT_W-1:0] count_q;

  // Reset request
  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (core_reset_req),
      .data_out(request_seen)
  );

  // Checker reset, both edges DELAY cycles behind the main core's
  lb_lockstep_delay #(
      .data_t     (logic),
      .DEPTH      (DELAY),
      .RESET_VALUE(1'b0)
  ) u_chk_rst_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (main_rst_q),
      .data_out(chk_rst_n)
  );

  // Cycles of the current checker reset. The count also clears while the main
  // core runs, because the checker can still be in its earlier reset when a
  // request follows a short run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (main_rst_q || chk_rst_n) begin
      fill_q <= '0;
    end else if (!fill_done) begin
      fill_q <= fill_q + FILL_W'(1);
    end
  end

  assign fill_done = fill_q == FILL_W'(FILL_CYCLES);

  // Walk checks
  assign checking = state_q == STATE_WALK && walk_q >= WALK_W'(FLAG_LATENCY);
  assign last_bit = walk_q == WALK_W'(LAST_BIT_CHECK);
  assign last_check = walk_q == WALK_W'(LAST_CHECK);
  assign check_fail = checking && flags != expect_q;
  assign walk_pass = checking && last_check && !check_fail;

  // Sequence
  assign start = state_q == STATE_WAIT && !request_seen && fill_done;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      STATE_WAIT: begin
        if (start) begin
          state_next = STATE_WALK;
        end
      end
      STATE_WALK: begin
        if (request_seen) begin
          state_next = STATE_WAIT;
        end else if (check_fail) begin
          state_next = STATE_FAIL;
        end else if (last_check) begin
          state_next = STATE_RUN;
        end
      end
      default: begin
        if (request_seen) begin
          state_next = STATE_WAIT;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= STATE_WAIT;
      main_rst_q <= 1'b0;
      start_q    <= 1'b0;
    end else begin
      state_q    <= state_next;
      main_rst_q <= state_next == STATE_RUN;
      start_q    <= start;
    end
  end

  // Walk. The flip is a shifting one-hot register, so the checker side sees
  // a flop output ahead of its input register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q      <= '0;
      flip_walk_q <= '0;
      expect_q    <= '0;
      offset_q    <= '0;
    end else if (start) begin
      walk_q      <= '0;
      flip_walk_q <= WIDTH'(1);
      expect_q    <= GROUPS'(1);
      offset_q    <= '0;
    end else if (state_q == STATE_WALK) begin
      walk_q      <= walk_q + WALK_W'(1);
      flip_walk_q <= state_next == STATE_WALK ? flip_walk_q << 1 : '0;
      if (checking) begin
        if (last_bit || offset_q == OFFSET_W'(GROUP_BITS - 1)) begin
          expect_q <= expect_q << 1;
          offset_q <= '0;
        end else begin
          offset_q <= offset_q + OFFSET_W'(1);
        end
      end
    end
  end

  // Injection, one cycle after the write
  for (genvar i = 0; i < WIDTH; i++) begin : g_inject
    assign inject_decode[i] = inject && inject_bit == BIT_INDEX_W'(i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_inject_q <= '0;
    end else begin
      flip_inject_q <= inject_decode;
    end
  end

  // Arming, from the release of the cores to the next self-test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (start) begin
      armed_q <= 1'b0;
    end else if (walk_pass && !request_seen) begin
      armed_q <= 1'b1;
    end
  end

  // Containment. An error in the cycle the self-test starts wins over the
  // clear, as it does for the error pair.
  assign mismatch = armed_q && (|flags);
  assign contained_next = (contained_q && !start_q) || mismatch || queue_error || check_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contained_q <= 1'b0;
    end else begin
      contained_q <= contained_next;
    end
  end

  // Unit controls
  assign main_rst_n     = main_rst_q;
  assign walk_flip      = flip_walk_q;
  assign inject_flip    = flip_inject_q;
  assign armed          = armed_q;
  assign fault          = queue_error || check_fail;
  assign clear          = start_q;
  assign allow          = state_next == STATE_RUN && !contained_next;
  assign held           = !main_rst_q;
  assign push_ok        = !(|flags) && !contained_q;
  assign inject_ok      = main_rst_q && !contained_q;

  // Sticky bits. A set in the cycle of its clear wins.
  assign clear_mismatch = clear_status[STATUS_MISMATCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q       <= 1'b0;
      queue_error_q    <= 1'b0;
      selftest_fail_q  <= 1'b0;
      protocol_error_q <= 1'b0;
    end else begin
      mismatch_q <= (mismatch_q && !clear_mismatch) || mismatch;
      queue_error_q <= (queue_error_q && !clear_status[STATUS_QUEUE_ERROR]) || queue_error;
      selftest_fail_q <= (selftest_fail_q && !clear_status[STATUS_SELFTEST_FAIL]) || check_fail;
      protocol_error_q <= (protocol_error_q && !clear_status[STATUS_PROTOCOL_ERROR])
          || protocol_error;
    end
  end

  // Syndrome of the first mismatch and the mismatch count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_q <= '0;
    end else if (mismatch && (!mismatch_q || clear_mismatch)) begin
      syndrome_q <= flags;
    end else if (clear_mismatch) begin
      syndrome_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_mismatch) begin
      count_q <= COUNT_W'(mismatch);
    end else if (mismatch && count_q != '1) begin
      count_q <= count_q + COUNT_W'(1);
    end
  end

  // Self-test result. A failing check counts even in the cycle a request
  // stops the walk, and a pass counts only when the cores are released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selftest_done_q <= 1'b0;
      selftest_pass_q <= 1'b0;
      fail_bit_q      <= '0;
    end else if (check_fail) begin
      selftest_done_q <= 1'b1;
      selftest_pass_q <= 1'b0;
      fail_bit_q      <= BIT_INDEX_W'(walk_q - WALK_W'(FLAG_LATENCY));
    end else if (walk_pass && !request_seen) begin
      selftest_done_q <= 1'b1;
      selftest_pass_q <= 1'b1;
    end
  end

  // Status
  always_comb begin
    status.mismatch       = mismatch_q;
    status.queue_error    = queue_error_q;
    status.selftest_fail  = selftest_fail_q;
    status.protocol_error = protocol_error_q;
    status.contained      = contained_q;
    status.running        = main_rst_q;
    status.selftest_busy  = state_q == STATE_WALK;
    status.err            = err;
    status.selftest_done  = selftest_done_q;
    status.selftest_pass  = selftest_pass_q;
    status.fail_bit       = fail_bit_q;
    status.syndrome       = MAX_GROUPS'(syndrome_q);
    status.count          = count_q;
  end

  // Elaboration checks
  if (T_CHECK < 2) begin : g_bad_check_time
    $error("lb_lockstep_ctrl: T_CHECK is %0d, the flags lag the flip by 2", T_CHECK);
  end
  if (WIDTH < 2 || WIDTH > MAX_WIDTH) begin : g_bad_width
    $error("lb_lockstep_ctrl: WIDTH is %0d, the limit is 2 to %0d", WIDTH, MAX_WIDTH);
  end
  if (GROUPS > MAX_GROUPS) begin : g_bad_groups
    $error("lb_lockstep_ctrl: %0d groups, the limit is %0d", GROUPS, MAX_GROUPS);
  end

`ifndef SYNTHESIS
  // A fault-injection run may plant upsets in the checker reset delay line, so
  // it turns the checks of that line off with +lb_lockstep_upsets.
  bit upsets;

  initial upsets = $test$plusargs("lb_lockstep_upsets");

  // Edges since the block reset, up to the longest look back
  localparam int unsigned EDGES_MAX = FILL_CYCLES > DELAY ? FILL_CYCLES : DELAY;
  localparam int unsigned EDGES_W = $clog2(EDGES_MAX + 1);

  logic [EDGES_W-1:0] edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges <= '0;
    end else if (edges != EDGES_W'(EDGES_MAX)) begin
      edges <= edges + EDGES_W'(1);
    end
  end

  // Core resets
  property p_release_after_pass;
    @(posedge clk) disable iff (!rst_n) $rose(
        main_rst_n
    ) |-> $past(
        state_q == STATE_WALK && last_check && flags == '0 && !request_seen
    );
  endproperty
  a_release_after_pass :
  assert property (p_release_after_pass);

  property p_checker_reset_delayed;
    @(posedge clk) disable iff (!rst_n || upsets) edges >= EDGES_W'(DELAY) |-> chk_rst_n == $past(
        main_rst_n, DELAY
    );
  endproperty
  a_checker_reset_delayed :
  assert property (p_checker_reset_delayed);

  property p_checker_reset_first;
    @(posedge clk) disable iff (!rst_n || upsets) edges < EDGES_W'(DELAY) |-> !chk_rst_n;
  endproperty
  a_checker_reset_first :
  assert property (p_checker_reset_first);

  property p_request_resets;
    @(posedge clk) disable iff (!rst_n) request_seen |=> !main_rst_n;
  endproperty
  a_request_resets :
  assert property (p_request_resets);

  property p_fail_holds_reset;
    @(posedge clk) disable iff (!rst_n) state_q == STATE_FAIL |-> !main_rst_n;
  endproperty
  a_fail_holds_reset :
  assert property (p_fail_holds_reset);

  // The walk starts only after both cores have been in reset for the fill
  for (genvar k = 1; k <= FILL_CYCLES; k++) begin : g_start_filled
    property p_start_filled;
      @(posedge clk) disable iff (!rst_n) start && edges >= EDGES_W'(k) |-> $past(
          !main_rst_n && !chk_rst_n, k
      );
    endproperty
    a_start_filled :
    assert property (p_start_filled);
  end

  property p_start_request_low;
    @(posedge clk) disable iff (!rst_n) start |-> !request_seen && !main_rst_n && !chk_rst_n;
  endproperty
  a_start_request_low :
  assert property (p_start_request_low);

  // Walk
  property p_one_flip;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {walk_flip, inject_flip}
    );
  endproperty
  a_one_flip :
  assert property (p_one_flip);

  property p_walk_order;
    @(posedge clk) disable iff (!rst_n) state_q == STATE_WALK && walk_q < WALK_W'(WIDTH) |-> walk_flip == (
        WIDTH'(1) << walk_q);
  endproperty
  a_walk_order :
  assert property (p_walk_order);

  property p_walk_flip_in_walk;
    @(posedge clk) disable iff (!rst_n) flip_walk_q != '0 |-> state_q == STATE_WALK;
  endproperty
  a_walk_flip_in_walk :
  assert property (p_walk_flip_in_walk);

  property p_last_check_clean;
    @(posedge clk) disable iff (!rst_n) checking && last_check |-> expect_q == '0;
  endproperty
  a_last_check_clean :
  assert property (p_last_check_clean);

  property p_expect_one_group;
    @(posedge clk) disable iff (!rst_n) checking && !last_check |-> $onehot(
        expect_q
    );
  endproperty
  a_expect_one_group :
  assert property (p_expect_one_group);

  property p_walk_not_armed;
    @(posedge clk) disable iff (!rst_n) state_q == STATE_WALK |-> !armed;
  endproperty
  a_walk_not_armed :
  assert property (p_walk_not_armed);

  property p_running_armed;
    @(posedge clk) disable iff (!rst_n) main_rst_n |-> armed;
  endproperty
  a_running_armed :
  assert property (p_running_armed);

  // Containment
  property p_contained_until_start;
    @(posedge clk) disable iff (!rst_n) contained_q && !clear |=> contained_q;
  endproperty
  a_contained_until_start :
  assert property (p_contained_until_start);

  property p_contained_after_error;
    @(posedge clk) disable iff (!rst_n) mismatch || queue_error || check_fail |=> contained_q;
  endproperty
  a_contained_after_error :
  assert property (p_contained_after_error);

  // Ready and pushes
  property p_allow_next;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> $past(
        allow
    ) == (main_rst_n && !contained_q);
  endproperty
  a_allow_next :
  assert property (p_allow_next);

  property p_push_clean;
    @(posedge clk) disable iff (!rst_n) push_ok |-> !contained_q && flags == '0;
  endproperty
  a_push_clean :
  assert property (p_push_clean);

  property p_held_is_reset;
    @(posedge clk) disable iff (!rst_n) held == !main_rst_n;
  endproperty
  a_held_is_reset :
  assert property (p_held_is_reset);

  property p_inject_running;
    @(posedge clk) disable iff (!rst_n)
        inject |-> inject_ok && inject_bit < BIT_INDEX_W'(WIDTH) && state_q == STATE_RUN;
  endproperty
  a_inject_running :
  assert property (p_inject_running);

  // Status
  property p_mismatch_kept;
    @(posedge clk) disable iff (!rst_n) mismatch_q && !clear_mismatch |=> mismatch_q;
  endproperty
  a_mismatch_kept :
  assert property (p_mismatch_kept);

  property p_count_saturates;
    @(posedge clk) disable iff (!rst_n) count_q == '1 && !clear_mismatch |=> count_q == '1;
  endproperty
  a_count_saturates :
  assert property (p_count_saturates);

  property p_syndrome_with_mismatch;
    @(posedge clk) disable iff (!rst_n) syndrome_q != '0 |-> mismatch_q;
  endproperty
  a_syndrome_with_mismatch :
  assert property (p_syndrome_with_mismatch);
`endif

endmodule
