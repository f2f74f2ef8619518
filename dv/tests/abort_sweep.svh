// Aborts swept over every cycle of capture windows in both half-rate phases, and over shift
// and entry cycles, as pulses and held until the request falls, at sub-cycle offsets

  localparam int unsigned SWEEP_OFFSETS = 8;

  int unsigned sweep_latency[8];
  int unsigned sweep_runs;

  // Abort of one run. rel_edge counts from cycle 0 and is the first rising edge that sees the
  // abort pin high; pulse is its length in cycles, or 0 to hold it until the request falls.
  task automatic sweep_one(lb_prog_t prog, longint unsigned rel_edge, realtime offset,
                           int unsigned pulse);
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned first_edge;
    longint unsigned drop_cycle;
    longint unsigned fall_edge;
    longint unsigned now;
    longint kill;
    longint request_fall;
    longint cut_release;
    longint iso_release;
    longint done;
    bit safe;

    start_apb();
    grant_request($urandom_range(1, 30), request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    first_edge = cycle0 + rel_edge;
    drive_pin(first_edge - 1, offset, 1'b0, 1'b1);

    // A pulse that rose after the falling edge gets one more edge, so it lasts pulse periods
    if (pulse != 0) begin
      drop_cycle = first_edge - 1 + pulse + (offset >= 1.0ns ? 1 : 0);
      drive_pin(drop_cycle, early_offset(), 1'b0, 1'b0);
      fall_edge = drop_cycle + 1;
    end

    // The PMU sees the request low at its next edge and drops the abort there
    wait_level(TR_REQ, 1'b0, 64, now);
    if (pulse == 0) begin
      drive_pin(now + 1, early_offset(), 1'b0, 1'b0);
      fall_edge = now + 2;
    end
    drive_pin(edge_count + 1 + $urandom_range(0, 4), early_offset(), 1'b1, 1'b0);
    wait_run();
    wait_cycles(4);

    // Kill bound and the request
    kill = trace_find(TR_KILLED, 1'b1, first_edge, first_edge + 16);
    sb.check(kill >= 0 && kill <= longint'(first_edge + ABORT_BOUND - 1), edge_count,
             $sformatf("abort first seen at edge %0d (run cycle %0d): outputs killed in cycle %0d",
                       first_edge, rel_edge, kill));
    if (kill < 0) return;
    if (kill - longint'(first_edge) < 8) sweep_latency[kill-longint'(first_edge)]++;
    request_fall = trace_find(TR_REQ, 1'b0, first_edge, kill + 16);
    sb.check(request_fall == kill + 1, edge_count,
             $sformatf("kill in cycle %0d, pmu_req fell in cycle %0d", kill, request_fall));

    // Re-reset from the cycle that sees the abort low, then the isolation hold and DONE
    cut_release = trace_find(TR_CUT_RST, 1'b1, kill, kill + 4000);
    sb.check(cut_release >= longint'(fall_edge + 1 + prog.rereset) &&
             cut_release <= longint'(fall_edge + 2 + prog.rereset), edge_count,
             $sformatf("abort low from edge %0d, CUT reset released in cycle %0d (RERESET %0d)",
                       fall_edge, cut_release, prog.rereset));
    safe = 1'b1;
    for (longint c = kill; c < cut_release; c++) safe &= killed_outputs(trace_at(c));
    sb.check(safe, edge_count, "outputs left the killed state before the CUT reset release");
    iso_release = trace_find(TR_ISO, 1'b0, cut_release, cut_release + 600);
    sb.check(iso_release == cut_release + prog.iso_hold, edge_count,
             $sformatf("CUT reset released in cycle %0d, isolation in %0d (ISO_HOLD %0d)",
                       cut_release, iso_release, prog.iso_hold));
    done = trace_find(TR_IRQ, 1'b1, kill, iso_release + 8);
    sb.check(done == iso_release + 1, edge_count,
             $sformatf("isolation released in cycle %0d, DONE in %0d", iso_release, done));
    sb.check(sb.result.aborted && !sb.result.pass, edge_count, "run not reported as aborted");
    apb_read_check(ADDR_STATUS);
    sweep_runs++;
  endtask

  task automatic sweep_program(lb_prog_t prog, int unsigned windows, int unsigned shift_runs,
                               bit both_styles);
    realtime offsets[SWEEP_OFFSETS] = '{0.05ns, 0.35ns, 0.65ns, 0.95ns, 1.05ns, 1.35ns, 1.65ns,
                                        1.95ns};
    longint unsigned period;
    longint unsigned load;
    longint unsigned exit_cycle;
    longint unsigned window_start;
    int unsigned index;
    learn_goldens(prog);
    load = longint'(prog.shift_len) * prog.shift_div;
    period = load + prog.window;
    exit_cycle = T_ENTRY + longint'(prog.patterns) * prog.intervals * period + load;
    $display("%0d: sweep over %0d windows, period %0d: %s", edge_count, windows, period,
             describe(prog));
    index = 0;

    // Every cycle of each window, from three cycles ahead of it to its last
    for (int p = 0; p < int'(windows); p++) begin
      window_start = T_ENTRY + p * period + load;
      for (longint rel = window_start - 3; rel <= longint'(window_start + prog.window); rel++) begin
        for (int style = 0; style < 2; style++) begin
          if (both_styles || style == int'(rel % 2)) begin
            sweep_one(prog, rel, offsets[index%SWEEP_OFFSETS], style == 0 ? 0 : 3 + index % 4);
            index++;
          end
        end
      end
    end

    // Entry, shift and final unload cycles
    for (int n = 0; n < int'(shift_runs); n++) begin
      sweep_one(prog, $urandom_range(2, int'(exit_cycle) - 1), offsets[index%SWEEP_OFFSETS],
                n % 2 == 0 ? 0 : 3 + n % 5);
      index++;
    end
  endtask

  task automatic abort_sweep();
    lb_prog_t prog;
    watchdog_limit = 3_000_000;
    sb.check(!CFG.post_enable, 0, "abort_sweep needs the build without POST");
    foreach (sweep_latency[i]) sweep_latency[i] = 0;
    sweep_runs = 0;
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    u_pmu.manual = 1'b1;

    // Four pulses in each domain, D = 3 and an odd period, so windows 0 and 1 begin in
    // opposite half-rate phases
    prog = short_program(1, 2, 3);
    prog.core_pulses = 2'd3;
    prog.half_pulses = 2'd3;
    prog.stagger = 4'd4;
    prog.se_lead = 4'd3;
    prog.so_release = 4'd2;
    prog.se_trail = 4'd2;
    prog.se_settle = 4'd2;
    prog.window = WINDOW_W'(window_min(prog));
    if ((int'(prog.shift_len) * 3 + int'(prog.window)) % 2 == 0) prog.window++;
    sweep_program(prog, 2, 24, 1'b1);

    // D = 2, even window, one pulse in the core domain and three in the half domain
    prog = short_program(2, 1, 2);
    prog.core_pulses = 2'd0;
    prog.half_pulses = 2'd2;
    prog.stagger = 4'd6;
    prog.window = WINDOW_W'(window_min(prog) + window_min(prog) % 2);
    prog.rereset = 8'd1;
    prog.iso_hold = 8'd1;
    sweep_program(prog, 1, 12, 1'b0);

    $display("%0d aborted runs; kill latency from the first edge that sees the abort:",
             sweep_runs);
    foreach (sweep_latency[i]) begin
      if (sweep_latency[i] != 0) $display("  %0d edges: %0d runs", i, sweep_latency[i]);
    end
  endtask
