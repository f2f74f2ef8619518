// Shift holding at density 0 and 15, per-chain enables, load boundaries and the abort restart

  // Totals of the hold monitor over every run it watched
  longint unsigned hold_shifts;
  longint unsigned hold_held;
  longint unsigned hold_repeats;
  longint unsigned hold_load_boundaries;
  longint unsigned hold_entry_chains;
  int unsigned     hold_errors;

  // Watch the run about to start: every shift of every pattern load, with the scan-in bit of a
  // held chain taken from the bit observed on the previous shift, not from the model
  task automatic watch_holds(lb_prog_t prog);
    lb_tb_stim stim;
    chains_t previous;
    chains_t held;
    chains_t weighted;
    chains_t expected;
    longint unsigned cycle0;
    longint unsigned start;
    longint unsigned period;
    int unsigned loads;
    stim = new(prog);
    period = longint'(prog.shift_len) * prog.shift_div + prog.window;
    loads = int'(prog.patterns) * int'(prog.intervals);
    @(negedge clk iff cut_req.test_mode);
    cycle0 = edge_count;
    previous = '0;
    for (int p = 0; p < int'(loads); p++) begin
      for (int s = 0; s < int'(prog.shift_len); s++) begin
        start = cycle0 + T_ENTRY + longint'(p) * period + longint'(s) * prog.shift_div;
        while (edge_count < start) begin
          @(negedge clk);
          if (!cut_req.test_mode) return;
        end
        if (s == 0) stim.start_pattern(p);
        held = stim.held_chains();
        weighted = stim.weighted_bits();
        void'(stim.shift());
        expected = (held & previous) | (~held & weighted);
        hold_shifts++;
        hold_held += $countones(held);
        hold_repeats += $countones(~(cut_req.si ^ previous) & prog.hold_enable);
        if (cut_req.si != expected) begin
          hold_errors++;
          sb.error(edge_count, $sformatf(
                   "pattern %0d shift %0d: si %h, expected %h (held %h, previous %h)", p, s,
                   cut_req.si, expected, held, previous));
        end
        if ((cut_req.si & ~prog.hold_enable) != (weighted & ~prog.hold_enable)) begin
          hold_errors++;
          sb.error(edge_count, $sformatf(
                   "pattern %0d shift %0d: a chain without hold enable did not get its weighted bit",
                   p, s));
        end
        if (prog.hold_density == 0 && cut_req.si != weighted) begin
          hold_errors++;
          sb.error(edge_count, $sformatf("pattern %0d shift %0d: si %h at density 0, weighted %h",
                                         p, s, cut_req.si, weighted));
        end
        if (s == 0 && p == 0) begin
          hold_entry_chains += $countones(held);
          if ((cut_req.si & held) != '0) begin
            hold_errors++;
            sb.error(edge_count, $sformatf(
                     "first shift of the run: held chains %h got %h, not zero", held, cut_req.si));
          end
        end
        if (s == 0 && p != 0) hold_load_boundaries += $countones(held);
        previous = cut_req.si;
      end
    end
  endtask

  task automatic run_watched(lb_prog_t prog);
    $display("%0d: %s, hold enable %h", edge_count, describe(prog), prog.hold_enable);
    fork
      watch_holds(prog);
      run_program(prog);
    join
  endtask

  // The default shift and window, small counts, and the given holding
  function automatic lb_prog_t hold_program(int unsigned density, logic [NUM_CHAINS-1:0] enable);
    lb_prog_t prog;
    prog = random_program(2, 2);
    prog.shift_len = 9'd256;
    prog.shift_div = 5'd4;
    prog.core_pulses = 2'd1;
    prog.half_pulses = 2'd1;
    prog.stagger = 4'd4;
    prog.se_lead = 4'd4;
    prog.so_release = 4'd2;
    prog.se_trail = 4'd4;
    prog.se_settle = 4'd4;
    prog.window = 8'd24;
    prog.patterns = 16'd3;
    prog.intervals = 4'd2;
    prog.hold_density = DENSITY_W'(density);
    prog.hold_enable = enable;
    return prog;
  endfunction

  task automatic hold_range();
    lb_prog_t prog;
    longint unsigned shifts;
    longint unsigned held;
    longint unsigned repeats;
    longint unsigned target;
    logic [7:0] releases[5] = '{8'h11, 8'h81, 8'h88, 8'hF1, 8'hFF};
    watchdog_limit = 4_000_000;
    sb.check(!CFG.post_enable, 0, "hold_range needs the build without POST");
    hold_shifts = 0;
    hold_held = 0;
    hold_repeats = 0;
    hold_load_boundaries = 0;
    hold_entry_chains = 0;
    hold_errors = 0;
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // Density 0 with every chain enabled: no chain is ever held
    for (int n = 0; n < 2; n++) begin
      prog = hold_program(0, '1);
      run_watched(prog);
    end
    sb.check(hold_held == 0, edge_count, $sformatf("%0d chains held at density 0", hold_held));
    $display("density 0: %0d shifts, repeat rate %.3f", hold_shifts,
             real'(hold_repeats) / real'(hold_shifts * NUM_CHAINS));

    // Density 15 with every chain enabled, then with half of them
    shifts = hold_shifts;
    held = hold_held;
    repeats = hold_repeats;
    prog = hold_program(15, '1);
    run_watched(prog);
    $display("density 15: held fraction %.3f, repeat rate %.3f",
             real'(hold_held - held) / real'((hold_shifts - shifts) * NUM_CHAINS),
             real'(hold_repeats - repeats) / real'((hold_shifts - shifts) * NUM_CHAINS));
    sb.check(real'(hold_held - held) / real'((hold_shifts - shifts) * NUM_CHAINS) > 0.9,
             edge_count, "density 15 held fewer than 90% of the chain shifts");
    for (int n = 0; n < 3; n++) begin
      prog = hold_program(15, $urandom());
      run_watched(prog);
    end
    prog = hold_program(15, 32'h8000_0001);
    run_watched(prog);
    for (int n = 0; n < 4; n++) begin
      prog = hold_program($urandom_range(1, 14), $urandom() | $urandom());
      run_watched(prog);
    end

    // Abort in the middle of the second load, then a held first load must start from zero
    prog = hold_program(15, '1);
    target = T_ENTRY + longint'(prog.shift_len) * prog.shift_div + prog.window +
             longint'($urandom_range(20, 200)) * prog.shift_div;
    u_pmu.abort_request = 1'b1;
    u_pmu.abort_after = target;
    $display("%0d: abort %0d cycles after the grant: %s", edge_count, target, describe(prog));
    write_program(prog);
    start_apb();
    wait_run();
    u_pmu.abort_request = 1'b0;
    sb.check(sb.result.aborted, edge_count, "run not aborted");
    apb_read_check(ADDR_STATUS, 32'hFFFF_FFF7);
    wait_cycles(40);
    held = hold_entry_chains;
    prog = hold_program(15, '1);
    run_watched(prog);
    sb.check(hold_entry_chains - held > 16, edge_count,
             $sformatf("only %0d chains held on the first shift after the abort",
                       hold_entry_chains - held));

    // Scan-output release from one cycle to the whole scan enable lead (lead and release in
    // the two nibbles)
    foreach (releases[i]) begin
      prog = hold_program($urandom_range(0, 15), '1);
      prog.se_lead = DEAD_W'(releases[i][7:4]);
      prog.so_release = DEAD_W'(releases[i][3:0]);
      prog.window = WINDOW_W'(window_min(prog));
      run_watched(prog);
    end

    $display("%0d shifts watched, %0d held chain shifts, %0d held at a load boundary",
             hold_shifts, hold_held, hold_load_boundaries);
    $display("%0d chains held at the first shift of a run, %0d windows", hold_entry_chains,
             u_timing.windows);
    sb.check(hold_load_boundaries != 0 && hold_entry_chains != 0, edge_count,
             "no held chain at a load boundary or at the first shift");
    sb.check(hold_shifts != 0 && hold_errors == 0, edge_count,
             "hold monitor saw no shifts, or errors");
    sb.check(u_timing.windows != 0, edge_count, "the timing checks saw no capture window");
  endtask
