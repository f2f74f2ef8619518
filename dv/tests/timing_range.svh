// Shift divides, shift lengths, dead cycles and pulse counts across their range

  // Longest declared chain of this build
  function automatic int unsigned longest_chain();
    int unsigned longest;
    longest = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(CFG.chain_length[c]) > longest) longest = int'(CFG.chain_length[c]);
    end
    return longest;
  endfunction

  // A legal program with the given timing, at the minimum stagger and window
  function automatic lb_prog_t timing_program(int unsigned divide, int unsigned length,
                                              int unsigned core_pulses, int unsigned half_pulses,
                                              int unsigned dead);
    lb_prog_t prog;
    prog = random_program(2, 2);
    prog.shift_div = DIV_W'(divide);
    prog.shift_len = LEN_W'(length);
    prog.core_pulses = PULSE_W'(core_pulses - 1);
    prog.half_pulses = PULSE_W'(half_pulses - 1);
    prog.stagger = DEAD_W'(MIN_STAGGER);
    prog.se_lead = dead[0] ? 4'd15 : 4'd1;
    prog.se_trail = dead[1] ? 4'd15 : 4'd1;
    prog.se_settle = dead[2] ? 4'd15 : 4'd1;
    prog.so_release = (dead[0] && dead[1]) ? prog.se_lead : 4'd1;
    prog.window = WINDOW_W'(window_min(prog));
    if (divide == 2 && prog.window[0]) prog.window = prog.window + 1;
    return prog;
  endfunction

  task automatic timing_range();
    int unsigned divides[6] = '{2, 3, 4, 5, 8, 16};
    int unsigned lengths[4] = '{1, 2, 255, 256};
    int unsigned first_length;
    lb_prog_t prog;
    lb_prog_t refused;
    int unsigned index;
    int unsigned runs;
    int unsigned refusals;
    int unsigned odd_periods;
    watchdog_limit = 12_000_000;
    sb.check(!CFG.post_enable, 0, "timing_range needs a build without POST");
    first_length = longest_chain() <= 1 ? 0 : 3;
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    runs = 0;
    refusals = 0;
    odd_periods = 0;

    // Every pulse count pair with every dead-cycle corner, the divides and lengths in turn so
    // that each divide meets each length
    for (int unsigned pulses = 0; pulses < 16; pulses++) begin
      for (int unsigned dead = 0; dead < 8; dead++) begin
        index = pulses * 8 + dead;
        prog = timing_program(divides[index%6],
                              lengths[first_length+(index/6)%(4-first_length)],
                              pulses % 4 + 1, pulses / 4 + 1, dead);
        prog.patterns = PATTERN_W'(index % 2 + 2);
        prog.intervals = 4'(index % 3 + 1);
        if ((int'(prog.shift_len) * int'(prog.shift_div) + int'(prog.window)) % 2 == 1) begin
          odd_periods++;
        end
        $display("%0d: timing %0d: %s", edge_count, index, describe(prog));

        // One cycle short of the minimum window, and an odd window at divide 2
        refused = prog;
        refused.window = WINDOW_W'(window_min(prog) - 1);
        start_refused(refused, ERR_WINDOW);
        refusals++;
        if (prog.shift_div == 2) begin
          refused.window = WINDOW_W'(window_min(prog) | 1);
          start_refused(refused, ERR_ODD_WINDOW);
          refusals++;
        end

        run_program(prog);
        runs++;
      end
    end

    $display("%0d runs, %0d refusals, %0d odd pattern periods, %0d windows, %0d shift periods",
             runs, refusals, odd_periods, u_timing.windows, u_timing.shift_periods);
    $display("loads starting with half_phase high: %0d, low: %0d", u_timing.loads_on_high_phase,
             u_timing.loads_on_low_phase);
    sb.check(u_timing.loads_on_low_phase != 0 && u_timing.loads_on_high_phase != 0, edge_count,
             "loads did not start on both half-rate phases");
    sb.check(sb.runs == runs, edge_count, $sformatf("%0d runs seen by the scoreboard", sb.runs));
  endtask
