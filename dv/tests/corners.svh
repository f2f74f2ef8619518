// Corner cases: set switches on reseed patterns, unequal chains, hold extremes, unmasked X

  // Fraction of ones that each pattern load shifted in, from the observed si
  task automatic watch_weights(lb_prog_t prog, ref real ones[$]);
    longint unsigned cycle0;
    longint unsigned start;
    longint unsigned period;
    longint unsigned count;
    period = longint'(prog.shift_len) * prog.shift_div + prog.window;
    ones.delete();
    @(negedge clk iff cut_req.test_mode);
    cycle0 = edge_count;
    for (int p = 0; p < int'(prog.patterns) * int'(prog.intervals); p++) begin
      count = 0;
      for (int s = 0; s < int'(prog.shift_len); s++) begin
        start = cycle0 + T_ENTRY + longint'(p) * period + longint'(s) * prog.shift_div;
        while (edge_count < start) begin
          @(negedge clk);
          if (!cut_req.test_mode) return;
        end
        count += $countones(cut_req.si);
      end
      ones.push_back(real'(count) / real'(int'(prog.shift_len) * NUM_CHAINS));
    end
  endtask

  // One weight code for every chain of a set
  function automatic void set_weights(ref lb_prog_t prog, input int set, input int code);
    logic [WCODE_W-1:0] value;
    value = WCODE_W'(code);
    for (int b = 0; b < WCODE_W; b++) prog.weight_plane[set][b] = {NUM_CHAINS{value[b]}};
  endfunction

  function automatic real code_weight(int code);
    case (code)
      0: return 0.125;
      1: return 0.25;
      3: return 0.75;
      4: return 0.875;
      default: return 0.5;
    endcase
  endfunction

  // Weight set of every pattern, counted by hand from the run lengths
  function automatic void schedule_sets(lb_prog_t prog, ref int sets[$]);
    int set;
    int left;
    sets.delete();
    set = 0;
    while (prog.run_length[set] == 0) set++;
    left = int'(prog.run_length[set]);
    for (int p = 0; p < int'(prog.patterns) * int'(prog.intervals); p++) begin
      sets.push_back(set);
      left--;
      while (left == 0) begin
        set = (set + 1) % NUM_WSETS;
        left = int'(prog.run_length[set]);
      end
    end
  endfunction

  // Run a program with one code per set and check the ones density of every load
  task automatic run_weighted(lb_prog_t prog, int codes[NUM_WSETS]);
    real ones[$];
    int sets[$];
    real expected;
    for (int s = 0; s < NUM_WSETS; s++) set_weights(prog, s, codes[s]);
    schedule_sets(prog, sets);
    $display("%0d: %s, codes %0d/%0d/%0d/%0d", edge_count, describe(prog), codes[0], codes[1],
             codes[2], codes[3]);
    fork
      watch_weights(prog, ones);
      run_program(prog);
    join
    sb.check(ones.size() == sets.size(), edge_count, "weight monitor missed loads");

    // A held chain carries bits over from the set before, so the density is checked only
    // without holding
    if (prog.hold_density != 0 && prog.hold_enable != '0) ones.delete();
    foreach (ones[p]) begin
      expected = code_weight(codes[sets[p]]);
      $display("  pattern %0d: set %0d, ones %.3f, weight %.3f%s", p, sets[p], ones[p], expected,
               (p % int'(prog.patterns) == 0) ? ", reseed" : "");
      sb.check(ones[p] > expected - 0.04 && ones[p] < expected + 0.04, edge_count,
               $sformatf("pattern %0d: ones density %.3f, weight %.3f", p, ones[p], expected));
    end

    // The same program again with the model's signatures passes
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
    run_program(prog);
    sb.check(sb.result.pass, edge_count, "run with the model's signatures did not pass");
  endtask

  // A refused start that must leave every output alone and produce no signature
  task automatic start_unmasked(lb_prog_t prog);
    cut_req_t idle;
    bit iso_before;
    bit moved;
    bit finished;
    idle = cut_req;
    iso_before = iso_active;
    moved = 1'b0;
    finished = 1'b0;
    fork
      begin
        start_refused(prog, ERR_UNMASKED_X);
        finished = 1'b1;
      end
      while (!finished) begin
        @(negedge clk);
        if (cut_req != idle || iso_active != iso_before || dut.u_core.sig_valid || pmu_req) begin
          moved = 1'b1;
        end
      end
    join
    sb.check(!moved, edge_count, "an output moved or a signature came for an unmasked X");
  endtask

  task automatic corners();
    lb_prog_t prog;
    lb_prog_t base;
    int codes[NUM_WSETS];
    int unsigned refusals;
    watchdog_limit = 4_000_000;
    sb.check(!CFG.post_enable, 0, "corners needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    base = random_program(2, 2);
    base.shift_len = 9'd256;
    base.shift_div = 5'd3;
    base.window = WINDOW_W'(window_min(base) + 1);
    base.hold_density = 4'd0;

    // Set switches on every reseed pattern, with set 2 skipped
    prog = base;
    prog.patterns = 16'd2;
    prog.intervals = 4'd4;
    prog.run_length = {16'd2, 16'd0, 16'd2, 16'd2};
    codes = '{0, 4, 2, 3};
    run_weighted(prog, codes);

    // A reserved code weighs 1/2, the run starts with set 1 because RUN0 is zero, and the
    // sets switch on the reseeds of intervals 1 and 2
    prog.patterns = 16'd3;
    prog.intervals = 4'd3;
    prog.run_length = {16'd3, 16'd0, 16'd3, 16'd0};
    codes = '{4, 6, 3, 0};
    run_weighted(prog, codes);

    // Switches between reseeds and on one, at both hold extremes
    prog.patterns = 16'd3;
    prog.intervals = 4'd2;
    prog.run_length = {16'd0, 16'd0, 16'd1, 16'd2};
    prog.hold_enable = '1;
    prog.hold_density = 4'd0;
    codes = '{0, 4, 1, 3};
    run_weighted(prog, codes);
    prog.hold_density = 4'd15;
    run_weighted(prog, codes);

    // Unequal chains: every chain unmasked but the X sources, with holding at 15
    prog = base;
    prog.patterns = 16'd4;
    prog.intervals = 4'd2;
    prog.hold_density = 4'd15;
    prog.hold_enable = '1;
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = CFG.x_source_chains;
    $display("%0d: unequal chains: %s", edge_count, describe(prog));
    run_program(prog);
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
    run_program(prog);
    sb.check(sb.result.pass, edge_count, "unequal chains: the repeated run did not pass");

    // Each X source unmasked in the first and in the last interval is refused
    refusals = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!CFG.x_source_chains[c]) continue;
      for (int last = 0; last < 2; last++) begin
        prog = base;
        prog.intervals = 4'($urandom_range(2, 8));
        for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = CFG.x_source_chains;
        prog.x_mask[last ? int'(prog.intervals) - 1 : 0][c] = 1'b0;
        $display("%0d: chain %0d unmasked in interval %0d of %0d", edge_count, c,
                 last ? int'(prog.intervals) - 1 : 0, prog.intervals);
        start_unmasked(prog);
        refusals++;
      end
    end
    sb.check(refusals != 0, edge_count, "the configuration has no X source chain");

    // Masks of the intervals beyond I do not matter
    prog = base;
    prog.intervals = 4'd3;
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = k < 3 ? CFG.x_source_chains : '0;
    $display("%0d: X sources unmasked only beyond the last interval", edge_count);
    run_program(prog);
    sb.check(sb.result.done && !sb.result.aborted, edge_count, "run refused");
    sb.check(u_timing.windows != 0, edge_count, "the timing checks saw no capture window");
  endtask
