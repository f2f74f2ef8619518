// Unit testbench of lb_pwr against a cycle model of the power window
module lb_pwr_tb;
  timeunit 1ns; timeprecision 1ps;
  import lb_pkg::*;

  localparam int unsigned RANDOM_WINDOWS = 1500;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned SWEEP_SUBSTEPS = 7;

  // Clock and DUT ports
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    pmu_req;
  logic                    pmu_gnt = 1'b0;
  logic                    pmu_abort = 1'b0;
  logic                    half_phase = 1'b0;
  logic    [   EXIT_W-1:0] rereset = 8'd3;
  logic    [   EXIT_W-1:0] iso_hold = 8'd2;
  logic    [TIMEOUT_W-1:0] grant_timeout = '0;
  logic                    run_go = 1'b0;
  logic                    hold_reset = 1'b0;
  logic                    keep_isolation = 1'b0;
  logic                    se_next = 1'b0;
  logic                    clk_en_core_next = 1'b0;
  logic                    clk_en_half_next = 1'b0;
  logic                    unload_done = 1'b0;
  logic                    run_start;
  logic                    kill;
  logic                    granted;
  logic                    pwr_end;
  lb_end_e                 pwr_end_code;
  logic                    cut_test_mode;
  logic                    cut_se;
  logic                    cut_clk_en_core;
  logic                    cut_clk_en_half;
  logic                    cut_rst_n;
  logic                    iso_active;

  always #5 clk = ~clk;

  lb_pwr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pmu_req         (pmu_req),
      .pmu_gnt         (pmu_gnt),
      .pmu_abort       (pmu_abort),
      .half_phase      (half_phase),
      .rereset         (rereset),
      .iso_hold        (iso_hold),
      .grant_timeout   (grant_timeout),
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

  // Half-rate phase of the CUT
  always @(posedge clk) half_phase <= ~half_phase;

  // Results
  int unsigned cyc = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, one step per clk edge from the values of the cycle before
  // ---------------------------------------------------------------------------
  typedef enum int {
    M_IDLE,
    M_WAIT_LOW,
    M_REQ,
    M_GRANT,
    M_TEST,
    M_RESET_HOLD,
    M_ISO_HOLD,
    M_DONE
  } model_mode_e;

  model_mode_e m_mode;
  logic m_meta_gnt, m_meta_abort, m_gnt, m_abort;
  logic m_quiet, m_killed, m_armed;
  int unsigned m_base, m_q, m_c0;

  logic e_req, e_run_start, e_kill, e_granted, e_end;
  lb_end_e e_code;
  logic e_tm, e_se, e_cc, e_ch, e_rst, e_iso;

  // Events seen by the model, for coverage and the scenario checks
  int unsigned kill_cycle = 0;
  bit kill_seen = 0;
  model_mode_e kill_mode;
  bit kill_in_end = 0;

  // Abort bound bookkeeping
  int unsigned bound_checked[2];
  int unsigned bound_in_entry = 0;
  int unsigned bound_in_test = 0;
  int unsigned bound_in_exit = 0;
  logic abort_sampled = 1'b0;
  int unsigned abort_edge;
  bit bound_pending = 0;
  bit bound_phase;
  bit armed_after_edge;
  model_mode_e mode_after_edge;

  function automatic void model_reset();
    m_mode = M_RESET_HOLD;
    m_quiet = 1'b1;
    m_killed = 1'b0;
    m_armed = 1'b0;
    m_base = cyc;
    m_meta_gnt = 1'b0;
    m_meta_abort = 1'b0;
    m_gnt = 1'b0;
    m_abort = 1'b0;
    e_req = 1'b0;
    e_run_start = 1'b0;
    e_kill = 1'b0;
    e_granted = 1'b0;
    e_end = 1'b0;
    e_code = END_NORMAL;
    e_tm = 1'b0;
    e_se = 1'b0;
    e_cc = 1'b0;
    e_ch = 1'b0;
    e_rst = 1'b0;
    e_iso = 1'b1;
  endfunction

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    logic p_gnt, p_abort, kill_cond, was_killed, n_start, n_end, n_tm, n_se, n_cc, n_ch;
    model_mode_e old_mode;
    cyc = cyc + 1;
    if (rst_n && pmu_abort && !abort_sampled && !bound_pending) begin
      abort_edge    = cyc;
      bound_pending = 1;
      bound_phase   = half_phase;
    end
    abort_sampled = rst_n && pmu_abort;
    if (!rst_n) begin
      model_reset();
    end else begin
      // Synchronizers: a pin level sampled at edge t is seen in cycle t + 1
      p_gnt = m_gnt;
      p_abort = m_abort;
      m_gnt = m_meta_gnt;
      m_abort = m_meta_abort;
      m_meta_gnt = pmu_gnt;
      m_meta_abort = pmu_abort;

      old_mode = m_mode;
      was_killed = m_killed;
      kill_cond = m_armed && (p_abort || !p_gnt) && !m_killed;
      n_start = 1'b0;
      n_end = 1'b0;
      n_tm = 1'b0;
      n_se = 1'b0;
      n_cc = 1'b0;
      n_ch = 1'b0;

      case (m_mode)
        M_IDLE: begin
          if (run_go) begin
            m_mode = M_WAIT_LOW;
          end else if (hold_reset) begin
            e_rst = 1'b0;
            e_iso = 1'b1;
          end else if (!e_rst) begin
            m_mode  = M_RESET_HOLD;
            m_quiet = 1'b1;
            m_base  = cyc;
          end else if (keep_isolation) begin
            e_iso = 1'b1;
          end else if (e_iso) begin
            m_mode  = M_ISO_HOLD;
            m_quiet = 1'b1;
            m_base  = cyc;
          end
        end
        M_WAIT_LOW: begin
          if (!p_gnt && !p_abort) begin
            m_mode = M_REQ;
            e_req  = 1'b1;
            m_q    = cyc;
          end
        end
        M_REQ: begin
          if (p_abort) begin
            m_mode = M_DONE;
            n_end  = 1'b1;
            e_code = END_ABORT;
          end else if (p_gnt) begin
            // Cycle g is this one; test mode on the first later cycle with half_phase high
            m_mode  = M_GRANT;
            m_armed = 1'b1;
            e_iso   = 1'b1;
            m_c0    = half_phase ? cyc + 1 : cyc + 2;
          end else if (grant_timeout != 0 && cyc - m_q >= grant_timeout) begin
            m_mode = M_DONE;
            n_end  = 1'b1;
            e_code = END_TIMEOUT;
          end
        end
        M_GRANT: begin
          if (cyc == m_c0) begin
            m_mode = M_TEST;
            n_tm   = 1'b1;
            e_rst  = 1'b1;
          end
        end
        M_TEST: begin
          if (unload_done) begin
            m_mode  = M_RESET_HOLD;
            m_quiet = 1'b0;
            m_base  = cyc;
            e_rst   = 1'b0;
          end else begin
            n_tm = 1'b1;
            n_se = se_next;
            n_cc = clk_en_core_next;
            n_ch = clk_en_half_next;
          end
        end
        M_RESET_HOLD: begin
          if (m_quiet && run_go) begin
            m_mode   = M_WAIT_LOW;
            m_killed = 1'b0;
          end else if (m_quiet && hold_reset) begin
            m_mode   = M_IDLE;
            m_killed = 1'b0;
            e_rst    = 1'b0;
            e_iso    = 1'b1;
          end else if (m_killed && p_abort) begin
            m_base = cyc;
          end else if (cyc - m_base >= rereset) begin
            e_rst  = !(m_killed && hold_reset);
            m_mode = M_ISO_HOLD;
            m_base = cyc;
          end
        end
        M_ISO_HOLD: begin
          if (m_quiet && run_go) begin
            m_mode   = M_WAIT_LOW;
            m_killed = 1'b0;
          end else if (m_quiet && hold_reset) begin
            m_mode   = M_IDLE;
            m_killed = 1'b0;
            e_rst    = 1'b0;
            e_iso    = 1'b1;
          end else if (cyc - m_base >= iso_hold) begin
            e_iso = keep_isolation || !e_rst;
            if (m_quiet) begin
              m_mode   = M_IDLE;
              m_killed = 1'b0;
            end else begin
              m_mode = M_DONE;
              n_end  = 1'b1;
              e_code = m_killed ? END_ABORT : END_NORMAL;
            end
          end
        end
        M_DONE: begin
          m_mode   = M_IDLE;
          e_req    = 1'b0;
          m_armed  = 1'b0;
          m_killed = 1'b0;
        end
        default: ;
      endcase

      if (m_mode == M_GRANT && cyc + 1 == m_c0) n_start = 1'b1;

      if (kill_cond) begin
        kill_seen   = 1;
        kill_cycle  = cyc;
        kill_mode   = old_mode;
        kill_in_end = old_mode == M_DONE;
        m_quiet     = old_mode == M_DONE;
        m_mode      = M_RESET_HOLD;
        m_killed    = 1'b1;
        m_base      = cyc;
        n_start     = 1'b0;
        n_end       = 1'b0;
        n_tm        = 1'b0;
        n_se        = 1'b0;
        n_cc        = 1'b0;
        n_ch        = 1'b0;
        e_rst       = 1'b0;
        e_iso       = 1'b1;
      end
      if (was_killed) begin
        e_req   = 1'b0;
        m_armed = 1'b0;
      end

      e_run_start = n_start;
      e_end = n_end;
      e_tm = n_tm;
      e_se = n_se;
      e_cc = n_cc;
      e_ch = n_ch;
      e_kill = m_killed;
      e_granted = m_armed;
    end
  end

  // Cycle compare, mid-cycle where every DUT output is settled
  always @(negedge clk) begin
    checks++;
    if (pmu_req !== e_req) fail($sformatf("pmu_req %b, expected %b", pmu_req, e_req));
    if (run_start !== e_run_start)
      fail($sformatf("run_start %b, expected %b", run_start, e_run_start));
    if (kill !== e_kill) fail($sformatf("kill %b, expected %b", kill, e_kill));
    if (granted !== e_granted) fail($sformatf("granted %b, expected %b", granted, e_granted));
    if (pwr_end !== e_end) fail($sformatf("pwr_end %b, expected %b", pwr_end, e_end));
    if (e_end && pwr_end_code !== e_code)
      fail($sformatf("pwr_end_code %s, expected %s", pwr_end_code.name(), e_code.name()));
    if (cut_test_mode !== e_tm) fail($sformatf("test_mode %b, expected %b", cut_test_mode, e_tm));
    if (cut_se !== e_se) fail($sformatf("se %b, expected %b", cut_se, e_se));
    if (cut_clk_en_core !== e_cc)
      fail($sformatf("clk_en_core %b, expected %b", cut_clk_en_core, e_cc));
    if (cut_clk_en_half !== e_ch)
      fail($sformatf("clk_en_half %b, expected %b", cut_clk_en_half, e_ch));
    if (cut_rst_n !== e_rst) fail($sformatf("cut_rst_n %b, expected %b", cut_rst_n, e_rst));
    if (iso_active !== e_iso) fail($sformatf("iso_active %b, expected %b", iso_active, e_iso));
  end

  // ---------------------------------------------------------------------------
  // Abort bound on the pins: safe from the fourth edge after the first edge
  // that sees pmu_abort high, counting that edge
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      bound_pending = 0;
    end else if (bound_pending) begin
      if (cyc == abort_edge + 1) begin
        armed_after_edge = m_armed;
        mode_after_edge  = m_mode;
      end
      // Ideal synchronizer in simulation, so the outputs must be safe one edge early
      if (cyc == abort_edge + 2) begin
        if (!armed_after_edge) begin
          bound_pending = 0;
        end else begin
          bound_checked[bound_phase]++;
          if (mode_after_edge == M_TEST) bound_in_test++;
          else if (mode_after_edge == M_GRANT) bound_in_entry++;
          else bound_in_exit++;
          if (!(!cut_test_mode && !cut_se && !cut_clk_en_core && !cut_clk_en_half &&
                !cut_rst_n && iso_active))
            fail($sformatf("abort sampled at edge %0d not safe at the outputs", abort_edge));
        end
      end
      if (cyc == abort_edge + 3) begin
        bound_pending = 0;
        if (pmu_req !== 1'b0)
          fail($sformatf("pmu_req high after the abort at edge %0d", abort_edge));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // No CUT control output moves in a window whose grant was never taken
  // ---------------------------------------------------------------------------
  logic [5:0] cut_at_go;
  bit window_open = 0;
  bit window_granted = 0;
  int unsigned ungranted_ends = 0;

  function automatic logic [5:0] cut_outputs();
    return {cut_test_mode, cut_se, cut_clk_en_core, cut_clk_en_half, cut_rst_n, iso_active};
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      window_open = 0;
    end else begin
      if (pmu_req && !window_open) begin
        window_open = 1;
        window_granted = 0;
        cut_at_go = cut_outputs();
      end
      if (window_open && granted) window_granted = 1;
      if (window_open && !window_granted && cut_outputs() !== cut_at_go)
        fail("CUT control output moved before the grant was taken");
      if (window_open && pwr_end) begin
        window_open = 0;
        if (!window_granted) ungranted_ends++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PMU stub
  // ---------------------------------------------------------------------------
  typedef enum int {
    ABORT_NONE,
    ABORT_PULSE,
    ABORT_HELD
  } abort_mode_e;

  typedef struct {
    int          grant_delay;       // cycles after the request, -1 never
    bit          late_grant;        // grant even when the request has fallen
    int          grant_drop;        // cycles after the grant, -1 holds it
    int          grant_hold_after;  // cycles the grant outlives the request
    abort_mode_e abort_mode;
    int          abort_delay;       // cycles after the request
    int          abort_picos;       // offset into the cycle, -1 random
    int          abort_length;      // pulse length in cycles
    int          abort_hold_after;  // cycles a held abort outlives the request
  } pmu_plan_t;

  pmu_plan_t   plan;
  int unsigned pmu_requests = 0;

  task automatic wait_into_cycle(input int picos);
    int offset;
    offset = picos < 0 ? $urandom_range(9800, 200) : picos;
    #(offset * 1ps);
  endtask

  // Waits up to the given number of edges, returning early when the request is low
  task automatic wait_while_requested(input int edges, output bit fell);
    fell = 0;
    for (int i = 0; i < edges; i++) begin
      @(posedge clk);
      if (!pmu_req) begin
        fell = 1;
        return;
      end
    end
  endtask

  task automatic wait_request_low();
    while (pmu_req) @(posedge clk);
  endtask

  task automatic pmu_grant(input pmu_plan_t p);
    bit fell;
    if (p.grant_delay < 0) return;
    wait_while_requested(p.grant_delay, fell);
    if (fell && !p.late_grant) return;
    wait_into_cycle(-1);
    pmu_gnt = 1'b1;
    if (!fell && p.grant_drop >= 0) begin
      wait_while_requested(p.grant_drop, fell);
      if (!fell) begin
        wait_into_cycle(-1);
        pmu_gnt = 1'b0;
      end
    end
    wait_request_low();
    repeat (p.grant_hold_after) @(posedge clk);
    wait_into_cycle(-1);
    pmu_gnt = 1'b0;
  endtask

  task automatic pmu_abort_task(input pmu_plan_t p);
    bit fell;
    if (p.abort_mode == ABORT_NONE) return;
    wait_while_requested(p.abort_delay, fell);
    if (fell) return;
    wait_into_cycle(p.abort_picos);
    pmu_abort = 1'b1;
    if (p.abort_mode == ABORT_PULSE) begin
      repeat (p.abort_length) @(posedge clk);
      wait_into_cycle(-1);
    end else begin
      wait_request_low();
      repeat (p.abort_hold_after) @(posedge clk);
      wait_into_cycle(-1);
    end
    pmu_abort = 1'b0;
  endtask

  initial begin
    forever begin
      pmu_plan_t p;
      @(posedge clk);
      if (pmu_req) begin
        p = plan;
        pmu_requests++;
        fork
          pmu_grant(p);
          pmu_abort_task(p);
        join
      end
    end
  end

  // A reset drops the request, so the stub lets go of both pins
  always @(negedge rst_n) begin
    pmu_gnt   <= 1'b0;
    pmu_abort <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Stand-in for the capture controller: random nexts from run_start until the
  // planned unload_done, and some noise after a kill that must be ignored
  // ---------------------------------------------------------------------------
  int run_length = 20;
  int occ_left = -1;

  always @(negedge clk) begin
    bit started;
    started = run_start;
    @(posedge clk);
    #1;
    if (!rst_n) begin
      occ_left = -1;
    end else if (started) begin
      occ_left = run_length;
    end else if (occ_left >= 0) begin
      occ_left--;
    end
    se_next          = occ_left >= 1 && $urandom_range(1, 0) != 0;
    clk_en_core_next = occ_left >= 1 && $urandom_range(1, 0) != 0;
    clk_en_half_next = occ_left >= 1 && $urandom_range(1, 0) != 0;
    unload_done      = occ_left == 1;
  end

  // ---------------------------------------------------------------------------
  // Scenario control
  // ---------------------------------------------------------------------------
  int unsigned end_count[3];
  int unsigned settle_waits = 0;
  int unsigned kills_by_mode[8];
  int unsigned kills_in_end = 0;
  int unsigned grant_drops = 0;
  int unsigned mid_resets = 0;
  int unsigned quiet_abandoned = 0;
  int unsigned held_after_abort = 0;
  int unsigned kept_isolation = 0;

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // The sequencer holds run_go until the cycle after pwr_end, a strobe works as well
  task automatic raise_run_go(input bit level);
    if (m_mode inside {M_RESET_HOLD, M_ISO_HOLD} && m_quiet) quiet_abandoned++;
    run_go = 1'b1;
    cycles(1);
    run_go = level;
  endtask

  // One power window, from run_go to pwr_end (or a reset)
  task automatic window(input bit allow_reset);
    int unsigned start_cycle;
    int reset_at;
    bit waited;
    reset_at  = allow_reset && $urandom_range(9, 0) == 0 ? $urandom_range(120, 1) : -1;
    kill_seen = 0;
    raise_run_go($urandom_range(4, 0) != 0);
    start_cycle = cyc;
    waited = 0;
    while (!pwr_end) begin
      if (m_mode == M_WAIT_LOW && cyc > start_cycle + 1) waited = 1;
      if (reset_at >= 0 && cyc == start_cycle + reset_at) begin
        #($urandom_range(3500, 200) * 1ps);
        rst_n  = 1'b0;
        run_go = 1'b0;
        cycles($urandom_range(4, 1));
        rst_n = 1'b1;
        mid_resets++;
        cycles(1);
        return;
      end
      if (cyc > start_cycle + WATCHDOG_CYCLES) begin
        fail("window did not end");
        run_go = 1'b0;
        return;
      end
      cycles(1);
    end
    if (waited) settle_waits++;
    end_count[pwr_end_code]++;
    if (pwr_end_code == END_ABORT && kill_seen && hold_reset) held_after_abort++;
    if (pwr_end_code != END_TIMEOUT && keep_isolation) kept_isolation++;

    // A kill in the end cycle shows one edge later, after a normal end
    cycles(1);
    run_go = 1'b0;
    if (kill_seen) begin
      kills_by_mode[kill_mode]++;
      if (kill_in_end) kills_in_end++;
    end
  endtask

  function automatic pmu_plan_t random_plan();
    pmu_plan_t p;
    int pick;
    p.grant_delay      = $urandom_range(30, 0);
    p.late_grant       = $urandom_range(1, 0);
    p.grant_drop       = $urandom_range(19, 0) == 0 ? $urandom_range(60, 1) : -1;
    p.grant_hold_after = $urandom_range(12, 0);
    pick               = $urandom_range(9, 0);
    p.abort_mode       = pick < 4 ? ABORT_NONE : (pick < 7 ? ABORT_HELD : ABORT_PULSE);
    p.abort_delay      = $urandom_range(90, 0);
    p.abort_picos      = -1;
    p.abort_length     = $urandom_range(5, 1);
    p.abort_hold_after = $urandom_range(12, 0);
    if (p.grant_drop >= 0) grant_drops++;
    return p;
  endfunction

  task automatic randomize_program();
    rereset        = EXIT_W'($urandom_range(6, 1));
    iso_hold       = EXIT_W'($urandom_range(6, 1));
    grant_timeout  = $urandom_range(2, 0) == 0 ? '0 : TIMEOUT_W'($urandom_range(40, 3));
    run_length     = $urandom_range(40, 2);
    keep_isolation = $urandom_range(4, 0) == 0;
    hold_reset     = $urandom_range(5, 0) == 0;
  endtask

  // Abort swept over the whole window in steps of a fraction of a cycle
  task automatic abort_sweep(input bit held);
    int unsigned span;
    rereset        = 8'd3;
    iso_hold       = 8'd2;
    grant_timeout  = '0;
    run_length     = 12;
    keep_isolation = 1'b0;
    hold_reset     = 1'b0;
    span           = 5 + 3 + 12 + 3 + 2 + 6;
    for (int unsigned delay = 3; delay < span; delay++) begin
      for (int unsigned step = 0; step < SWEEP_SUBSTEPS; step++) begin
        plan.grant_delay      = 3;
        plan.late_grant       = 0;
        plan.grant_drop       = -1;
        plan.grant_hold_after = step % 3;
        plan.abort_mode       = held ? ABORT_HELD : ABORT_PULSE;
        plan.abort_delay      = delay;
        plan.abort_picos      = 150 + step * 9700 / (SWEEP_SUBSTEPS - 1);
        plan.abort_length     = 3;
        plan.abort_hold_after = step % 4;
        window(0);
        cycles($urandom_range(3, 0));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    half_phase = $urandom_range(1, 0);

    // Boot release, then a boot with the CUT held
    cycles(3);
    rst_n = 1'b1;
    cycles(20);
    hold_reset = 1'b1;
    rst_n = 1'b0;
    cycles(2);
    rst_n = 1'b1;
    cycles(20);
    if (cut_rst_n !== 1'b0 || iso_active !== 1'b1) fail("CUT released while hold_reset is high");
    hold_reset = 1'b0;
    cycles(20);

    // Directed windows
    plan = '{
        grant_delay: 9,
        late_grant: 0,
        grant_drop: -1,
        grant_hold_after: 0,
        abort_mode: ABORT_NONE,
        abort_delay: 0,
        abort_picos: -1,
        abort_length: 3,
        abort_hold_after: 0
    };
    window(0);
    keep_isolation = 1'b1;
    window(0);
    keep_isolation = 1'b0;
    cycles(10);

    // Grant timeout, then a late grant left over for the next request
    grant_timeout = 24'd12;
    plan.grant_delay = -1;
    window(0);
    plan.grant_delay = 20;
    plan.late_grant = 1;
    plan.grant_hold_after = 6;
    window(0);
    grant_timeout = '0;
    plan.late_grant = 0;
    plan.grant_delay = 4;
    window(0);

    // Abort before the grant, held until the request falls
    plan.grant_delay = 30;
    plan.abort_mode = ABORT_HELD;
    plan.abort_delay = 5;
    plan.abort_hold_after = 5;
    window(0);
    window(0);

    // Grant lost while armed
    plan.abort_mode  = ABORT_NONE;
    plan.grant_delay = 2;
    plan.grant_drop  = 30;
    window(0);
    plan.grant_drop = -1;

    // Aborts with the CUT held for a pending POST
    hold_reset = 1'b1;
    plan.abort_mode = ABORT_HELD;
    plan.abort_delay = 25;
    window(0);
    cycles(10);
    if (cut_rst_n !== 1'b0) fail("CUT released after an abort with hold_reset high");
    hold_reset = 1'b0;
    cycles(30);

    // Abort sweeps, pulsed and held
    abort_sweep(0);
    abort_sweep(1);

    // Random windows
    for (int unsigned n = 0; n < RANDOM_WINDOWS; n++) begin
      randomize_program();
      plan = random_plan();
      if (grant_timeout == 0 && plan.grant_delay < 0) plan.grant_delay = 5;
      window(1);
      cycles($urandom_range(12, 0));
    end
    cycles(40);

    // Summary and coverage goals
    $display("checks %0d, errors %0d, PMU requests %0d", checks, errors, pmu_requests);
    $display("ends: normal %0d, abort %0d, timeout %0d", end_count[END_NORMAL],
             end_count[END_ABORT], end_count[END_TIMEOUT]);
    $display("kills: entry %0d, test %0d, exit %0d, in end cycle %0d", kills_by_mode[M_GRANT],
             kills_by_mode[M_TEST], kills_by_mode[M_RESET_HOLD] + kills_by_mode[M_ISO_HOLD],
             kills_in_end);
    $display("abort bound: phase low %0d, phase high %0d (entry %0d, test %0d, exit %0d)",
             bound_checked[0], bound_checked[1], bound_in_entry, bound_in_test, bound_in_exit);
    $display("settle waits %0d, grant drops %0d, ungranted ends %0d, resets %0d", settle_waits,
             grant_drops, ungranted_ends, mid_resets);
    $display("quiet releases abandoned %0d, held after abort %0d, kept isolation %0d",
             quiet_abandoned, held_after_abort, kept_isolation);

    if (end_count[END_NORMAL] < 50 || end_count[END_ABORT] < 50 || end_count[END_TIMEOUT] < 10)
      fail("too few ends of some kind");
    if (kills_by_mode[M_GRANT] == 0 || kills_by_mode[M_TEST] < 20 ||
        kills_by_mode[M_RESET_HOLD] + kills_by_mode[M_ISO_HOLD] == 0 || kills_in_end == 0)
      fail("kill not covered in every phase of the window");
    if (bound_checked[0] < 50 || bound_checked[1] < 50)
      fail("abort bound not covered in both phases");
    if (settle_waits == 0 || ungranted_ends == 0 || mid_resets == 0 || quiet_abandoned == 0 ||
        held_after_abort == 0 || kept_isolation == 0)
      fail("scenario not covered");

    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL");
    $finish;
  end

endmodule
