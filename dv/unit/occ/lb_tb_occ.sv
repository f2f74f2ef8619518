// Unit testbench of lb_occ: random legal programs against the cycle model
module lb_tb_occ;
  import lb_pkg::*;
  import lb_tb_occ_model_pkg::*;

  localparam int NUM_RUNS = 600;
  localparam int NUM_CORNERS = 11;
  localparam int MAX_REPORTS = 20;
  localparam int TAIL_CYCLES = 6;
  localparam int CLOCK_HALF = 5;

  localparam int SPECIAL_DIVS[6] = '{2, 3, 4, 5, 8, 16};
  localparam int SPECIAL_LENS[4] = '{1, 2, 255, 256};

  // DUT ports
  logic                           clk;
  logic                           rst_n;
  logic            [   LEN_W-1:0] shift_len;
  logic            [   DIV_W-1:0] shift_div;
  logic            [WINDOW_W-1:0] window;
  logic            [ PULSE_W-1:0] core_pulses;
  logic            [ PULSE_W-1:0] half_pulses;
  logic            [  DEAD_W-1:0] stagger;
  logic            [  DEAD_W-1:0] se_lead;
  logic            [  DEAD_W-1:0] se_trail;
  logic            [  DEAD_W-1:0] se_settle;
  logic            [  DEAD_W-1:0] so_release_lead;
  logic                           compressed;
  logic                           run_start;
  logic                           kill;
  logic                           final_load;
  logic                           half_phase;
  occ_out_t                       got;

  // Bookkeeping
  lb_tb_occ_model                 model;
  longint unsigned                rng_state;
  int                             seed;
  int                             cycle;
  int                             run_zero;
  int                             errors;
  int                             checked;
  int                             kills;
  int                             resets;
  int                             quick_starts;
  int                             release_cycle;
  int                             late_windows;
  int                             early_windows;
  int                             late_shifts;
  int                             min_windows;
  int                             min_staggers;
  int                             odd_periods;
  int                             compressed_runs;
  int                             compressed_stops;
  int                             div_seen         [17];
  int                             len_seen         [ 4];
  int                             pulses_seen      [ 4] [4];

  lb_occ u_occ (
      .clk             (clk),
      .rst_n           (rst_n),
      .shift_len       (shift_len),
      .shift_div       (shift_div),
      .window          (window),
      .core_pulses     (core_pulses),
      .half_pulses     (half_pulses),
      .stagger         (stagger),
      .se_lead         (se_lead),
      .se_trail        (se_trail),
      .se_settle       (se_settle),
      .so_release_lead (so_release_lead),
      .compressed      (compressed),
      .run_start       (run_start),
      .kill            (kill),
      .final_load      (final_load),
      .half_phase      (half_phase),
      .se_next         (got.se_next),
      .clk_en_core_next(got.clk_en_core_next),
      .clk_en_half_next(got.clk_en_half_next),
      .prep            (got.prep),
      .advance         (got.advance),
      .shift_load      (got.shift_load),
      .so_release      (got.so_release),
      .so_engage       (got.so_engage),
      .unload_done     (got.unload_done),
      .chan_strobe     (got.chan_strobe)
  );

  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = !clk;
  end

  // xorshift64*, so the sequence is the same on every simulator
  function automatic int unsigned random_word();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  function automatic occ_prog_t random_prog(int run);
    occ_prog_t prog;
    int least;
    prog.div = chance(50) ? SPECIAL_DIVS[random_range(0, 5)] : random_range(2, 16);
    if (chance(40)) begin
      prog.len = SPECIAL_LENS[random_range(0, 3)];
    end else if (chance(60)) begin
      prog.len = random_range(1, 16);
    end else begin
      prog.len = random_range(1, 256);
    end
    prog.core_pulses = (run % 16) / 4 + 1;
    prog.half_pulses = run % 4 + 1;
    prog.stagger     = chance(40) ? 4 : random_range(4, 15);
    prog.se_lead     = chance(30) ? 1 : random_range(1, 15);
    prog.so_release  = chance(30) ? prog.se_lead : random_range(1, prog.se_lead);
    prog.se_trail    = chance(30) ? 1 : random_range(1, 15);
    prog.se_settle   = chance(30) ? 1 : random_range(1, 15);
    least            = window_min(prog);
    if (chance(50)) begin
      prog.window = least;
    end else if (chance(30)) begin
      prog.window = least + 1;
    end else begin
      prog.window = random_range(least, 255);
    end
    if (prog.div == 2 && prog.window % 2 == 1) begin
      prog.window = prog.window == 255 ? 254 : prog.window + 1;
    end
    // Compressed mode needs D >= 3
    prog.compressed = chance(35);
    if (prog.compressed && prog.div == 2) prog.div = 3;
    return prog;
  endfunction

  // Corner programs, run first: the shortest periods, the default POST
  // program, the widest window fields, the widest window, an so_gate
  // release in the last shift cycle, and then compressed mode at its shortest
  // period, at the default program and at the longest division.
  function automatic occ_prog_t corner_prog(int index);
    occ_prog_t prog;
    prog = '{
        len: 1,
        div: 2,
        window: 10,
        core_pulses: 1,
        half_pulses: 1,
        stagger: 4,
        se_lead: 1,
        se_trail: 1,
        se_settle: 1,
        so_release: 1,
        compressed: 1'b0
    };
    case (index)
      1: prog.div = 3;
      2: begin
        prog.div    = 4;
        prog.window = 9;
      end
      3: prog.len = 2;
      4, 9:
      prog = '{
          len: 256,
          div: 4,
          window: 24,
          core_pulses: 2,
          half_pulses: 2,
          stagger: 4,
          se_lead: 4,
          se_trail: 4,
          se_settle: 4,
          so_release: 2,
          compressed: index == 9
      };
      5:
      prog = '{
          len: 3,
          div: 16,
          window: 71,
          core_pulses: 4,
          half_pulses: 4,
          stagger: 15,
          se_lead: 15,
          se_trail: 15,
          se_settle: 15,
          so_release: 15,
          compressed: 1'b0
      };
      6: begin
        prog.len    = 7;
        prog.div    = 5;
        prog.window = 255;
      end
      7: begin
        prog.len        = 5;
        prog.div        = 3;
        prog.se_lead    = 6;
        prog.so_release = 6;
        prog.window     = 14;
      end
      8: begin
        prog.div        = 3;
        prog.compressed = 1'b1;
      end
      10: begin
        prog.len        = 2;
        prog.div        = 16;
        prog.compressed = 1'b1;
      end
      default: ;
    endcase
    return prog;
  endfunction

  task automatic drive_prog(occ_prog_t prog);
    shift_len       = LEN_W'(prog.len);
    shift_div       = DIV_W'(prog.div);
    window          = WINDOW_W'(prog.window);
    core_pulses     = PULSE_W'(prog.core_pulses - 1);
    half_pulses     = PULSE_W'(prog.half_pulses - 1);
    stagger         = DEAD_W'(prog.stagger);
    se_lead         = DEAD_W'(prog.se_lead);
    se_trail        = DEAD_W'(prog.se_trail);
    se_settle       = DEAD_W'(prog.se_settle);
    so_release_lead = DEAD_W'(prog.so_release);
    compressed      = prog.compressed;
  endtask

  function automatic string show(occ_out_t value);
    return $sformatf(
        "se %0b core %0b half %0b prep %0b adv %0b load %0b rel %0b eng %0b done %0b strobe %0b",
        value.se_next,
        value.clk_en_core_next,
        value.clk_en_half_next,
        value.prep,
        value.advance,
        value.shift_load,
        value.so_release,
        value.so_engage,
        value.unload_done,
        value.chan_strobe
    );
  endfunction

  // One clock cycle: inputs change in the middle of the cycle, outputs are
  // compared just before the next edge, so kill takes effect in its own cycle.
  task automatic step(bit start, bit kill_now, bit reset_now, bit load_valid, bit load_final,
                      occ_out_t expect_now, string where);
    @(posedge clk);
    #(CLOCK_HALF / 2);
    cycle++;
    half_phase = !half_phase;
    run_start  = start;
    kill       = kill_now;
    if (!rst_n && !reset_now) release_cycle = cycle;
    rst_n = !reset_now;
    final_load = load_valid ? load_final : random_word() % 2 == 1;
    #(CLOCK_HALF / 2);
    checked++;
    if (got !== expect_now) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("MISMATCH %s cycle %0d (run cycle %0d)", where, cycle, cycle - run_zero);
        $display("  expected %s", show(expect_now));
        $display("  got      %s", show(got));
      end
    end
  endtask

  task automatic idle(int cycles, bit kill_pulse);
    for (int i = 0; i < cycles; i++) begin
      step(1'b0, kill_pulse && i == 0, 1'b0, 1'b0, 1'b0, '0, "idle");
    end
  endtask

  task automatic run_one(int run);
    occ_prog_t prog;
    int patterns;
    int kill_at;
    int kill_len;
    int last;
    bit value;
    bit valid;
    bit stop;
    bit by_reset;
    int stop_tail;
    string where;

    prog = run < NUM_CORNERS ? corner_prog(run) : random_prog(run);
    if (!prog_legal(prog)) begin
      $display("ERROR: illegal program drawn in run %0d", run);
      errors++;
    end
    if (run < NUM_CORNERS) begin
      patterns = 3;
    end else if ((prog.len + (prog.compressed ? FILL_PERIODS : 0)) * prog.div > 1024) begin
      patterns = random_range(1, 2);
    end else begin
      patterns = random_range(1, 4);
    end
    model.build(prog, patterns);
    last = model.exit_cycle - 1;

    // Kill or reset at a random cycle, often inside a capture window
    kill_at = last + TAIL_CYCLES + 1;
    kill_len = random_range(1, 6);
    by_reset = chance(30);
    stop_tail = random_range(0, TAIL_CYCLES);
    if (chance(25)) begin
      if (chance(50)) begin
        kill_at = random_range(0, last + 2);
      end else begin
        kill_at = model.load_start(random_range(0, patterns - 1)) + model.shift_cycles +
            random_range(0, prog.window - 1);
      end
    end

    where = {
      $sformatf(
          "run %0d L %0d D %0d W %0d NC %0d NH %0d ",
          run,
          prog.len,
          prog.div,
          prog.window,
          prog.core_pulses,
          prog.half_pulses
      ),
      $sformatf(
          "stagger %0d lead %0d trail %0d settle %0d release %0d C %0b N %0d kill %0d",
          prog.stagger,
          prog.se_lead,
          prog.se_trail,
          prog.se_settle,
          prog.so_release,
          prog.compressed,
          patterns,
          kill_at
      )
    };

    // The program settles while idle, then run_start comes with half_phase low
    drive_prog(prog);
    if (rst_n) begin
      idle(random_range(1, 8), chance(10));
    end
    while (half_phase == 1'b0) begin
      idle(1, 1'b0);
    end
    run_zero = cycle + 2;
    step(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, model.expected(-1), where);
    if (cycle - release_cycle <= 1) quick_starts++;

    for (int t = 0; t <= last + TAIL_CYCLES; t++) begin
      if (t >= kill_at + kill_len + stop_tail) break;
      valid = model.final_valid(t, value);
      stop  = t >= kill_at && t < kill_at + kill_len;
      step(1'b0, stop && !by_reset, stop && by_reset, valid, value,
           t >= kill_at ? occ_out_t'('0) : model.expected(t), where);
    end

    // Coverage
    if (kill_at <= last && by_reset) resets++;
    if (kill_at <= last && !by_reset) kills++;
    late_windows += model.late_windows;
    early_windows += model.early_windows;
    late_shifts += model.late_shifts;
    if (prog.window == window_min(prog)) min_windows++;
    if (prog.stagger == 4) min_staggers++;
    if (model.period % 2 == 1) odd_periods++;
    if (prog.compressed) compressed_runs++;
    if (prog.compressed && kill_at <= last) compressed_stops++;
    div_seen[prog.div]++;
    foreach (SPECIAL_LENS[i]) begin
      if (prog.len == SPECIAL_LENS[i]) len_seen[i]++;
    end
    pulses_seen[prog.core_pulses-1][prog.half_pulses-1]++;
  endtask

  initial begin
    bit covered;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(random_word());
    model            = new();

    errors           = 0;
    checked          = 0;
    cycle            = 0;
    run_zero         = 0;
    kills            = 0;
    resets           = 0;
    quick_starts     = 0;
    release_cycle    = -1;
    late_windows     = 0;
    early_windows    = 0;
    late_shifts      = 0;
    min_windows      = 0;
    min_staggers     = 0;
    odd_periods      = 0;
    compressed_runs  = 0;
    compressed_stops = 0;
    foreach (div_seen[i]) div_seen[i] = 0;
    foreach (len_seen[i]) len_seen[i] = 0;
    foreach (pulses_seen[i, j]) pulses_seen[i][j] = 0;
    rst_n      = 1'b0;
    run_start  = 1'b0;
    kill       = 1'b0;
    final_load = 1'b0;
    half_phase = random_word() % 2 == 1;
    drive_prog(random_prog(0));

    // Outputs are low in reset, and the first run starts right after it
    for (int i = 0; i < 3; i++) begin
      step(1'b0, 1'b0, 1'b1, 1'b0, 1'b0, '0, "reset");
    end

    for (int run = 0; run < NUM_RUNS; run++) begin
      run_one(run);
    end
    idle(8, 1'b0);

    // Every required case must have been seen
    covered = kills > 0 && resets > 0 && quick_starts > 0 && late_windows > 0 && early_windows > 0 && late_shifts > 0 &&
        min_windows > 0 && min_staggers > 0 && odd_periods > 0 && compressed_runs > 0 &&
        compressed_stops > 0;
    foreach (SPECIAL_DIVS[i]) covered &= div_seen[SPECIAL_DIVS[i]] > 0;
    foreach (len_seen[i]) covered &= len_seen[i] > 0;
    foreach (pulses_seen[i, j]) covered &= pulses_seen[i][j] > 0;

    $display("seed %0d: %0d runs, %0d cycles checked, %0d mismatches", seed, NUM_RUNS, checked,
             errors);
    $display("coverage: %0d killed, %0d reset, %0d started at a reset release", kills, resets,
             quick_starts);
    $display("coverage: %0d early and %0d late half starts, %0d late shift edges", early_windows,
             late_windows, late_shifts);
    $display("coverage: %0d at W_min, %0d at minimum stagger, %0d with an odd period", min_windows,
             min_staggers, odd_periods);
    $display("coverage: L = 1, 2, 255, 256 in %0d %0d %0d %0d runs", len_seen[0], len_seen[1],
             len_seen[2], len_seen[3]);
    $display("coverage: %0d compressed runs, %0d of them stopped", compressed_runs,
             compressed_stops);
    if (!covered) begin
      $display("ERROR: a required case was not covered");
    end
    if (errors == 0 && covered) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
