// lb_seq and lb_pwr as wired in lb_core, with a free program and free PMU.
// ISOLATION selects the isolation checks or the start arbitration checks.
module lb_fv_seq
  import lb_pkg::*;
#(
    parameter bit ISOLATION = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pmu_gnt,
    input logic                  pmu_abort,
    input logic                  half_phase,
    input logic                  apb_start,
    input logic                  jtag_start,
    input logic                  clear_done,
    input logic                  clear_missed,
    input logic                  prep,
    input logic                  sig_valid,
    input logic [INTERVAL_W-1:0] sig_interval,
    input logic [    MISR_W-1:0] sig_value,
    input logic                  se_next,
    input logic                  clk_en_core_next,
    input logic                  clk_en_half_next,
    input logic                  unload_done
);

  localparam int unsigned WAIT_W = 3;
  localparam int unsigned HOLD_COUNT_W = 4;
  localparam int unsigned COMPARE_REACH = 2;

  // Encoding of ST_ISO_HOLD in lb_pwr, which the Yosys frontend cannot
  // reference through the instance
  localparam logic [2:0] PWR_ISO_HOLD = 3'd6;

  // Two-cell chains, so that short shift lengths pass the check
  localparam lb_cfg_t CFG = '{
      mfg: 1'b0,
      post_enable: 1'b1,
      chain_length: {NUM_CHAINS{9'd2}},
      x_source_chains: '0,
      stim_width: 8'd16,
      stim_safe: '0,
      idcode: 32'h1B15_7A01,
      post: LB_PROG_DEFAULT
  };

  // Program, free and fixed for the whole trace
  logic     [     LEN_W-1:0]                shift_len;
  logic     [     DIV_W-1:0]                shift_div;
  logic     [  WINDOW_W-1:0]                window;
  logic     [   PULSE_W-1:0]                core_pulses;
  logic     [   PULSE_W-1:0]                half_pulses;
  logic     [    DEAD_W-1:0]                stagger;
  logic     [    DEAD_W-1:0]                se_lead;
  logic     [    DEAD_W-1:0]                se_trail;
  logic     [    DEAD_W-1:0]                se_settle;
  logic     [    DEAD_W-1:0]                so_release;
  logic     [ PATTERN_W-1:0]                patterns;
  logic     [           3:0]                intervals;
  logic     [    EXIT_W-1:0]                rereset;
  logic     [    EXIT_W-1:0]                iso_hold;
  logic     [ TIMEOUT_W-1:0]                grant_timeout;
  logic     [ TIMEOUT_W-1:0]                retry_delay;
  logic     [PRESCALE_W-1:0]                timer_prescale;
  logic     [  PERIOD_W-1:0]                timer_period;
  logic                                     period_enable;
  logic     [ NUM_WSETS-1:0][RUN_LEN_W-1:0] run_length;
  lb_prog_t                                 prog;

  always_ff @(posedge clk) begin
    shift_len      <= shift_len;
    shift_div      <= shift_div;
    window         <= window;
    core_pulses    <= core_pulses;
    half_pulses    <= half_pulses;
    stagger        <= stagger;
    se_lead        <= se_lead;
    se_trail       <= se_trail;
    se_settle      <= se_settle;
    so_release     <= so_release;
    patterns       <= patterns;
    intervals      <= intervals;
    rereset        <= rereset;
    iso_hold       <= iso_hold;
    grant_timeout  <= grant_timeout;
    retry_delay    <= retry_delay;
    timer_prescale <= timer_prescale;
    timer_period   <= timer_period;
    period_enable  <= period_enable;
    run_length     <= run_length;
  end

  always_comb begin
    prog                = LB_PROG_DEFAULT;
    prog.shift_len      = shift_len;
    prog.shift_div      = shift_div;
    prog.window         = window;
    prog.core_pulses    = core_pulses;
    prog.half_pulses    = half_pulses;
    prog.stagger        = stagger;
    prog.se_lead        = se_lead;
    prog.se_trail       = se_trail;
    prog.se_settle      = se_settle;
    prog.so_release     = so_release;
    prog.patterns       = patterns;
    prog.intervals      = intervals;
    prog.rereset        = rereset;
    prog.iso_hold       = iso_hold;
    prog.grant_timeout  = grant_timeout;
    prog.retry_delay    = retry_delay;
    prog.timer_prescale = timer_prescale;
    prog.timer_period   = timer_period;
    prog.period_enable  = period_enable;
    prog.run_length     = run_length;
  end

  // Units
  lb_status_t                  status;
  logic                        apb_start_ok;
  logic                        jtag_start_ok;
  logic                        busy;
  logic                        run_active;
  lb_pat_t                     pat;
  logic       [    PRPG_W-1:0] pat_seed;
  logic       [    HOLD_W-1:0] pat_hold_seed;
  logic       [NUM_CHAINS-1:0] pat_unload_mask;
  logic                        run_go;
  logic                        hold_reset;
  logic                        keep_isolation;
  logic                        run_start;
  logic                        kill;
  logic                        granted;
  logic                        pwr_end;
  lb_end_e                     pwr_end_code;
  logic                        pmu_req;
  logic                        cut_test_mode;
  logic                        cut_se;
  logic                        cut_clk_en_core;
  logic                        cut_clk_en_half;
  logic                        cut_rst_n;
  logic                        iso_active;

  lb_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .prog           (prog),
      .apb_start      (apb_start),
      .apb_start_ok   (apb_start_ok),
      .jtag_start     (jtag_start),
      .jtag_start_ok  (jtag_start_ok),
      .clear_done     (clear_done),
      .clear_missed   (clear_missed),
      .status         (status),
      .busy           (busy),
      .run_active     (run_active),
      .prep           (prep),
      .pat            (pat),
      .pat_seed       (pat_seed),
      .pat_hold_seed  (pat_hold_seed),
      .pat_unload_mask(pat_unload_mask),
      .sig_valid      (sig_valid),
      .sig_interval   (sig_interval),
      .sig_value      (sig_value),
      .run_go         (run_go),
      .hold_reset     (hold_reset),
      .keep_isolation (keep_isolation),
      .run_start      (run_start),
      .kill           (kill),
      .granted        (granted),
      .pwr_end        (pwr_end),
      .pwr_end_code   (pwr_end_code)
  );

  lb_pwr u_pwr (
      .clk             (clk),
      .rst_n           (rst_n),
      .pmu_req         (pmu_req),
      .pmu_gnt         (pmu_gnt),
      .pmu_abort       (pmu_abort),
      .half_phase      (half_phase),
      .rereset         (prog.rereset),
      .iso_hold        (prog.iso_hold),
      .grant_timeout   (prog.grant_timeout),
      .run_go          (run_go),
      .hold_reset      (hold_reset),
      .keep_isolation  (keep_isolation),
      .se_next         (se_next),
      .clk_en_core_next(clk_en_core_next),
      .clk_en_half_next(clk_en_half_next),
      .unload_done     (unload_done),
      .run_start       (run_start),
      .kill            (kill),
      .granted         (granted),
      .pwr_end         (pwr_end),
      .pwr_end_code    (pwr_end_code),
      .cut_test_mode   (cut_test_mode),
      .cut_se          (cut_se),
      .cut_clk_en_core (cut_clk_en_core),
      .cut_clk_en_half (cut_clk_en_half),
      .cut_rst_n       (cut_rst_n),
      .iso_active      (iso_active)
  );

  // Environment
  logic started = 1'b0;
  logic half_last;
  logic sig_valid_last;
  logic [COMPARE_REACH-1:0] test_mode_history;
  logic [COMPARE_REACH-1:0] unload_history;
  logic [3:0] signatures;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    half_last      <= half_phase;
    sig_valid_last <= sig_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_mode_history <= '0;
      unload_history    <= '0;
      signatures        <= '0;
    end else begin
      test_mode_history <= {test_mode_history[COMPARE_REACH-2:0], cut_test_mode};
      unload_history    <= {unload_history[COMPARE_REACH-2:0], unload_done};
      if (u_seq.accept) begin
        signatures <= '0;
      end else if (sig_valid) begin
        signatures <= signatures + 1'b1;
      end
    end
  end

  // A small program, APB starts only with their accept as lb_acc gives them,
  // and one compare per interval, one cycle apart. A compare comes two cycles
  // after its last sample in lb_cmp. The last sample of a completed run is
  // taken at least D + 1 cycles before test mode falls, so only a kill lets a
  // compare follow the fall.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (half_phase != half_last);
    assume (shift_len < LEN_W'(4));
    assume (shift_div < DIV_W'(5));
    assume (patterns < PATTERN_W'(3));
    assume (intervals < 4'd3);
    assume (rereset < EXIT_W'(4));
    assume (iso_hold < EXIT_W'(4));
    assume (grant_timeout < TIMEOUT_W'(4));
    assume (retry_delay < TIMEOUT_W'(4));
    assume (timer_prescale < PRESCALE_W'(3));
    assume (timer_period < PERIOD_W'(3));
    assume (!apb_start || apb_start_ok);
    if (sig_valid) begin
      assume (cut_test_mode || (test_mode_history[COMPARE_REACH-1] && (unload_history == '0)));
    end
    if (started) assume (!(sig_valid && sig_valid_last));
    if (sig_valid) assume (signatures < intervals);
  end

  if (ISOLATION) begin : g_isolation
    // Reference synchronizers and arming, from the power window rules
    logic gnt_seen_1;
    logic gnt_seen;
    logic abort_seen_1;
    logic abort_seen;
    logic [WAIT_W-1:0] request_cycles;
    logic armed_q;
    logic armed;
    logic withdrawn;
    logic grant_in_time;
    logic take_grant;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gnt_seen_1   <= 1'b0;
        gnt_seen     <= 1'b0;
        abort_seen_1 <= 1'b0;
        abort_seen   <= 1'b0;
      end else begin
        gnt_seen_1   <= pmu_gnt;
        gnt_seen     <= gnt_seen_1;
        abort_seen_1 <= pmu_abort;
        abort_seen   <= abort_seen_1;
      end
    end

    assign armed = armed_q && pmu_req;
    assign grant_in_time = (grant_timeout == '0) || (TIMEOUT_W'(request_cycles) < grant_timeout);
    assign take_grant = pmu_req && !armed && !withdrawn && gnt_seen && !abort_seen && grant_in_time;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_cycles <= '0;
        armed_q        <= 1'b0;
        withdrawn      <= 1'b0;
      end else begin
        if (!pmu_req) begin
          request_cycles <= '0;
        end else if (request_cycles != '1) begin
          request_cycles <= request_cycles + 1'b1;
        end
        if (take_grant) begin
          armed_q <= 1'b1;
        end else if (!pmu_req) begin
          armed_q <= 1'b0;
        end
        if (!pmu_req) begin
          withdrawn <= 1'b0;
        end else if (!armed && abort_seen) begin
          withdrawn <= 1'b1;
        end
      end
    end

    // Isolation from the grant until the re-reset starts, during it, and for
    // ISO_HOLD cycles after the CUT reset rises
    logic run_isolated;
    logic run_seen;
    logic reset_last;
    logic [HOLD_COUNT_W-1:0] release_count;
    logic lock_open_q;
    logic post_open_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_isolated  <= 1'b0;
        run_seen      <= 1'b0;
        reset_last    <= 1'b0;
        release_count <= '1;
        lock_open_q   <= 1'b0;
        post_open_q   <= 1'b0;
      end else begin
        if (take_grant) begin
          run_isolated <= 1'b1;
          run_seen     <= 1'b0;
        end else if (run_isolated && run_seen && !cut_rst_n && !cut_test_mode) begin
          run_isolated <= 1'b0;
        end else if (run_isolated && (cut_test_mode || (armed && (abort_seen || !gnt_seen)))) begin
          run_seen <= 1'b1;
        end
        reset_last <= cut_rst_n;
        if (cut_rst_n && !reset_last) begin
          release_count <= HOLD_COUNT_W'(1);
        end else if (cut_rst_n && (release_count != '1)) begin
          release_count <= release_count + 1'b1;
        end
        lock_open_q <= status.lock && !iso_active;
        post_open_q <= status.post_pending && !iso_active;
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (!run_isolated || iso_active);
        assert (cut_rst_n || iso_active);
        assert (!cut_rst_n || reset_last || iso_active);
        assert (!(cut_rst_n && reset_last) || (EXIT_W'(release_count) >= iso_hold) || iso_active);
        assert (!post_open_q || (status.done && !status.post_pending));
        assert (!lock_open_q || (status.done && status.pass && !status.lock));
        assert (!(hold_reset && u_pwr.state_q == PWR_ISO_HOLD && u_pwr.quiet_q));
      end
    end
  end else begin : g_arbitration
    // Starts as the start source rules give them
    logic tick;
    logic take_post;
    logic take_jtag;
    logic take_apb;
    logic take_timer;
    logic jtag_refused;
    logic take_jtag_q;
    logic take_apb_q;
    logic take_timer_q;
    logic take_post_q;
    logic tick_lost_q;
    logic pending_last;

    assign tick         = u_seq.timer_start;
    assign take_post    = u_seq.post_start;
    assign take_jtag    = jtag_start && !busy;
    assign take_apb     = apb_start && !busy && !jtag_start;
    assign take_timer   = tick && !busy && !jtag_start && !apb_start;
    assign jtag_refused = jtag_start && !jtag_start_ok;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_jtag_q  <= 1'b0;
        take_apb_q   <= 1'b0;
        take_timer_q <= 1'b0;
        take_post_q  <= 1'b0;
        tick_lost_q  <= 1'b0;
        pending_last <= CFG.post_enable;
      end else begin
        take_jtag_q  <= take_jtag;
        take_apb_q   <= take_apb;
        take_timer_q <= take_timer;
        take_post_q  <= take_post;
        tick_lost_q  <= tick && !take_timer;
        pending_last <= status.post_pending;
      end
    end

    always_comb begin
      if (started && rst_n) begin
        // Only an idle block takes a start, POST only while pending, and one source at a time
        assert (apb_start_ok == (!busy && !jtag_start));
        assert (jtag_start_ok == !busy);
        assert (!take_post || (status.post_pending && busy));
        assert (!u_seq.accept || take_post || take_jtag || take_apb || take_timer);
        assert (($countones({take_post, take_jtag, take_apb, take_timer})) <= 1);

        // The source taken is the run that starts
        assert (!take_post_q || (busy && (status.source == SRC_POST) && !status.done));
        assert (!take_jtag_q || (busy && (status.source == SRC_JTAG) && !status.done));
        assert (!take_apb_q || (busy && (status.source == SRC_APB) && !status.done));
        assert (!take_timer_q || (busy && (status.source == SRC_TIMER) && !status.done));

        // A refused start is never lost without a trace
        assert (!tick_lost_q || status.missed_tick);
        assert (!jtag_refused || busy);
        assert (!pending_last || status.post_pending || (status.done && (status.source == SRC_POST)
            && !status.aborted && !status.timeout));
      end
    end
  end

endmodule
