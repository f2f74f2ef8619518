// Unit testbench of lb_prpg and lb_hold
module lb_tb_stim;

  import lb_pkg::*;
  import lb_tb_stim_model_pkg::*;

  localparam int unsigned ENTRY_IDLE = T_ENTRY - 3;
  localparam longint unsigned MAX_CYCLES = 4_000_000;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned NUM_CODES = 1 << WCODE_W;
  localparam int unsigned NUM_DENSITIES = 1 << DENSITY_W;
  localparam longint unsigned MIN_CODE_SAMPLES = 100_000;
  localparam longint unsigned MIN_HOLD_SAMPLES = 100_000;
  localparam real WEIGHT_TOLERANCE = 0.02;
  localparam real HOLD_TOLERANCE = 0.025;

  typedef enum int {
    PHASE_IDLE,
    PHASE_ENTRY,
    PHASE_LOAD,
    PHASE_WINDOW,
    PHASE_FINAL
  } phase_e;

  typedef enum int {
    STOP_NONE,
    STOP_KILL_LOAD,
    STOP_KILL_WINDOW,
    STOP_KILL_FINAL,
    STOP_KILL_ENTRY,
    STOP_RESET,
    STOP_ABANDON
  } stop_e;

  typedef struct packed {
    logic        run_start;
    logic        prep;
    logic        advance;
    logic        shift_load;
    logic        so_release;
    logic        so_engage;
    logic        unload_done;
    logic [2:0]  phase;
    logic [31:0] pattern;
    logic [31:0] shift;
  } strobe_t;

  // One run as lb_seq and lb_occ would drive it
  class run_plan;
    string name;
    int unsigned shift_len;
    int unsigned shift_div;
    int unsigned window;
    int unsigned patterns;
    int unsigned intervals;
    int unsigned run_length[NUM_WSETS];
    logic [NUM_INTERVALS-1:0][PRPG_W-1:0] seed;
    logic [NUM_INTERVALS-1:0][HOLD_W-1:0] hold_seed;
    logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane;
    int unsigned density;
    logic [NUM_CHAINS-1:0] hold_enable;
    bit compressed;
    stop_e stop;

    function new(string run_name);
      name        = run_name;
      shift_len   = 6;
      shift_div   = 2;
      window      = 10;
      patterns    = 2;
      intervals   = 2;
      run_length  = '{1, 1, 0, 0};
      density     = 7;
      hold_enable = $urandom;
      compressed  = 1'b0;
      stop        = STOP_NONE;
      for (int k = 0; k < NUM_INTERVALS; k++) begin
        do seed[k] = {$urandom, $urandom}; while (seed[k] == '0);
        do hold_seed[k] = HOLD_W'($urandom); while (hold_seed[k] == '0);
      end
      for (int set = 0; set < NUM_WSETS; set++) begin
        for (int b = 0; b < WCODE_W; b++) weight_plane[set][b] = $urandom;
      end
    endfunction

    // Set s gives chain c the code (c + s) mod 8, so every code is on four chains
    function void spread_codes();
      for (int set = 0; set < NUM_WSETS; set++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int b = 0; b < WCODE_W; b++) begin
            weight_plane[set][b][c] = 1'(((c + set) % NUM_CODES) >> b);
          end
        end
      end
    endfunction
  endclass

  // Clock and DUT
  logic                                                  clk;
  logic                                                  rst_n;
  logic                                                  run_start;
  logic                                                  kill;
  logic                                                  prep;
  lb_pat_t                                               pat;
  logic    [    PRPG_W-1:0]                              seed;
  logic    [    HOLD_W-1:0]                              hold_seed;
  logic                                                  advance;
  logic                                                  shift_load;
  logic                                                  so_release;
  logic                                                  so_engage;
  logic                                                  unload_done;
  logic    [ NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane;
  logic    [ DENSITY_W-1:0]                              density;
  logic    [NUM_CHAINS-1:0]                              hold_enable;
  logic    [NUM_CHAINS-1:0]                              weighted;
  logic                                                  compressed;
  logic    [NUM_CHAINS-1:0]                              decompressed;
  logic    [NUM_CHAINS-1:0]                              cut_si;
  logic                                                  cut_so_gate;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lb_prpg u_prpg (
      .clk         (clk),
      .rst_n       (rst_n),
      .prep        (prep),
      .pat         (pat),
      .seed        (seed),
      .advance     (advance),
      .weight_plane(weight_plane),
      .weighted    (weighted)
  );

  lb_hold u_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_start   (run_start),
      .kill        (kill),
      .prep        (prep),
      .pat         (pat),
      .hold_seed   (hold_seed),
      .advance     (advance),
      .shift_load  (shift_load),
      .so_release  (so_release),
      .so_engage   (so_engage),
      .unload_done (unload_done),
      .density     (density),
      .hold_enable (hold_enable),
      .weighted    (weighted),
      .compressed  (compressed),
      .decompressed(decompressed),
      .cut_si      (cut_si),
      .cut_so_gate (cut_so_gate)
  );

  // Model state
  strobe_t                          schedule                [            $];
  logic            [    PRPG_W-1:0] model_state;
  logic            [    HOLD_W-1:0] model_hold_state;
  logic                             model_final;
  int unsigned                      model_set;
  int unsigned                      previous_set;
  logic            [NUM_CHAINS-1:0] expect_weighted;
  logic            [NUM_CHAINS-1:0] expect_hold;
  logic            [NUM_CHAINS-1:0] expect_si;
  logic                             expect_gate;
  logic            [NUM_CHAINS-1:0] final_weighted;
  logic            [NUM_CHAINS-1:0] final_hold;

  // Results
  int unsigned                      errors;
  longint unsigned                  cycles;
  int unsigned                      si_compares;
  int unsigned                      weighted_compares;
  longint unsigned                  code_samples            [    NUM_CODES];
  longint unsigned                  code_ones               [    NUM_CODES];
  longint unsigned                  hold_samples            [NUM_DENSITIES];
  longint unsigned                  hold_ones               [NUM_DENSITIES];
  int unsigned                      cover_reseed_switch;
  int unsigned                      cover_held_first_shift;
  int unsigned                      cover_held_first_load;
  int unsigned                      cover_partial_enable;
  int unsigned                      cover_final_load;
  int unsigned                      cover_compressed_shifts;
  int unsigned                      cover_compressed_final;
  int unsigned                      cover_stop              [       stop_e];
  int unsigned                      mid_density;
  int unsigned                      checked_densities       [            3];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR at cycle %0d: %s", cycles, message);
  endfunction

  // Schedule of one run, starting with run_start
  function automatic void build_schedule(run_plan run);
    strobe_t idle;
    strobe_t entry;
    strobe_t strobe;
    int unsigned total;
    int unsigned release_at;
    int unsigned engage_at;
    total = run.patterns * run.intervals;
    idle = '0;
    idle.phase = 3'(PHASE_IDLE);
    schedule.delete();

    strobe = idle;
    strobe.run_start = 1'b1;
    schedule.push_back(strobe);
    entry = idle;
    entry.phase = 3'(PHASE_ENTRY);
    repeat (ENTRY_IDLE) schedule.push_back(entry);

    for (int unsigned p = 0; p <= total; p++) begin
      strobe = idle;
      strobe.phase = (p == total) ? 3'(PHASE_FINAL) : 3'(PHASE_LOAD);
      strobe.pattern = p;
      strobe.prep = 1'b1;
      schedule.push_back(strobe);
      strobe.prep = 1'b0;
      for (int unsigned s = 0; s < run.shift_len; s++) begin
        strobe.shift   = s;
        strobe.advance = 1'b1;
        schedule.push_back(strobe);
        strobe.advance = 1'b0;
        strobe.shift_load = 1'b1;
        schedule.push_back(strobe);
        strobe.shift_load = 1'b0;
        repeat (run.shift_div - 2) schedule.push_back(strobe);
      end

      if (p < total) begin
        release_at = $urandom_range(3, 1);
        engage_at  = $urandom_range(run.window - 2, release_at + 2);
        for (int unsigned j = 0; j < run.window - 1; j++) begin
          strobe = idle;
          strobe.phase = 3'(PHASE_WINDOW);
          strobe.pattern = p;
          strobe.so_release = (j == release_at);
          strobe.so_engage = (j == engage_at);
          schedule.push_back(strobe);
        end
      end else begin
        schedule.push_back(strobe);
        strobe.unload_done = 1'b1;
        schedule.push_back(strobe);
      end
    end
    repeat (3) schedule.push_back(idle);
  endfunction

  // Pattern descriptor, or noise outside the prep cycle
  logic final_level = 1'b0;

  task automatic drive(run_plan run, strobe_t strobe);
    int unsigned total;
    int unsigned p;
    total        = run.patterns * run.intervals;
    p            = strobe.pattern;
    run_start    = strobe.run_start;
    prep         = strobe.prep;
    advance      = strobe.advance;
    shift_load   = strobe.shift_load;
    so_release   = strobe.so_release;
    so_engage    = strobe.so_engage;
    unload_done  = strobe.unload_done;
    pat          = lb_pat_t'($urandom);
    // The decompressor output changes freely and only counts at shift_load
    decompressed = $urandom;
    compressed   = run.compressed;
    seed         = {$urandom, $urandom};
    hold_seed    = HOLD_W'($urandom);
    // final_load is a level from the cycle after the final prep to the next start
    if (strobe.run_start) final_level = 1'b0;
    pat.final_load = final_level;
    if (strobe.prep && p == total) final_level = 1'b1;
    if (strobe.prep) begin
      if (p < total) begin
        pat.reseed   = (p % run.patterns == 0);
        pat.interval = INTERVAL_W'(p / run.patterns);
        pat.wset     = WSET_W'(stim_model::weight_set(run.run_length, p));
        seed         = run.seed[p/run.patterns];
        hold_seed    = run.hold_seed[p/run.patterns];
      end else begin
        pat.reseed = 1'b0;
      end
    end
  endtask

  // Expected effect of the strobes at one clock edge
  function automatic void model_edge(run_plan run, strobe_t strobe);
    int unsigned total;
    int unsigned p;
    int unsigned interval;
    int unsigned place;
    logic [NUM_CHAINS-1:0] next_si;
    total = run.patterns * run.intervals;
    p = strobe.pattern;

    if (strobe.run_start) begin
      expect_si   = '0;
      expect_gate = 1'b1;
    end

    if (strobe.prep) begin
      model_final = (p == total);
      if (!model_final) begin
        interval = p / run.patterns;
        place = p % run.patterns;
        model_state = stim_model::prpg_after(run.seed[interval], longint'(place) * run.shift_len);
        model_hold_state =
            stim_model::hold_after(run.hold_seed[interval], longint'(place) * run.shift_len);
        model_set = stim_model::weight_set(run.run_length, p);
        if (p > 0 && place == 0 && model_set != previous_set) cover_reseed_switch++;
        previous_set = model_set;
      end else begin
        cover_final_load++;
      end
    end

    if (strobe.advance && !model_final) begin
      expect_weighted  = stim_model::weighted_bits(model_state, run.weight_plane, model_set);
      expect_hold      = stim_model::held_chains(model_hold_state, run.hold_enable, run.density);
      model_state      = stim_model::prpg_step(model_state);
      model_hold_state = stim_model::hold_step(model_hold_state);
    end

    if (strobe.shift_load) begin
      if (run.compressed) begin
        // Every shift of a compressed run, the final unload too, takes the decompressor
        next_si = decompressed;
        cover_compressed_shifts++;
        if (model_final) cover_compressed_final++;
      end else if (model_final) begin
        next_si = '0;
      end else begin
        next_si = (expect_hold & expect_si) | (~expect_hold & expect_weighted);
        if (strobe.shift == 0) begin
          if (p > 0 && ((expect_hold & (expect_si ^ expect_weighted)) != '0)) begin
            cover_held_first_shift++;
          end
          if (p == 0 && ((expect_hold & expect_weighted) != '0)) cover_held_first_load++;
        end
      end
      expect_si = next_si;
    end

    if (strobe.so_release) expect_gate = 1'b0;
    if (strobe.so_engage) expect_gate = 1'b1;
    if (strobe.unload_done) begin
      expect_si   = '0;
      expect_gate = 1'b0;
    end
  endfunction

  // Compare after the edge
  function automatic void check(run_plan run, strobe_t strobe);
    int unsigned code;
    if (cut_si !== expect_si) begin
      fail($sformatf(
           "%s pattern %0d shift %0d: cut_si %h, expected %h",
           run.name,
           strobe.pattern,
           strobe.shift,
           cut_si,
           expect_si
           ));
    end
    if (cut_so_gate !== expect_gate) begin
      fail($sformatf("%s: cut_so_gate %b, expected %b", run.name, cut_so_gate, expect_gate));
    end
    if (strobe.shift_load) si_compares++;

    // Both LFSRs stand still through the final load to save power
    if (strobe.prep && model_final) begin
      final_weighted = weighted;
      final_hold = u_hold.hold;
    end else if (model_final && strobe.phase == 3'(PHASE_FINAL)) begin
      if (weighted !== final_weighted || u_hold.hold !== final_hold) begin
        fail($sformatf("%s: weighting or hold register moved in the final load", run.name));
      end
    end

    if (strobe.advance && !model_final) begin
      weighted_compares++;
      if (weighted !== expect_weighted) begin
        fail($sformatf(
             "%s pattern %0d shift %0d: weighted %h, expected %h",
             run.name,
             strobe.pattern,
             strobe.shift,
             weighted,
             expect_weighted
             ));
      end
      if (u_hold.hold !== expect_hold) begin
        fail($sformatf(
             "%s pattern %0d shift %0d: hold %h, expected %h",
             run.name,
             strobe.pattern,
             strobe.shift,
             u_hold.hold,
             expect_hold
             ));
      end

      // Statistics from the design
      for (int c = 0; c < NUM_CHAINS; c++) begin
        code = stim_model::chain_code(run.weight_plane, model_set, c);
        code_samples[code]++;
        code_ones[code] += longint'(weighted[c]);
        if (run.hold_enable[c]) begin
          hold_samples[run.density]++;
          hold_ones[run.density] += longint'(u_hold.hold[c]);
        end
      end
    end
  endfunction

  task automatic tick();
    @(posedge clk);
    cycles++;
    if (cycles > MAX_CYCLES) begin
      fail("cycle limit reached");
      $finish;
    end
  endtask

  task automatic idle_cycles(int unsigned count);
    run_start   = 1'b0;
    prep        = 1'b0;
    advance     = 1'b0;
    shift_load  = 1'b0;
    so_release  = 1'b0;
    so_engage   = 1'b0;
    unload_done = 1'b0;
    kill        = 1'b0;
    repeat (count) begin
      tick();
      #1;
      if (cut_si !== expect_si || cut_so_gate !== expect_gate) begin
        fail($sformatf(
             "idle: cut_si %h gate %b, expected %h %b", cut_si, cut_so_gate, expect_si, expect_gate
             ));
      end
    end
  endtask

  // Play one run, stopping it by kill or reset where the run asks
  task automatic play(run_plan run);
    int unsigned stop_at;
    int unsigned candidates[$];
    phase_e stop_phase;
    strobe_t strobe;

    build_schedule(run);
    weight_plane = run.weight_plane;
    density      = DENSITY_W'(run.density);
    hold_enable  = run.hold_enable;
    if (run.density > 0 && run.hold_enable != '0 && run.hold_enable != '1) begin
      cover_partial_enable++;
    end

    stop_at = schedule.size();
    if (run.stop != STOP_NONE) begin
      case (run.stop)
        STOP_KILL_LOAD:   stop_phase = PHASE_LOAD;
        STOP_KILL_WINDOW: stop_phase = PHASE_WINDOW;
        STOP_KILL_FINAL:  stop_phase = PHASE_FINAL;
        STOP_KILL_ENTRY:  stop_phase = PHASE_ENTRY;
        STOP_ABANDON:     stop_phase = PHASE_WINDOW;
        default:          stop_phase = PHASE_LOAD;
      endcase
      foreach (schedule[i]) if (schedule[i].phase == 3'(stop_phase)) candidates.push_back(i);
      stop_at = candidates[$urandom_range(candidates.size()-1)];
      cover_stop[run.stop]++;
    end

    for (int unsigned i = 0; i < stop_at; i++) begin
      strobe = schedule[i];
      drive(run, strobe);
      tick();
      model_edge(run, strobe);
      #1;
      check(run, strobe);
    end

    if (run.stop == STOP_RESET) begin
      // Reset in mid-cycle, outputs must clear at once
      idle_cycles(0);
      #2;
      rst_n = 1'b0;
      #1;
      expect_si   = '0;
      expect_gate = 1'b0;
      if (cut_si !== '0 || cut_so_gate !== 1'b0) begin
        fail($sformatf("%s: reset did not clear cut_si %h gate %b", run.name, cut_si, cut_so_gate));
      end
      repeat (2) tick();
      #1;
      rst_n = 1'b1;
    end else if (run.stop == STOP_ABANDON) begin
      // The strobes stop with no exit, so only run_start can clear si for the next run
      idle_cycles($urandom_range(5, 1));
    end else if (run.stop != STOP_NONE) begin
      // Kill is a level, and no strobe follows it until the next run
      idle_cycles(0);
      kill = 1'b1;
      expect_si = '0;
      expect_gate = 1'b0;
      repeat ($urandom_range(
          4, 1
      )) begin
        tick();
        #1;
        if (cut_si !== '0 || cut_so_gate !== 1'b0) begin
          fail($sformatf("%s: kill did not clear cut_si %h gate %b", run.name, cut_si, cut_so_gate
               ));
        end
      end
      idle_cycles($urandom_range(3, 1));
    end
  endtask

  // Runs
  run_plan runs[$];

  function automatic void add_programs();
    run_plan run;

    // Set switch on a reseed pattern: sets 0 0 0 2 2 | 0 0 0 2 2 with reseeds at 0, 3, 6
    run = new("switch_on_reseed");
    run.shift_len  = 5;
    run.patterns   = 3;
    run.intervals  = 4;
    run.run_length = '{3, 0, 2, 0};
    run.density    = 7;
    runs.push_back(run);

    run = new("density_zero");
    run.shift_len  = 8;
    run.shift_div  = 3;
    run.patterns   = 2;
    run.intervals  = 3;
    run.run_length = '{1, 2, 0, 1};
    run.density    = 0;
    run.hold_enable = '1;
    runs.push_back(run);

    run = new("density_max_all_chains");
    run.shift_len  = 7;
    run.shift_div  = 4;
    run.patterns   = 3;
    run.intervals  = 2;
    run.run_length = '{0, 1, 1, 0};
    run.density    = 15;
    run.hold_enable = '1;
    runs.push_back(run);

    run = new("density_max_some_chains");
    run.shift_len  = 3;
    run.shift_div  = 16;
    run.patterns   = 4;
    run.intervals  = 2;
    run.run_length = '{2, 2, 2, 2};
    run.density    = 15;
    run.hold_enable = 32'h0F0F_33CC;
    runs.push_back(run);

    run = new("single_cell");
    run.shift_len  = 1;
    run.patterns   = 5;
    run.intervals  = 8;
    run.run_length = '{0, 0, 0, 3};
    run.density    = 9;
    runs.push_back(run);

    run = new("kill_in_load");
    run.shift_len = 9;
    run.shift_div = 5;
    run.stop = STOP_KILL_LOAD;
    runs.push_back(run);

    run = new("after_kill");
    runs.push_back(run);

    run = new("kill_in_window");
    run.stop = STOP_KILL_WINDOW;
    runs.push_back(run);

    run = new("kill_in_final");
    run.shift_len = 12;
    run.stop = STOP_KILL_FINAL;
    runs.push_back(run);

    run = new("kill_in_entry");
    run.stop = STOP_KILL_ENTRY;
    runs.push_back(run);

    run = new("reset_in_run");
    run.shift_len = 10;
    run.stop = STOP_RESET;
    runs.push_back(run);

    run = new("after_reset");
    run.density = 15;
    runs.push_back(run);

    // Compressed runs, and weighted runs right after them
    run = new("compressed");
    run.shift_len  = 7;
    run.shift_div  = 3;
    run.patterns   = 3;
    run.intervals  = 2;
    run.density    = 15;
    run.hold_enable = '1;
    run.compressed = 1'b1;
    runs.push_back(run);

    run = new("after_compressed");
    run.density = 15;
    runs.push_back(run);

    run            = new("compressed_kill_in_final");
    run.shift_len  = 9;
    run.shift_div  = 4;
    run.compressed = 1'b1;
    run.stop       = STOP_KILL_FINAL;
    runs.push_back(run);

    run = new("compressed_single_cell");
    run.shift_len = 1;
    run.shift_div = 16;
    run.compressed = 1'b1;
    runs.push_back(run);

    run = new("abandoned");
    run.stop = STOP_ABANDON;
    runs.push_back(run);

    run = new("after_abandon");
    run.density = 15;
    run.hold_enable = '1;
    runs.push_back(run);

    // Long runs for the weight and hold frequencies
    mid_density = $urandom_range(12, 4);
    for (int d = 0; d < 3; d++) begin
      run = new($sformatf("statistics_%0d", d));
      run.shift_len  = 256;
      run.patterns   = 8;
      run.intervals  = 5;
      run.run_length = '{3, 1, 2, 2};
      run.density    = (d == 0) ? 0 : (d == 1) ? 15 : mid_density;
      run.hold_enable = '1;
      run.spread_codes();
      runs.push_back(run);
    end

    // Random runs
    for (int r = 0; r < 12; r++) begin
      run           = new($sformatf("random_%0d", r));
      run.shift_len = $urandom_range(20, 1);
      run.shift_div = $urandom_range(16, 2);
      run.window    = $urandom_range(20, 9);
      run.patterns  = $urandom_range(4, 1);
      run.intervals = $urandom_range(NUM_INTERVALS, 1);
      do begin
        foreach (run.run_length[set]) run.run_length[set] = $urandom_range(3, 0);
      end while (run.run_length.sum() == 0);
      run.density = $urandom_range(NUM_DENSITIES - 1, 0);
      run.stop    = ($urandom_range(3, 0) == 0) ? stop_e'($urandom_range(6, 1)) : STOP_NONE;
      run.compressed = ($urandom_range(2, 0) == 0);
      runs.push_back(run);
    end
  endfunction

  function automatic bit frequency_ok(string what, longint unsigned ones, longint unsigned samples,
                                      real expected, real tolerance, longint unsigned minimum);
    real observed;
    if (samples < minimum) begin
      $display("ERROR: %s has %0d samples, fewer than %0d", what, samples, minimum);
      return 0;
    end
    observed = real'(ones) / real'(samples);
    $display("  %-22s %8.5f expected %8.5f over %0d samples", what, observed, expected, samples);
    if (observed < expected - tolerance || observed > expected + tolerance) begin
      $display("ERROR: %s is off by more than %0.3f", what, tolerance);
      return 0;
    end
    return 1;
  endfunction

  // Verdict last, after the simulator's own finish message
  bit completed = 1'b0;

  final begin
    if (completed && errors == 0) $display("PASS");
    else $display("FAIL");
  end

  // Main
  initial begin
    int unsigned random_seed;
    real code_weight[NUM_CODES];

    if (!$value$plusargs("seed=%d", random_seed)) random_seed = 1;
    void'($urandom(random_seed));
    $display("lb_tb_stim seed %0d", random_seed);

    errors = 0;
    cycles = 0;
    expect_si = '0;
    expect_gate = 1'b0;
    model_final = 1'b0;
    previous_set = 0;
    kill = 1'b0;
    rst_n = 1'b0;
    idle_cycles(0);
    pat = '0;
    compressed = 1'b0;
    decompressed = '0;
    seed = '0;
    hold_seed = '0;
    weight_plane = '0;
    density = '0;
    hold_enable = '0;
    repeat (3) tick();
    #1;
    rst_n = 1'b1;
    idle_cycles(2);

    add_programs();
    checked_densities = '{0, mid_density, NUM_DENSITIES - 1};
    foreach (runs[i]) begin
      play(runs[i]);
      idle_cycles($urandom_range(4, 0));
    end

    // Coverage
    $display("si compares %0d, weighted and hold compares %0d, cycles %0d", si_compares,
             weighted_compares, cycles);
    $display("covers: reseed with set switch %0d, held first shift %0d, held first load %0d,",
             cover_reseed_switch, cover_held_first_shift, cover_held_first_load);
    $display("        partial enable %0d, final loads %0d", cover_partial_enable, cover_final_load);
    $display("        compressed shifts %0d, of them in the final unload %0d",
             cover_compressed_shifts, cover_compressed_final);
    if (cover_compressed_shifts == 0) fail("no compressed shift");
    if (cover_compressed_final == 0) fail("no compressed shift in the final unload");
    if (cover_reseed_switch == 0) fail("no set switch on a reseed pattern");
    if (cover_held_first_shift == 0) fail("no held first shift against the previous load");
    if (cover_held_first_load == 0) fail("no held first shift of a run");
    if (cover_partial_enable == 0) fail("no run with some chains enabled for holding");
    if (cover_final_load == 0) fail("no final load");
    for (int stop = STOP_KILL_LOAD; stop <= STOP_ABANDON; stop++) begin
      if (!cover_stop.exists(stop_e'(stop))) fail($sformatf("stop %0d not covered", stop));
    end

    // Frequencies
    code_weight = '{0.125, 0.25, 0.5, 0.75, 0.875, 0.5, 0.5, 0.5};
    $display("ones per weight code:");
    for (int code = 0; code < NUM_CODES; code++) begin
      if (!frequency_ok(
              $sformatf(
                  "code %0d", code
              ),
              code_ones[code],
              code_samples[code],
              code_weight[code],
              WEIGHT_TOLERANCE,
              MIN_CODE_SAMPLES
          )) begin
        fail("weight frequency");
      end
    end
    $display("held chains per density:");
    foreach (checked_densities[i]) begin
      if (!frequency_ok(
              $sformatf(
                  "density %0d", checked_densities[i]
              ),
              hold_ones[checked_densities[i]],
              hold_samples[checked_densities[i]],
              real'(checked_densities[i]) / NUM_DENSITIES,
              HOLD_TOLERANCE,
              MIN_HOLD_SAMPLES
          )) begin
        fail("hold frequency");
      end
    end
    if (hold_ones[0] != 0) fail("density 0 held a chain");

    $display("%0d errors", errors);
    completed = 1'b1;
    $finish;
  end

endmodule
