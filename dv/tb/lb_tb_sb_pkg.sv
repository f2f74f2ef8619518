// Scoreboard: every CUT control, isolation and signature of a run against the model
package lb_tb_sb_pkg;
  import lb_pkg::*;
  import lb_tb_model_pkg::*;

  localparam int unsigned MAX_PRINTS = 100000;
  localparam int unsigned SYNC_MIN = 2;
  localparam int unsigned SYNC_MAX = 3;

  // Signals seen by the monitor at the falling edge of every cycle
  typedef struct packed {
    logic                  rst_n;
    cut_req_t              cut;
    logic                  half_phase;
    logic [NUM_CHAINS-1:0] so;
    logic                  pmu_req;
    logic                  pmu_gnt;
    logic                  pmu_abort;
    logic                  iso_active;
    logic                  fail_lock;
    logic                  irq;
    logic                  sig_valid;
    logic [INTERVAL_W-1:0] sig_interval;
    logic [MISR_W-1:0]     sig_value;
  } lb_tb_obs_t;

  typedef enum int {
    SB_IDLE,
    SB_ARMED,
    SB_RUN,
    SB_KILL
  } lb_tb_sb_state_e;

  // Outcome of the last run as STATUS will report it
  typedef struct {
    bit                       done;
    bit                       pass;
    bit                       fail;
    bit                       aborted;
    bit                       timeout;
    logic [NUM_INTERVALS-1:0] fail_map;
    lb_src_e                  source;
    longint unsigned          cycle0;
    longint unsigned          length;
    longint unsigned          grant_edge;
    longint unsigned          request_cycle;
  } lb_tb_result_t;

  function automatic string show(cut_req_t req);
    return $sformatf(
        "tm %b se %b core %b half %b rst %b so_gate %b si %h",
        req.test_mode,
        req.se,
        req.clk_en_core,
        req.clk_en_half,
        req.rst_n,
        req.so_gate,
        req.si
    );
  endfunction

  class lb_tb_scoreboard;
    lb_cfg_t cfg;
    int unsigned errors;
    int unsigned checks;
    local int unsigned prints;

    lb_tb_sb_state_e state;
    lb_tb_run run;
    lb_tb_result_t result;
    int unsigned runs;
    int unsigned signatures_seen;
    logic [MISR_W-1:0] signatures[NUM_INTERVALS];

    // Expected state carried between runs
    bit lock;
    bit irq_enable;
    bit idle_known;

    // A test that checks a case on its own pauses the scoreboard and sets its state after
    bit paused;

    // Current run
    local lb_prog_t prog;
    local lb_src_e source;
    local bit lock_at_start;
    local longint unsigned cycle0;
    local longint unsigned grant_edge;
    local longint unsigned iso_cycle;
    local longint unsigned lock_deadline;
    local bit iso_before;
    local bit gnt_seen;
    local bit iso_seen;
    local bit req_seen;
    local logic [NUM_CHAINS-1:0] so_last;
    local lb_tb_obs_t last;

    // Kill tracking
    local longint unsigned abort_edge;
    local longint unsigned kill_cycle;
    local longint unsigned abort_low_edge;
    local longint unsigned cut_release_cycle;
    local longint unsigned iso_release_cycle;
    local bit killed;
    local bit abort_low_seen;
    local bit cut_released;
    local bit iso_released;

    function new(lb_cfg_t chip);
      cfg = chip;
      errors = 0;
      checks = 0;
      prints = 0;
      state = SB_IDLE;
      clear_result();
      lock = 1'b0;
      irq_enable = 1'b0;
      idle_known = 1'b0;
      paused = 1'b0;
      runs = 0;
      last = '0;
      clear_result();
    endfunction

    local function void clear_result();
      result.done = 1'b0;
      result.pass = 1'b0;
      result.fail = 1'b0;
      result.aborted = 1'b0;
      result.timeout = 1'b0;
      result.fail_map = '0;
      result.source = SRC_POST;
      result.cycle0 = 0;
      result.length = 0;
      result.grant_edge = 0;
      result.request_cycle = 0;
    endfunction

    function void error(longint unsigned cycle, string text);
      errors++;
      if (prints < MAX_PRINTS) $display("%0d: ERROR %s", cycle, text);
      else if (prints == MAX_PRINTS) $display("%0d: further errors not printed", cycle);
      prints++;
    endfunction

    function void check(bit ok, longint unsigned cycle, string text);
      checks++;
      if (!ok) error(cycle, text);
    endfunction

    // A run is expected from the next request on
    function void arm(lb_prog_t run_prog, lb_src_e run_source);
      if (state != SB_IDLE) error(0, "scoreboard armed while a run is in progress");
      prog = run_prog;
      source = run_source;
      state = SB_ARMED;
      gnt_seen = 1'b0;
      iso_seen = 1'b0;
      req_seen = 1'b0;
      clear_result();
      result.source = run_source;
    endfunction

    function bit busy();
      return state != SB_IDLE;
    endfunction

    // Program of the run armed last
    function lb_prog_t armed_program();
      return prog;
    endfunction

    // Reset of the clk domain
    local function void reset_seen(longint unsigned cycle, lb_tb_obs_t obs);
      check(
          !obs.cut.rst_n && !obs.cut.test_mode && !obs.cut.se && !obs.cut.so_gate &&
            !obs.cut.clk_en_core && !obs.cut.clk_en_half && obs.cut.si == '0,
          cycle, "CUT controls not in reset while rst_n is low");
      check(obs.iso_active && !obs.pmu_req, cycle, "isolation off or pmu_req high in reset");
      state = SB_IDLE;
      clear_result();
      lock = 1'b0;
      irq_enable = 1'b0;
      idle_known = 1'b0;
    endfunction

    local function void check_idle_controls(longint unsigned cycle, lb_tb_obs_t obs);
      check(
          !obs.cut.test_mode && !obs.cut.se && !obs.cut.so_gate && !obs.cut.clk_en_core &&
            !obs.cut.clk_en_half && obs.cut.si == '0,
          cycle, $sformatf("CUT controls not idle outside a run: %s", show(obs.cut)));
      if (idle_known) begin
        check(obs.cut.rst_n, cycle, "CUT held in reset between runs");
      end
    endfunction

    // One cycle, sampled at its falling edge
    function void sample (longint unsigned cycle, lb_tb_obs_t obs);
      if (paused) begin
        so_last = obs.so;
        last = obs;
        return;
      end
      if (!obs.rst_n) begin
        reset_seen(cycle, obs);
        last = obs;
        return;
      end
      case (state)
        SB_IDLE: begin
          check_idle_controls(cycle, obs);
          check(!obs.pmu_req || last.pmu_req, cycle, "pmu_req rose with no run expected");
          if (idle_known)
            check(obs.iso_active == lock, cycle, "isolation differs from the fail lock");
          check(!obs.sig_valid, cycle, "signature outside a run");
        end
        SB_ARMED: armed_cycle(cycle, obs);
        SB_RUN:   run_cycle(cycle, obs);
        SB_KILL:  kill_cycle_check(cycle, obs);
        default:  ;
      endcase
      so_last = obs.so;
      last = obs;
    endfunction

    // Between the start and cycle 0
    local function void armed_cycle(longint unsigned cycle, lb_tb_obs_t obs);
      if (obs.pmu_req && !last.pmu_req) begin
        req_seen = 1'b1;
        result.request_cycle = cycle;
        iso_before = obs.iso_active;
        lock_at_start = lock;
      end
      if (req_seen && obs.pmu_gnt && !gnt_seen) begin
        gnt_seen = 1'b1;
        grant_edge = cycle + 1;
        result.grant_edge = grant_edge;
      end
      if (req_seen && !iso_before && obs.iso_active && !iso_seen) begin
        iso_seen  = 1'b1;
        iso_cycle = cycle;
        check(gnt_seen && cycle >= grant_edge + SYNC_MIN && cycle <= grant_edge + SYNC_MAX, cycle,
              $sformatf("isolation on in cycle %0d, grant first seen at edge %0d", cycle, grant_edge
              ));
      end
      if (obs.cut.test_mode) begin
        check(gnt_seen && obs.pmu_req, cycle, "test mode without a grant");
        check(obs.half_phase, cycle, "cycle 0 with half_phase low");
        if (iso_seen) begin
          check(cycle == iso_cycle + 1 || (cycle == iso_cycle + 2 && !last.half_phase), cycle,
                $sformatf(
                "cycle 0 is not the first half_phase cycle after isolation (%0d)", iso_cycle));
        end else begin
          check(cycle >= grant_edge + SYNC_MIN + 1 && cycle <= grant_edge + SYNC_MAX + 2, cycle,
                $sformatf("cycle 0 too far from the grant at edge %0d", grant_edge));
        end
        start_run(cycle);
        run_cycle(cycle, obs);
        return;
      end
      check_idle_controls(cycle, obs);
      if (req_seen && obs.pmu_abort && !last.pmu_abort) begin
        // withdrawn before the grant was taken
        state = SB_IDLE;
        result.done = 1'b1;
        result.aborted = 1'b1;
        runs++;
      end
    endfunction

    local function void start_run(longint unsigned cycle);
      cycle0 = cycle;
      result.cycle0 = cycle;
      run = new(prog, cfg);
      state = SB_RUN;
      lock_deadline = 0;
      killed = 1'b0;
      signatures_seen = 0;
    endfunction

    // Compare every control output with the model
    local function void run_cycle(longint unsigned cycle, lb_tb_obs_t obs);
      longint unsigned t;
      cut_req_t expected;
      bit keep;
      t = cycle - cycle0;
      if (obs.pmu_abort || (obs.pmu_gnt == 1'b0 && t < run.done_cycle)) begin
        state = SB_KILL;
        abort_edge = cycle + 1;
        abort_low_seen = 1'b0;
        cut_released = 1'b0;
        iso_released = 1'b0;
        killed = 1'b0;
        $display("%0d: abort seen at run cycle %0d", cycle, t);
        kill_cycle_check(cycle, obs);
        return;
      end
      expected = run.next_cycle(so_last);
      if (obs.cut != expected) begin
        error(cycle, $sformatf(
              "run cycle %0d: CUT controls %s, expected %s", t, show(obs.cut), show(expected)));
      end
      checks++;
      keep = run.fail_map != '0;
      check(obs.iso_active == run.iso_expected(t, keep), cycle, $sformatf(
            "run cycle %0d: isolation %0b", t, obs.iso_active));
      check_signatures(cycle, t, obs);
      check_lock(cycle, t, obs);
      if (t < run.done_cycle) begin
        check(obs.pmu_req, cycle, $sformatf("run cycle %0d: pmu_req low before the end", t));
        check(!obs.irq, cycle, $sformatf("run cycle %0d: irq before the end", t));
      end else begin
        check(!obs.pmu_req, cycle, $sformatf("run cycle %0d: pmu_req still high", t));
        check(obs.irq == irq_enable, cycle, $sformatf("run cycle %0d: irq %0b", t, obs.irq));
        check(run.signatures.size() == 0 && signatures_seen == int'(prog.intervals), cycle,
              $sformatf(
              "%0d signatures seen, %0d still expected", signatures_seen, run.signatures.size()));
        lock = run.fail_map != '0;
        check(obs.fail_lock == lock, cycle, $sformatf("fail lock %0b at DONE", obs.fail_lock));
        result.done = 1'b1;
        result.fail_map = run.fail_map;
        result.fail = run.fail_map != '0;
        result.pass = run.fail_map == '0;
        result.length = t;
        idle_known = 1'b1;
        state = SB_IDLE;
        runs++;
      end
    endfunction

    local function void check_signatures(longint unsigned cycle, longint unsigned t,
                                         lb_tb_obs_t obs);
      if (obs.sig_valid) begin
        if (run.signatures.size() == 0) begin
          error(cycle, $sformatf(
                "run cycle %0d: signature of interval %0d not expected", t, obs.sig_interval));
        end else begin
          lb_tb_sig_t sig;
          sig = run.signatures.pop_front();
          signatures_seen++;
          signatures[sig.interval] = sig.value;
          check(obs.sig_interval == INTERVAL_W'(sig.interval) && obs.sig_value == sig.value, cycle,
                $sformatf(
                "run cycle %0d: signature %0d = %h, expected %0d = %h",
                t,
                obs.sig_interval,
                obs.sig_value,
                sig.interval,
                sig.value
                ));
          check(t > sig.last_edge && t <= sig.last_edge + SIG_BOUND, cycle, $sformatf(
                "run cycle %0d: signature %0d late, last sample at edge %0d",
                t,
                sig.interval,
                sig.last_edge
                ));
          if (sig.value != prog.golden[sig.interval] && lock_deadline == 0) begin
            lock_deadline = sig.last_edge + SIG_BOUND;
          end
        end
      end
      if (run.signatures.size() != 0 && t > run.signatures[0].last_edge + SIG_BOUND) begin
        lb_tb_sig_t sig;
        sig = run.signatures.pop_front();
        error(cycle, $sformatf("run cycle %0d: no signature for interval %0d", t, sig.interval));
        if (sig.value != prog.golden[sig.interval] && lock_deadline == 0) begin
          lock_deadline = sig.last_edge + SIG_BOUND;
        end
      end
    endfunction

    // The lock holds from the earlier run, or rises within the bound of a mismatch
    local function void check_lock(longint unsigned cycle, longint unsigned t, lb_tb_obs_t obs);
      if (t >= run.done_cycle) return;
      if (lock_at_start || (lock_deadline != 0 && t >= lock_deadline)) begin
        check(obs.fail_lock, cycle, $sformatf("run cycle %0d: fail lock low", t));
      end else if (lock_deadline == 0) begin
        check(!obs.fail_lock, cycle, $sformatf("run cycle %0d: fail lock with no mismatch", t));
      end
    endfunction

    // After an abort or a lost grant: the kill bound, then the reset and isolation release
    local function void kill_cycle_check(longint unsigned cycle, lb_tb_obs_t obs);
      longint unsigned t;
      bit safe;
      t = cycle - cycle0;
      safe = !obs.cut.test_mode && !obs.cut.se && !obs.cut.clk_en_core && !obs.cut.clk_en_half &&
             !obs.cut.rst_n && obs.iso_active;
      if (obs.sig_valid) check_signatures(cycle, t, obs);

      // An abort pulse can end before the kill reaches the outputs
      if (!abort_low_seen && !obs.pmu_abort) begin
        abort_low_seen = 1'b1;
        abort_low_edge = cycle + 1;
      end
      if (!killed) begin
        if (safe) begin
          killed = 1'b1;
          kill_cycle = cycle;
          lock = lock_at_start || run.fail_map != '0;
          $display(
              "%0d: kill reached the outputs in run cycle %0d (window cycle %0d), %0d cycles after the abort edge",
              cycle, t, run.window_cycle(t), cycle - abort_edge);
        end else begin
          cut_req_t expected;
          expected = run.next_cycle(so_last);
          check(obs.cut == expected, cycle, $sformatf(
                "run cycle %0d: controls moved before the kill", t));
          check(cycle < abort_edge + ABORT_BOUND - 1, cycle, $sformatf(
                "outputs not safe %0d cycles after the abort edge", cycle - abort_edge));
        end
        return;
      end
      if (cycle == kill_cycle + 1) check(!obs.pmu_req, cycle, "pmu_req high after the kill");
      if (cycle > kill_cycle + 1) check(!obs.pmu_req, cycle, "pmu_req high after the kill");
      check(
          !obs.cut.test_mode && !obs.cut.se && !obs.cut.clk_en_core && !obs.cut.clk_en_half &&
            !obs.cut.so_gate && obs.cut.si == '0,
          cycle, "CUT controls moved after the kill");
      if (!abort_low_seen && !obs.pmu_abort) begin
        abort_low_seen = 1'b1;
        abort_low_edge = cycle + 1;
      end
      if (!cut_released) begin
        if (obs.cut.rst_n) begin
          cut_released = 1'b1;
          cut_release_cycle = cycle;
          check(
              abort_low_seen && cycle >= abort_low_edge + SYNC_MIN - 1 + prog.rereset &&
                cycle <= abort_low_edge + SYNC_MAX - 1 + prog.rereset,
              cycle, $sformatf(
              "CUT reset released in cycle %0d, abort low from edge %0d", cycle, abort_low_edge));
        end
        check(obs.iso_active, cycle, "isolation off before the CUT reset release");
        return;
      end
      check(obs.cut.rst_n, cycle, "CUT reset after its release");
      if (cycle < cut_release_cycle + prog.iso_hold) begin
        check(obs.iso_active, cycle, "isolation off early after an abort");
      end else if (!lock) begin
        check(!obs.iso_active, cycle, "isolation still on after an abort");
      end else begin
        check(obs.iso_active, cycle, "isolation off with the fail lock set");
      end
      if (cycle == cut_release_cycle + prog.iso_hold + 1) begin
        check(obs.irq == irq_enable, cycle, "no DONE after an abort");
        result.done = 1'b1;
        result.aborted = 1'b1;
        result.fail_map = run.fail_map;
        result.fail = run.fail_map != '0;
        result.pass = 1'b0;
        result.length = t;
        idle_known = 1'b1;
        state = SB_IDLE;
        runs++;
      end
    endfunction

    // STATUS after the last run, given the sticky bits the test tracks
    function logic [31:0] status_after(bit missed_tick);
      lb_status_t status;
      status = '0;
      status.done = result.done;
      status.pass = result.pass;
      status.fail = result.fail;
      status.aborted = result.aborted;
      status.timeout = result.timeout;
      status.lock = lock;
      status.missed_tick = missed_tick;
      status.source = result.source;
      status.err = ERR_NONE;
      status.fail_map = result.fail_map;
      return status_word(status);
    endfunction
  endclass

endpackage
