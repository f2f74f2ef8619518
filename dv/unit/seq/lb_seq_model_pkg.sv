// Reference model of the sequencer, cycle by cycle at its ports

// The model reads only some fields of the structs it is given
/* verilator lint_off UNUSEDSIGNAL */
package lb_seq_model_pkg;
  import lb_pkg::*;

  // Inputs of one cycle
  typedef struct {
    bit                  apb_start;
    bit                  jtag_start;
    bit                  clear_done;
    bit                  clear_missed;
    bit                  prep;
    bit                  sig_valid;
    bit [INTERVAL_W-1:0] sig_interval;
    bit [MISR_W-1:0]     sig_value;
    bit                  run_start;
    bit                  kill;
    bit                  pwr_end;
    lb_end_e             pwr_end_code;
    lb_prog_t            prog;
  } seq_in_t;

  // Expected outputs of one cycle
  typedef struct {
    lb_status_t status;
    bit         run_active;
    bit         run_go;
    bit         hold_reset;
    bit         keep_isolation;
    bit         apb_start_ok;
    bit         jtag_start_ok;
  } seq_out_t;

  // One load of a run as the datapath must see it at its prep
  typedef struct {
    bit                  final_load;
    bit                  reseed;
    bit [INTERVAL_W-1:0] interval;
    bit [WSET_W-1:0]     wset;
    bit                  unload_valid;
    bit                  unload_first;
    bit                  unload_last;
    bit [INTERVAL_W-1:0] unload_interval;
    bit [PRPG_W-1:0]     seed;
    bit [HOLD_W-1:0]     hold_seed;
    bit [NUM_CHAINS-1:0] unload_mask;
    bit                  set_switch;
  } load_t;

  typedef enum int {
    PHASE_IDLE,
    PHASE_POST_WAIT,
    PHASE_CHECK,
    PHASE_RUN
  } phase_e;

  // A compressed run needs the manufacturing build
  function automatic bit compressed_mode(lb_cfg_t cfg, lb_prog_t p);
    return cfg.mfg && p.compressed;
  endfunction

  // Program check, straight from the code table
  function automatic lb_err_e check_program(lb_cfg_t cfg, lb_prog_t p);
    int longest = 0;
    int nc = int'(p.core_pulses) + 1;
    int nh = int'(p.half_pulses) + 1;
    int w_min;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(cfg.chain_length[c]) > longest) longest = int'(cfg.chain_length[c]);
    end
    w_min = int'(p.se_lead) + nc + int'(p.stagger) + 2 * nh + int'(p.se_trail)
        + int'(p.se_settle) - 1;
    if (p.shift_div < 2 || p.shift_div > 16) return ERR_SHIFT_DIV;
    if (p.shift_len == 0 || p.shift_len > 256) return ERR_SHIFT_LEN;
    if (int'(p.shift_len) < longest) return ERR_SHORT_SHIFT;
    if (p.patterns == 0 || p.intervals == 0 || p.intervals > 8) return ERR_COUNT;
    if (p.run_length[0] == 0 && p.run_length[1] == 0 && p.run_length[2] == 0
        && p.run_length[3] == 0) begin
      return ERR_SCHEDULE;
    end
    if (p.stagger < 4 || p.se_lead == 0 || p.se_trail == 0 || p.se_settle == 0
        || p.so_release == 0 || p.so_release > p.se_lead || p.rereset == 0
        || p.iso_hold == 0) begin
      return ERR_FIELD;
    end
    if (int'(p.window) < w_min) return ERR_WINDOW;
    if (p.shift_div == 2 && p.window[0]) return ERR_ODD_WINDOW;
    for (int k = 0; k < int'(p.intervals); k++) begin
      if (p.seed[k] == 0 || p.hold_seed[k] == 0) return ERR_ZERO_SEED;
    end
    // Compressed mode checks the compactor mask instead of the X masks
    if (compressed_mode(cfg, p)) begin
      if ((cfg.x_source_chains & ~p.compactor_mask) != 0) return ERR_UNMASKED_X;
    end else begin
      for (int k = 0; k < int'(p.intervals); k++) begin
        if ((cfg.x_source_chains & ~p.x_mask[k]) != 0) return ERR_UNMASKED_X;
      end
    end
    if (p.compressed && (!cfg.mfg || p.shift_div < 3)) return ERR_MODE;
    return ERR_NONE;
  endfunction

  // Every load of a run: N patterns, then the final unload
  function automatic void build_loads(lb_prog_t p, ref load_t loads[$]);
    int n_pat = int'(p.patterns);
    int n = int'(p.intervals) * n_pat;
    int sets[$];
    load_t load;
    loads.delete();
    // Weight sets in run order, RUN0 of set 0 first, zero lengths skipped
    while (sets.size() < n) begin
      for (int s = 0; s < NUM_WSETS; s++) begin
        for (int r = 0; r < int'(p.run_length[s]) && sets.size() < n; r++) sets.push_back(s);
      end
    end
    for (int j = 0; j <= n; j++) begin
      load = '{default: 0};
      load.final_load = (j == n);
      if (j < n) begin
        load.reseed = (j % n_pat == 0);
        load.interval = INTERVAL_W'(j / n_pat);
        load.wset = WSET_W'(sets[j]);
        load.seed = p.seed[j/n_pat];
        load.hold_seed = p.hold_seed[j/n_pat];
        load.set_switch = (j > 0) && (sets[j] != sets[j-1]);
      end
      if (j > 0) begin
        load.unload_valid = 1;
        load.unload_first = ((j - 1) % n_pat == 0);
        load.unload_last = ((j - 1) % n_pat == n_pat - 1);
        load.unload_interval = INTERVAL_W'((j - 1) / n_pat);
        load.unload_mask = p.x_mask[(j-1)/n_pat];
      end
      loads.push_back(load);
    end
  endfunction

  // The class belongs with the package that holds its types
  /* verilator lint_off DECLFILENAME */
  class seq_model;
    /* verilator lint_on DECLFILENAME */
    lb_cfg_t cfg;

    phase_e phase;
    longint cycle;
    longint check_result_at;  // first cycle that shows the check result
    longint post_start_at;  // cycle in which a pending POST starts
    longint timer_origin;  // first cycle of the current PERIOD_EN stretch
    bit timer_on;

    bit done;
    bit pass;
    bit fail;
    bit aborted;
    bit timeout;
    bit lock;
    bit missed;
    bit post_pending;
    lb_src_e source;
    lb_err_e err;
    bit [NUM_INTERVALS-1:0] fail_map;
    bit run_active;
    bit run_go;
    int compares;
    bit killed;

    // Events of the last step, for the coverage counters
    bit ev_accept;
    bit ev_missed;
    bit ev_check_end;
    bit ev_run_end;
    bit ev_post_retry;
    bit ev_lock_cleared;

    function new(lb_cfg_t c);
      cfg = c;
      reset();
    endfunction

    function void reset();
      phase = cfg.post_enable ? PHASE_POST_WAIT : PHASE_IDLE;
      cycle = 0;
      post_start_at = 0;
      check_result_at = 0;
      timer_origin = 0;
      timer_on = 0;
      done = 0;
      pass = 0;
      fail = 0;
      aborted = 0;
      timeout = 0;
      lock = 0;
      missed = 0;
      post_pending = cfg.post_enable;
      source = SRC_POST;
      err = ERR_NONE;
      fail_map = '0;
      run_active = 0;
      run_go = 0;
      compares = 0;
      killed = 0;
    endfunction

    function bit busy();
      return phase != PHASE_IDLE;
    endfunction

    // The timer gives a start every (PRESCALE + 1) x PERIOD cycles of PERIOD_EN
    function bit timer_due(lb_prog_t p);
      longint span;
      longint origin;
      if (!p.period_enable || p.timer_period == 0) return 0;
      origin = timer_on ? timer_origin : cycle;
      span   = (longint'(p.timer_prescale) + 1) * longint'(p.timer_period);
      return (cycle > origin) && ((cycle - origin) % span == 0);
    endfunction

    function seq_out_t outputs(seq_in_t in);
      seq_out_t o;
      bit clean;
      bit mismatch;
      o.status.fail_map = fail_map;
      o.status.err = err;
      o.status.source = source;
      o.status.post_pending = post_pending;
      o.status.missed_tick = missed;
      o.status.lock = lock;
      o.status.timeout = timeout;
      o.status.aborted = aborted;
      o.status.fail = fail;
      o.status.pass = pass;
      o.status.done = done;
      o.status.busy = busy();
      o.run_active = run_active;
      o.run_go = run_go;
      o.hold_reset = post_pending;
      // Isolation may let go once every interval has compared clean
      clean = (phase == PHASE_RUN) && (compares == int'(in.prog.intervals)) && (fail_map == 0)
          && !killed && !in.kill && !compressed_mode(cfg, in.prog);
      // A mismatch holds isolation in its own cycle, ahead of the lock
      mismatch = (phase == PHASE_RUN) && in.sig_valid
          && (in.sig_value != in.prog.golden[in.sig_interval]);
      o.keep_isolation = (lock || mismatch) && !clean;
      o.apb_start_ok = !busy() && !in.jtag_start;
      o.jtag_start_ok = !busy();
      return o;
    endfunction

    function void step(seq_in_t in);
      bit idle = !busy();
      bit tick = timer_due(in.prog);
      bit take_post = (phase == PHASE_POST_WAIT) && (cycle >= post_start_at);
      bit take_jtag = in.jtag_start && idle;
      bit take_apb = in.apb_start && idle && !in.jtag_start;
      bit take_timer = tick && idle && !in.jtag_start && !in.apb_start;
      bit set_done = 0;
      lb_err_e code;

      ev_accept = 0;
      ev_missed = tick && !take_timer;
      ev_check_end = 0;
      ev_run_end = 0;
      ev_post_retry = 0;
      ev_lock_cleared = 0;

      if (ev_missed) missed = 1;
      else if (in.clear_missed) missed = 0;

      if (take_post || take_jtag || take_apb || take_timer) begin
        ev_accept = 1;
        phase = PHASE_CHECK;
        check_result_at = cycle + 1 + longint'(CHECK_CYCLES);
        source = take_post ? SRC_POST : take_jtag ? SRC_JTAG : take_apb ? SRC_APB : SRC_TIMER;
        done = 0;
        pass = 0;
        fail = 0;
        aborted = 0;
        timeout = 0;
        err = ERR_NONE;
        fail_map = '0;
        run_active = 1;
        compares = 0;
        killed = 0;
      end else if (phase == PHASE_CHECK) begin
        if (cycle + 1 == check_result_at) begin
          ev_check_end = 1;
          code = check_program(cfg, in.prog);
          if (code != ERR_NONE) begin
            err = code;
            set_done = 1;
            run_active = 0;
            phase = PHASE_IDLE;
            if (source == SRC_POST) begin
              post_pending = 0;
              lock = 1;
            end
          end else begin
            run_go = 1;
            phase  = PHASE_RUN;
          end
        end
      end else if (phase == PHASE_RUN) begin
        if (in.kill) killed = 1;
        if (in.sig_valid) begin
          compares++;
          if (in.sig_value != in.prog.golden[in.sig_interval]) begin
            fail_map[in.sig_interval] = 1;
            lock = 1;
          end
        end
        if (in.pwr_end) begin
          ev_run_end = 1;
          set_done = 1;
          run_go = 0;
          run_active = 0;
          fail = (fail_map != 0);
          // A compressed run has no signature, so it neither passes nor fails
          pass = (in.pwr_end_code == END_NORMAL) && !killed && (fail_map == 0)
              && (compares == int'(in.prog.intervals)) && !compressed_mode(cfg, in.prog);
          aborted = (in.pwr_end_code == END_ABORT);
          timeout = (in.pwr_end_code == END_TIMEOUT);
          if (pass && lock) begin
            lock = 0;
            ev_lock_cleared = 1;
          end
          if (source == SRC_POST && in.pwr_end_code != END_NORMAL) begin
            ev_post_retry = 1;
            phase = PHASE_POST_WAIT;
            post_start_at = cycle + 1 + longint'(in.prog.retry_delay);
          end else begin
            phase = PHASE_IDLE;
            if (source == SRC_POST) post_pending = 0;
          end
        end
      end

      if (set_done) done = 1;
      else if (in.clear_done && !ev_accept) done = 0;

      if (in.prog.period_enable && !timer_on) timer_origin = cycle;
      timer_on = in.prog.period_enable;
      cycle++;
    endfunction
  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
