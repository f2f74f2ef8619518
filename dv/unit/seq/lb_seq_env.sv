// One lb_seq with its reference model, a model of lb_pwr and lb_occ, and the tests

// Testbench waivers: the processes drive the DUT with blocking assignments at
// the falling edge, counters start from declaration values, and the reset is
// also sampled by the checker.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module lb_seq_env
  import lb_pkg::*;
  import lb_seq_model_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_RUNS = 1000,
    parameter string NAME = "env"
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  typedef enum int {
    PWR_NORMAL,
    PWR_KILL,
    PWR_ABORT_EARLY,
    PWR_TIMEOUT,
    PWR_RANDOM
  } pwr_mode_e;

  // DUT ports
  logic                        rst_n;
  lb_prog_t                    prog;
  logic                        apb_start;
  logic                        apb_start_ok;
  logic                        jtag_start;
  logic                        jtag_start_ok;
  logic                        clear_done;
  logic                        clear_missed;
  lb_status_t                  status;
  logic                        busy;
  logic                        run_active;
  logic                        prep;
  lb_pat_t                     pat;
  logic       [    PRPG_W-1:0] pat_seed;
  logic       [    HOLD_W-1:0] pat_hold_seed;
  logic       [NUM_CHAINS-1:0] pat_unload_mask;
  logic                        sig_valid;
  logic       [INTERVAL_W-1:0] sig_interval;
  logic       [    MISR_W-1:0] sig_value;
  logic                        run_go;
  logic                        hold_reset;
  logic                        keep_isolation;
  logic                        run_start;
  logic                        kill;
  logic                        granted;
  logic                        pwr_end;
  lb_end_e                     pwr_end_code;

  lb_seq #(
      .CFG(CFG)
  ) u_dut (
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

  // Cycle count, stable between rising edges
  longint now = 0;

  // Coverage counters
  int cov_err[int];
  int cov_source[int];
  int cov_end[int];
  int cov_missed = 0;
  int cov_collision_apb_timer = 0;
  int cov_collision_jtag = 0;
  int cov_refused = 0;
  int cov_post_retry = 0;
  int cov_lock_cleared = 0;
  int cov_keep_released = 0;
  int cov_switch_reseed = 0;
  int cov_zero_run = 0;
  int cov_final_checked = 0;
  int cov_sig_after_kill = 0;
  int cov_fail = 0;
  int cov_pass = 0;
  int cov_clear_done = 0;
  int cov_clear_missed = 0;
  int cov_reset_in_run = 0;
  int cov_preps = 0;
  int cov_random_taken = 0;
  int cov_compressed_done = 0;
  int cov_compressed_lock = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("%s: ERROR at cycle %0d: %s", NAME, now, msg);
  endfunction

  // Model of lb_pwr and lb_occ

  typedef struct {
    bit [INTERVAL_W-1:0] interval;
    bit [MISR_W-1:0]     value;
    longint              sample_at;
  } sig_event_t;

  pwr_mode_e        mode_queue               [$];
  bit         [7:0] corrupt_queue            [$];
  pwr_mode_e        pwr_default = PWR_NORMAL;
  bit               pwr_busy = 0;
  bit               go_seen = 0;
  bit               prep_at                  [longint];
  sig_event_t       sig_at                   [longint];
  longint           run_start_at;
  longint           grant_at;
  longint           kill_at;
  longint           end_at;
  lb_end_e          end_code;
  pwr_mode_e        plan_mode;

  function automatic longint urange(longint low, longint high);
    return low + longint'($urandom_range(0, 32'(high - low)));
  endfunction

  function automatic void make_plan();
    int n_pat = int'(prog.patterns);
    int n = int'(prog.intervals) * n_pat;
    int shift = int'(urange(2, 8));
    int period = shift + int'(urange(9, 14));
    bit [7:0] corrupt = corrupt_queue.size() != 0 ? corrupt_queue.pop_front() : 8'h00;
    longint t0;
    longint x0;
    longint sig_times[$];
    longint dropped[$];

    plan_mode = mode_queue.size() != 0 ? mode_queue.pop_front() : pwr_default;
    if (plan_mode == PWR_RANDOM) begin
      case ($urandom_range(
          0, 9
      ))
        0: plan_mode = PWR_ABORT_EARLY;
        1: plan_mode = PWR_TIMEOUT;
        2, 3: plan_mode = PWR_KILL;
        default: plan_mode = PWR_NORMAL;
      endcase
    end
    prep_at.delete();
    sig_at.delete();
    run_start_at = -1;
    grant_at = -1;
    kill_at = -1;

    if (plan_mode == PWR_ABORT_EARLY || plan_mode == PWR_TIMEOUT) begin
      end_at   = now + urange(2, 25);
      end_code = (plan_mode == PWR_ABORT_EARLY) ? END_ABORT : END_TIMEOUT;
      return;
    end

    // Granted run: run_start in cycle -1, load p starts in T0(p) = 24 + p * period
    grant_at = now + urange(3, 20);
    run_start_at = grant_at + urange(1, 2);
    t0 = run_start_at + 1;
    for (int j = 0; j <= n; j++) begin
      longint start = t0 + longint'(T_ENTRY) + longint'(j) * period;
      prep_at[start-3] = 1;
      // A compressed run gives no signatures
      if (j > 0 && ((j - 1) % n_pat == n_pat - 1) && !compressed_mode(CFG, prog)) begin
        sig_event_t ev;
        longint at = start + longint'(shift) - 1 + urange(0, 2);
        ev.interval = INTERVAL_W'((j - 1) / n_pat);
        ev.value = prog.golden[ev.interval];
        if (corrupt[ev.interval])
          ev.value = ev.value ^ (MISR_W'(1) << $urandom_range(0, MISR_W - 1));
        ev.sample_at = at - 2;
        sig_at[at]   = ev;
        sig_times.push_back(at);
      end
    end
    x0 = t0 + longint'(T_ENTRY) + longint'(n) * period + longint'(shift);
    end_at = x0 + longint'(prog.rereset) + longint'(prog.iso_hold);
    end_code = END_NORMAL;

    if (plan_mode == PWR_KILL) begin
      // Half of the kills land between a last sample and its signature
      if ($urandom_range(0, 1) == 1 && sig_times.size() != 0) begin
        kill_at = sig_times[$urandom_range(0, sig_times.size()-1)] - 1;
      end else begin
        kill_at = urange(run_start_at + 1, end_at - 1);
      end
      foreach (prep_at[t]) if (t >= kill_at) dropped.push_back(t);
      while (dropped.size() != 0) prep_at.delete(dropped.pop_front());
      foreach (sig_at[t]) if (sig_at[t].sample_at >= kill_at) dropped.push_back(t);
      while (dropped.size() != 0) sig_at.delete(dropped.pop_front());
      end_at   = kill_at + urange(3, 8) + longint'(prog.rereset) + longint'(prog.iso_hold);
      end_code = END_ABORT;
    end
  endfunction

  always @(negedge clk) begin
    run_start = 1'b0;
    prep = 1'b0;
    sig_valid = 1'b0;
    pwr_end = 1'b0;
    if (!rst_n) begin
      pwr_busy = 0;
      go_seen  = 0;
      kill     = 1'b0;
      granted  = 1'b0;
    end else begin
      if (!pwr_busy && run_go && !go_seen) begin
        make_plan();
        pwr_busy = 1;
        go_seen  = 1;
      end
      if (!run_go) go_seen = 0;
      if (pwr_busy) begin
        if (now == grant_at) granted = 1'b1;
        if (now == run_start_at) run_start = 1'b1;
        if (now == kill_at) kill = 1'b1;
        if (prep_at.exists(now)) prep = 1'b1;
        if (sig_at.exists(now)) begin
          sig_valid    = 1'b1;
          sig_interval = sig_at[now].interval;
          sig_value    = sig_at[now].value;
          if (kill) cov_sig_after_kill++;
        end
        if (now == end_at) begin
          pwr_end      = 1'b1;
          pwr_end_code = end_code;
        end
        if (now == end_at + 1) begin
          granted  = 1'b0;
          kill     = 1'b0;
          pwr_busy = 0;
        end
      end
    end
  end

  // Checker: model and DUT compared before every rising edge

  seq_model model = new(CFG);
  load_t    loads            [$];
  int       load_index;
  longint   final_prep_at;
  bit       loads_valid = 0;
  bit       keep_was = 0;

  always @(posedge clk) begin
    seq_in_t  in;
    seq_out_t exp_out;

    in.apb_start = apb_start;
    in.jtag_start = jtag_start;
    in.clear_done = clear_done;
    in.clear_missed = clear_missed;
    in.prep = prep;
    in.sig_valid = sig_valid;
    in.sig_interval = sig_interval;
    in.sig_value = sig_value;
    in.run_start = run_start;
    in.kill = kill;
    in.pwr_end = pwr_end;
    in.pwr_end_code = pwr_end_code;
    in.prog = prog;

    if (!rst_n) begin
      model.reset();
      loads_valid = 0;
    end
    exp_out = model.outputs(in);
    if (status !== exp_out.status) begin
      error($sformatf("status %h, expected %h", status, exp_out.status));
    end
    if (busy !== exp_out.status.busy) error($sformatf("busy %b", busy));
    if (run_active !== exp_out.run_active) error($sformatf("run_active %b", run_active));
    if (run_go !== exp_out.run_go) error($sformatf("run_go %b", run_go));
    if (hold_reset !== exp_out.hold_reset) error($sformatf("hold_reset %b", hold_reset));
    if (keep_isolation !== exp_out.keep_isolation) begin
      error($sformatf("keep_isolation %b", keep_isolation));
    end
    if (apb_start_ok !== exp_out.apb_start_ok) error($sformatf("apb_start_ok %b", apb_start_ok));
    if (jtag_start_ok !== exp_out.jtag_start_ok) begin
      error($sformatf("jtag_start_ok %b", jtag_start_ok));
    end
    if (apb_start && !exp_out.apb_start_ok) error("testbench started APB while refused");

    if (rst_n) begin
      check_pattern();
      if (keep_was && !keep_isolation && model.lock && model.phase == PHASE_RUN) begin
        cov_keep_released++;
      end
      keep_was = keep_isolation;
      model.step(in);
      if (model.ev_missed) cov_missed++;
      if (model.ev_missed && in.apb_start) cov_collision_apb_timer++;
      if (in.jtag_start && jtag_start_ok && (in.apb_start || model.ev_missed)) begin
        cov_collision_jtag++;
      end
      if (model.ev_post_retry) cov_post_retry++;
      if (model.ev_lock_cleared) cov_lock_cleared++;
      if (model.ev_accept) cov_source[int'(model.source)]++;
      if (model.ev_check_end) cov_err[int'(model.err)]++;
      if (model.ev_run_end) begin
        cov_end[int'(in.pwr_end_code)]++;
        if (model.pass) cov_pass++;
        if (model.fail) cov_fail++;
        if (compressed_mode(CFG, in.prog) && in.pwr_end_code == END_NORMAL) begin
          cov_compressed_done++;
          if (model.lock) cov_compressed_lock++;
        end
      end
      if (in.clear_done && exp_out.status.done) cov_clear_done++;
      if (in.clear_missed && exp_out.status.missed_tick && !model.ev_missed) cov_clear_missed++;
    end
    now <= now + 1;
  end

  // Pattern descriptor: load fields at each prep, final_load during the load
  function automatic void check_pattern();
    load_t exp_load;
    if (run_start) begin
      build_loads(prog, loads);
      load_index = 0;
      final_prep_at = -1;
      loads_valid = 1;
      foreach (loads[j]) begin
        if (loads[j].set_switch && loads[j].reseed) cov_switch_reseed++;
      end
      if (int'(prog.patterns) * int'(prog.intervals) > 1) begin
        for (int s = 0; s < NUM_WSETS; s++) begin
          if (prog.run_length[s] == 0 && prog.run_length != '0) cov_zero_run++;
        end
      end
    end
    if (model.phase == PHASE_CHECK && pat.final_load !== 1'b0) error("final_load in the check");
    if (!loads_valid || run_start) return;
    if (prep) begin
      cov_preps++;
      if (load_index >= loads.size()) begin
        error("prep after the final load");
        return;
      end
      exp_load = loads[load_index];
      if (pat.unload_valid !== exp_load.unload_valid) begin
        error($sformatf("load %0d unload_valid %b", load_index, pat.unload_valid));
      end
      if (exp_load.unload_valid) begin
        if (pat.unload_first !== exp_load.unload_first
            || pat.unload_last !== exp_load.unload_last
            || pat.unload_interval !== exp_load.unload_interval
            || pat_unload_mask !== exp_load.unload_mask) begin
          error($sformatf(
                "load %0d unload fields %b %b %0d %h, expected %b %b %0d %h",
                load_index,
                pat.unload_first,
                pat.unload_last,
                pat.unload_interval,
                pat_unload_mask,
                exp_load.unload_first,
                exp_load.unload_last,
                exp_load.unload_interval,
                exp_load.unload_mask
                ));
        end
      end
      if (exp_load.final_load) begin
        if (pat.reseed !== 1'b0) error("reseed on the final load");
        final_prep_at = now;
      end else if (pat.reseed !== exp_load.reseed || pat.interval !== exp_load.interval
                   || pat.wset !== exp_load.wset || pat_seed !== exp_load.seed
                   || pat_hold_seed !== exp_load.hold_seed) begin
        error($sformatf(
              "load %0d: reseed %b interval %0d wset %0d seed %h hold %h, expected %b %0d %0d %h %h",
              load_index,
              pat.reseed,
              pat.interval,
              pat.wset,
              pat_seed,
              pat_hold_seed,
              exp_load.reseed,
              exp_load.interval,
              exp_load.wset,
              exp_load.seed,
              exp_load.hold_seed
              ));
      end
      load_index++;
    end
    // final_load is read during the load, from two cycles after its prep
    if (final_prep_at < 0) begin
      if (pat.final_load !== 1'b0) error("final_load before the final prep");
    end else if (now >= final_prep_at + 2 && model.phase == PHASE_RUN) begin
      if (pat.final_load !== 1'b1) error("final_load not held during the final load");
      else if (now == final_prep_at + 2) cov_final_checked++;
    end
    if (pwr_end && model.phase == PHASE_RUN) begin
      if (end_code == END_NORMAL && load_index != loads.size()) begin
        error($sformatf("%0d preps for %0d loads", load_index, loads.size()));
      end
      loads_valid = 0;
    end
  endfunction

  // Stimulus helpers

  // One cycle of the register file side: starts and W1C clears
  task automatic drive(input bit jtag, input bit apb, input bit clr_done, input bit clr_missed,
                       output bit apb_taken);
    jtag_start   = jtag;
    clear_done   = clr_done && !busy;
    clear_missed = clr_missed && !busy;
    #1;
    apb_taken = apb && apb_start_ok;
    apb_start = apb_taken;
    if (apb && !apb_taken) cov_refused++;
    @(negedge clk);
    jtag_start   = 1'b0;
    apb_start    = 1'b0;
    clear_done   = 1'b0;
    clear_missed = 1'b0;
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(input longint limit = 100_000);
    longint start = now;
    while (busy || pwr_busy) begin
      if (now - start > limit) begin
        error($sformatf(
              "time-out waiting for idle: busy %b pwr %b run_go %b timer %b %0d %0d",
              busy,
              pwr_busy,
              run_go,
              prog.period_enable,
              prog.timer_prescale,
              prog.timer_period
              ));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic apb_run(input lb_prog_t run_prog, input pwr_mode_e mode = PWR_NORMAL,
                         input bit [7:0] corrupt = 8'h00);
    bit taken;
    wait_idle();
    prog = run_prog;
    mode_queue.push_back(mode);
    corrupt_queue.push_back(corrupt);
    drive(0, 1, 0, 0, taken);
    if (!taken) error("APB start refused while idle");
    wait_idle();
    mode_queue.delete();
    corrupt_queue.delete();
  endtask

  // The register file resets to the POST program with the block
  task automatic reset_pulse(input int length);
    rst_n = 1'b0;
    prog  = CFG.post;
    idle_cycles(length);
    rst_n = 1'b1;
  endtask

  // A valid program for this chip, with small counts
  function automatic lb_prog_t good_program();
    lb_prog_t p = CFG.post;
    p.shift_len = LEN_W'(longest());
    p.shift_div = 5'd3;
    p.window = 8'd13;
    p.core_pulses = 2'd0;
    p.half_pulses = 2'd0;
    p.stagger = 4'd4;
    p.se_lead = 4'd2;
    p.se_trail = 4'd1;
    p.se_settle = 4'd1;
    p.so_release = 4'd1;
    p.patterns = 16'd3;
    p.intervals = 4'd2;
    p.run_length = {16'd0, 16'd2, 16'd0, 16'd1};
    p.rereset = 8'd3;
    p.iso_hold = 8'd2;
    p.period_enable = 1'b0;
    p.compressed = 1'b0;
    p.compactor_mask = CFG.x_source_chains | $urandom();
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      p.seed[k] = {$urandom(), $urandom() | 32'h1};
      p.hold_seed[k] = 16'($urandom()) | 16'h8000;
      p.x_mask[k] = CFG.x_source_chains | $urandom();
      p.golden[k] = {$urandom(), $urandom()};
    end
    return p;
  endfunction

  function automatic int longest();
    int l = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(CFG.chain_length[c]) > l) l = int'(CFG.chain_length[c]);
    end
    return l;
  endfunction

  // Break one rule of the code table
  function automatic lb_prog_t break_rule(input lb_prog_t p, input int code);
    int k = $urandom_range(0, int'(p.intervals) - 1);
    case (code)
      1:
      p.shift_div = ($urandom_range(0, 1) == 1) ? DIV_W'($urandom_range(0, 1)) :
          DIV_W'($urandom_range(17, 31));
      2: p.shift_len = ($urandom_range(0, 1) == 1) ? '0 : LEN_W'($urandom_range(257, 511));
      3: p.shift_len = LEN_W'($urandom_range(1, longest() - 1));
      4: begin
        case ($urandom_range(
            0, 2
        ))
          0: p.patterns = '0;
          1: p.intervals = '0;
          default: p.intervals = 4'($urandom_range(9, 15));
        endcase
      end
      5: p.run_length = '0;
      6: begin
        case ($urandom_range(
            0, 8
        ))
          0: p.stagger = 4'($urandom_range(0, 3));
          1: p.se_lead = '0;
          2: p.se_trail = '0;
          3: p.se_settle = '0;
          4: p.so_release = '0;
          5: p.so_release = p.se_lead + 4'd1;
          6: p.rereset = '0;
          7: p.iso_hold = '0;
          default: p.stagger = 4'd3;
        endcase
      end
      7: p.window = 8'($urandom_range(0, 10));
      8: begin
        p.shift_div = 5'd2;
        p.window = 8'd15;
      end
      9: begin
        if ($urandom_range(0, 1) == 1) p.seed[k] = '0;
        else p.hold_seed[k] = '0;
      end
      10: begin
        if (compressed_mode(CFG, p)) begin
          p.compactor_mask = p.compactor_mask & ~(CFG.x_source_chains & (32'h1 << x_chain()));
        end else begin
          p.x_mask[k] = p.x_mask[k] & ~(CFG.x_source_chains & (32'h1 << x_chain()));
        end
      end
      // The manufacturing build takes compressed mode, but not with D = 2
      11: begin
        p.compressed = 1'b1;
        if (CFG.mfg) begin
          p.shift_div = 5'd2;
          p.window = p.window & ~8'd1;
        end
      end
      default: ;
    endcase
    return p;
  endfunction

  // Random fields, mostly legal, often on the edge of a rule
  function automatic lb_prog_t random_program();
    lb_prog_t p = good_program();
    int w_min;
    p.patterns  = 16'($urandom_range(1, 6));
    p.intervals = 4'($urandom_range(1, 8));
    for (int s = 0; s < NUM_WSETS; s++) begin
      p.run_length[s] = ($urandom_range(0, 2) == 0) ? '0 : 16'($urandom_range(1, 5));
    end
    if (p.run_length == '0) p.run_length[$urandom_range(0, 3)] = 16'd2;
    p.shift_div = DIV_W'($urandom_range(2, 16));
    case ($urandom_range(
        0, 3
    ))
      0: p.shift_len = LEN_W'(MAX_CHAIN_LEN);
      1: p.shift_len = LEN_W'($urandom_range(longest(), MAX_CHAIN_LEN));
      default: p.shift_len = LEN_W'(longest());
    endcase
    p.core_pulses = 2'($urandom());
    p.half_pulses = 2'($urandom());
    p.stagger = 4'($urandom_range(4, 15));
    p.se_lead = 4'($urandom_range(1, 15));
    p.se_trail = 4'($urandom_range(1, 15));
    p.se_settle = 4'($urandom_range(1, 15));
    p.so_release = ($urandom_range(0, 1) == 1) ? p.se_lead : 4'($urandom_range(1, p.se_lead));
    p.rereset = 8'($urandom_range(1, 6));
    p.iso_hold = 8'($urandom_range(1, 6));
    w_min = int'(p.se_lead) + int'(p.core_pulses) + 1 + int'(p.stagger)
        + 2 * (int'(p.half_pulses) + 1) + int'(p.se_trail) + int'(p.se_settle) - 1;
    p.window = 8'(w_min + $urandom_range(0, 2));
    if (p.shift_div == 5'd2 && p.window[0]) p.window = p.window + 8'd1;
    // Compressed runs in the manufacturing build, where the X masks no longer count
    if (CFG.mfg && $urandom_range(0, 2) == 0) begin
      p.compressed = 1'b1;
      if (p.shift_div == 5'd2) p.shift_div = 5'd3;
      if ($urandom_range(0, 1) == 1) p.x_mask[0] = '0;
    end
    // One rule in three broken, sometimes just past the edge
    if ($urandom_range(0, 2) == 0) begin
      case ($urandom_range(
          0, 7
      ))
        0: p.window = 8'(w_min - 1);
        1: p.shift_len = LEN_W'(longest() - 1);
        2: p.stagger = 4'd3;
        3: p.so_release = p.se_lead + 4'd1;
        4: p.shift_div = ($urandom_range(0, 1) == 1) ? 5'd1 : 5'd17;
        5: p.intervals = 4'd9;
        6: begin
          p.shift_div = 5'd2;
          p.window = 8'(w_min | 1);
        end
        default: p = break_rule(p, $urandom_range(1, 11));
      endcase
    end
    // Unused intervals may hold anything
    for (int k = int'(p.intervals); k < NUM_INTERVALS; k++) begin
      if ($urandom_range(0, 1) == 1) p.seed[k] = '0;
      if ($urandom_range(0, 1) == 1) p.x_mask[k] = '0;
    end
    return p;
  endfunction

  function automatic int x_chain();
    int chains[$];
    for (int c = 0; c < NUM_CHAINS; c++) if (CFG.x_source_chains[c]) chains.push_back(c);
    return chains[$urandom_range(0, chains.size()-1)];
  endfunction

  // Tests

  task automatic test_reset_and_post();
    bit taken;
    if (CFG.post_enable) begin
      // Abort before the grant, time-out, kill, then a clean POST
      mode_queue = '{PWR_ABORT_EARLY, PWR_TIMEOUT, PWR_KILL, PWR_NORMAL};
      corrupt_queue = '{8'h00, 8'h00, 8'h01, 8'h00};
    end
    reset_pulse(3);
    // An access in the first cycle after the release
    drive(0, 1, 0, 0, taken);
    if (CFG.post_enable == taken) error("first-cycle APB start not answered as specified");
    wait_idle(200_000);
    if (CFG.post_enable && status.post_pending) error("POST still pending");
    mode_queue.delete();
    corrupt_queue.delete();
  endtask

  task automatic test_check_codes();
    lb_prog_t p;
    // Every code on its own
    for (int code = 1; code <= 11; code++) begin
      p = break_rule(good_program(), code);
      apb_run(p, PWR_ABORT_EARLY);
    end
    // Several broken rules, the lowest code wins
    for (int i = 0; i < 40; i++) begin
      p = good_program();
      for (int code = 1; code <= 11; code++) begin
        if ($urandom_range(0, 3) == 0) p = break_rule(p, code);
      end
      apb_run(p, PWR_ABORT_EARLY);
    end
    // Seeds and masks of unused intervals are not checked
    p = good_program();
    p.intervals = 4'd2;
    for (int k = 2; k < NUM_INTERVALS; k++) begin
      p.seed[k] = '0;
      p.hold_seed[k] = '0;
      p.x_mask[k] = '0;
    end
    apb_run(p, PWR_NORMAL);
    if (status.err != ERR_NONE) error("unused interval was checked");
  endtask

  task automatic test_arbitration();
    lb_prog_t p = good_program();
    bit taken;
    longint enabled_at;

    // APB start and periodic start in the same cycle
    wait_idle();
    p.timer_prescale = 16'd1;
    p.timer_period = 32'd3;
    prog = p;
    // Timer registers and CTRL are written in separate accesses
    @(negedge clk);
    prog.period_enable = 1'b1;
    enabled_at = now;
    mode_queue.push_back(PWR_NORMAL);
    while (now < enabled_at + 6) @(negedge clk);
    drive(0, 1, 0, 0, taken);
    if (!taken) error("APB start refused");
    // Ticks keep coming while busy
    wait_idle();
    prog.period_enable = 1'b0;
    idle_cycles(2);
    drive(0, 0, 1, 1, taken);

    // JTAG, APB and a periodic start in the same cycle
    prog.period_enable = 1'b1;
    enabled_at = now;
    mode_queue.push_back(PWR_ABORT_EARLY);
    while (now < enabled_at + 6) @(negedge clk);
    drive(1, 1, 0, 0, taken);
    if (taken) error("APB start taken against JTAG");
    prog.period_enable = 1'b0;
    wait_idle();

    // A missed tick wins over a MISSED_TICK clear in the same cycle
    prog.period_enable = 1'b1;
    enabled_at = now;
    mode_queue.push_back(PWR_ABORT_EARLY);
    while (now < enabled_at + 6) @(negedge clk);
    drive(1, 0, 0, 1, taken);
    if (!status.missed_tick) error("missed tick lost against its clear");
    prog.period_enable = 1'b0;
    wait_idle();

    // A periodic start on its own
    prog.period_enable = 1'b1;
    mode_queue.push_back(PWR_TIMEOUT);
    idle_cycles(8);
    prog.period_enable = 1'b0;
    wait_idle();

    // Starts while busy are refused
    mode_queue.push_back(PWR_NORMAL);
    drive(0, 1, 0, 0, taken);
    idle_cycles(3);
    drive(0, 1, 0, 0, taken);
    if (taken) error("APB start taken while busy");
    drive(1, 0, 0, 0, taken);
    wait_idle();
    drive(0, 0, 1, 1, taken);
  endtask

  task automatic test_schedules();
    lb_prog_t p;
    // patterns, intervals, RUN0..RUN3
    int cases[8][6] = '{
        '{5, 3, 3, 0, 2, 0},
        '{1, 1, 0, 0, 0, 4},
        '{4, 8, 1, 1, 1, 1},
        '{7, 2, 0, 5, 0, 0},
        '{2, 3, 65535, 0, 0, 0},
        '{1, 8, 0, 2, 0, 1},
        '{3, 4, 2, 0, 0, 3},
        '{6, 1, 0, 3, 3, 0}
    };
    foreach (cases[i]) begin
      p = good_program();
      p.patterns = 16'(cases[i][0]);
      p.intervals = 4'(cases[i][1]);
      for (int s = 0; s < NUM_WSETS; s++) p.run_length[s] = 16'(cases[i][2+s]);
      apb_run(p, PWR_NORMAL, 8'(i % 3 == 1 ? 8'h04 : 8'h00));
    end
  endtask

  task automatic test_lock();
    lb_prog_t p = good_program();
    p.intervals = 4'd4;
    // Mismatch sets the lock, a clean run clears it, aborted runs never do
    apb_run(p, PWR_NORMAL, 8'h04);
    if (!status.lock || !status.fail || status.fail_map != 8'h04) begin
      error($sformatf("mismatch not recorded, status %h src %0d", status, status.source));
    end
    apb_run(p, PWR_KILL, 8'h00);
    if (!status.lock) error("aborted run cleared the lock");
    apb_run(p, PWR_TIMEOUT, 8'h00);
    apb_run(p, PWR_NORMAL, 8'h00);
    if (status.lock || !status.pass) error("clean run did not clear the lock");
    apb_run(p, PWR_KILL, 8'h0F);
    apb_run(p, PWR_NORMAL, 8'h08);
    if (CFG.mfg) begin
      // A compressed run ends with neither PASS nor FAIL and keeps the lock
      p.compressed = 1'b1;
      p.x_mask[0]  = '0;
      apb_run(p, PWR_NORMAL, 8'h00);
      if (!status.done || status.pass || status.fail || !status.lock || status.err != ERR_NONE) begin
        error($sformatf("compressed run status %h", status));
      end
      p.compressed = 1'b0;
      p.x_mask[0]  = CFG.x_source_chains;
    end
    apb_run(p, PWR_NORMAL, 8'h00);
  endtask

  task automatic test_random(input int runs);
    lb_prog_t p;
    bit taken;
    pwr_default = PWR_RANDOM;
    for (int i = 0; i < runs; i++) begin
      wait_idle();
      p = random_program();
      p.timer_prescale = 16'($urandom_range(0, 20));
      p.timer_period = 32'($urandom_range(0, 40));
      p.retry_delay = 24'($urandom_range(0, 30));
      prog = p;
      @(negedge clk);
      prog.period_enable = ($urandom_range(0, 3) == 0);
      corrupt_queue.push_back(($urandom_range(0, 2) == 0) ? 8'($urandom()) : 8'h00);
      case ($urandom_range(
          0, 5
      ))
        0: drive(1, $urandom_range(0, 1) == 1, 0, 0, taken);
        1: ;
        default: drive(0, 1, $urandom_range(0, 1) == 1, $urandom_range(0, 1) == 1, taken);
      endcase
      idle_cycles($urandom_range(0, 40));
      if ($urandom_range(0, 3) == 0) drive(0, 1, 0, 0, taken);
      cov_random_taken += int'(taken);
      if ($urandom_range(0, 19) == 0) begin
        cov_reset_in_run += int'(busy);
        reset_pulse($urandom_range(1, 4));
      end
      // A short timer period would start runs back to back
      prog.period_enable = 1'b0;
      wait_idle(200_000);
      drive(0, 0, $urandom_range(0, 1) == 1, $urandom_range(0, 1) == 1, taken);
      if (taken) error("APB start without a request");
      corrupt_queue.delete();
    end
    pwr_default = PWR_NORMAL;
  endtask

  function automatic void require(string what, int count);
    if (count == 0) error($sformatf("not covered: %s", what));
  endfunction

  initial begin
    int unsigned seed_offset;
    // +seed=N moves every environment to another fixed seed
    if (!$value$plusargs("seed=%d", seed_offset)) seed_offset = 0;
    void'($urandom(SEED + seed_offset));
    finished = 1'b0;
    errors = 0;
    // A falling edge, so that the DUT sees its asynchronous reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    prog = CFG.post;
    apb_start = 1'b0;
    jtag_start = 1'b0;
    clear_done = 1'b0;
    clear_missed = 1'b0;
    run_start = 1'b0;
    prep = 1'b0;
    sig_valid = 1'b0;
    sig_interval = '0;
    sig_value = '0;
    kill = 1'b0;
    granted = 1'b0;
    pwr_end = 1'b0;
    pwr_end_code = END_NORMAL;
    idle_cycles(2);

    test_reset_and_post();
    // The POST program may run its timer from reset
    prog.period_enable = 1'b0;
    wait_idle();
    test_check_codes();
    test_arbitration();
    test_schedules();
    test_lock();
    test_random(RANDOM_RUNS);
    // A reset in the middle of a run, with the POST again where enabled
    mode_queue.push_back(PWR_NORMAL);
    apb_run(good_program(), PWR_NORMAL);
    begin
      bit taken;
      mode_queue.push_back(PWR_NORMAL);
      drive(0, 1, 0, 0, taken);
      if (!taken) error("APB start refused while idle");
      idle_cycles(60);
      cov_reset_in_run += int'(busy);
      mode_queue.delete();
      reset_pulse(2);
      prog.period_enable = 1'b0;
      wait_idle(200_000);
    end

    for (int code = 1; code <= 11; code++) begin
      require($sformatf("error code %0d", code), cov_err[code]);
    end
    if (CFG.mfg) begin
      require("completed compressed run", cov_compressed_done);
      require("compressed run with the lock set", cov_compressed_lock);
    end
    require("clean check", cov_err[0]);
    require("APB start", cov_source[int'(SRC_APB)]);
    require("JTAG start", cov_source[int'(SRC_JTAG)]);
    require("periodic start", cov_source[int'(SRC_TIMER)]);
    if (CFG.post_enable) require("POST start", cov_source[int'(SRC_POST)]);
    if (CFG.post_enable && check_program(CFG, CFG.post) == ERR_NONE) begin
      require("POST retry", cov_post_retry);
    end
    require("normal end", cov_end[int'(END_NORMAL)]);
    require("abort", cov_end[int'(END_ABORT)]);
    require("time-out", cov_end[int'(END_TIMEOUT)]);
    require("missed tick", cov_missed);
    require("APB and timer collision", cov_collision_apb_timer);
    require("JTAG collision", cov_collision_jtag);
    require("refused APB start", cov_refused);
    require("lock cleared by a clean run", cov_lock_cleared);
    require("isolation released before DONE with the lock set", cov_keep_released);
    require("set switch and reseed on one pattern", cov_switch_reseed);
    require("zero run length", cov_zero_run);
    require("final_load held", cov_final_checked);
    require("signature after kill", cov_sig_after_kill);
    require("passing run", cov_pass);
    require("failing run", cov_fail);
    require("DONE cleared", cov_clear_done);
    require("MISSED_TICK cleared", cov_clear_missed);
    require("reset in a run", cov_reset_in_run);
    require("random APB start", cov_random_taken);
    $display("%s: %0d cycles, %0d preps, %0d runs passed, %0d failed, %0d errors", NAME, now,
             cov_preps, cov_pass, cov_fail, errors);
    finished = 1'b1;
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
