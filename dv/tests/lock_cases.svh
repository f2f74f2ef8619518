// Fail lock: raised at the first mismatch and kept through aborts and exits, released by a
// passing run or a reset, and raised by a POST that its check refuses

  // A run aborted so that edge rel_edge of the run is the first to see the abort, checked
  // without the scoreboard because the abort may come in the exit
  task automatic abort_failing_compare(lb_prog_t prog, longint unsigned rel_edge,
                                       longint unsigned compare_rel,
                                       logic [NUM_INTERVALS-1:0] fail_map);
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned first_edge;
    longint unsigned fall;
    longint unsigned fall_edge;
    longint unsigned done;
    longint request_fall;
    longint cut_release;
    longint lock_rise;
    bit iso_held;

    start_apb_unscored();
    grant_request($urandom_range(1, 12), request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    first_edge = cycle0 + rel_edge;
    drive_pin(first_edge - 1, early_offset(), 1'b0, 1'b1);
    wait_level(TR_REQ, 1'b0, 64, fall);
    drive_pin(fall + 1, early_offset(), 1'b0, 1'b0);
    drive_pin(fall + 2, early_offset(), 1'b1, 1'b0);
    fall_edge = fall + 2;
    wait_level(TR_IRQ, 1'b1, 400, done);
    wait_cycles(4);
    done = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    request_fall = trace_find(TR_REQ, 1'b0, cycle0, done);
    cut_release = trace_find(TR_CUT_RST, 1'b1, request_fall, done);
    lock_rise = trace_find(TR_LOCK, 1'b1, cycle0, done);
    $display({"%0d: abort from edge %0d, compare in %0d: pmu_req fell %0d, ",
              "CUT released %0d, DONE %0d, lock %0d"},
             edge_count, rel_edge, compare_rel, request_fall - longint'(cycle0),
             cut_release - longint'(cycle0), done - cycle0, lock_rise - longint'(cycle0));
    sb.check(killed_outputs(trace_at(first_edge + ABORT_BOUND - 1)), edge_count,
             "outputs not killed within the abort bound");
    sb.check(request_fall > longint'(first_edge) &&
             request_fall <= longint'(first_edge + ABORT_BOUND), edge_count,
             "pmu_req did not fall after the abort");
    sb.check(lock_rise >= 0 && lock_rise <= longint'(cycle0 + compare_rel + 1), edge_count,
             "fail lock not raised at the failing compare");
    sb.check(cut_release >= longint'(fall_edge + 1 + prog.rereset) &&
             cut_release <= longint'(fall_edge + 2 + prog.rereset) &&
             done == cut_release + prog.iso_hold + 1, edge_count,
             $sformatf("abort low from edge %0d: CUT released in %0d, DONE in %0d", fall_edge,
                       cut_release, done));
    iso_held = 1'b1;
    for (longint unsigned c = first_edge; c < edge_count; c++) begin
      iso_held &= trace_at(c).iso_active && trace_at(c).stim_safe;
    end
    sb.check(iso_held && fail_lock, edge_count, "isolation or the lock dropped under the lock");
    expect_status(32'(1 << ST_DONE | 1 << ST_FAIL | 1 << ST_ABORTED | 1 << ST_LOCK |
                      SRC_APB << 9 | fail_map << 16), 32'h00FF_F7FF,
                  "abort at a failing last compare");
    resume_scoreboard(1'b1, 1'b0, fail_map, 1'b0, 1'b1, SRC_APB);
  endtask

  // A passing run with GOLDEN[interval] corrected, then the corruption written back
  task automatic clear_lock(lb_prog_t prog, int unsigned interval, int unsigned bit_index);
    longint unsigned request;
    longint unsigned grant_edge;
    logic [APB_ADDR_W-1:0] addr;
    addr = ADDR_GOLDEN + APB_ADDR_W'(8 * interval + (bit_index >= 32 ? 4 : 0));
    prog.golden[interval][bit_index] = !prog.golden[interval][bit_index];
    apb_write(addr, bit_index >= 32 ? prog.golden[interval][63:32] : prog.golden[interval][31:0]);
    start_apb();
    grant_request(2, request, grant_edge);
    release_pins(0);
    wait_run();
    sb.check(sb.result.pass && !fail_lock, edge_count, "lock not cleared by a passing run");
    prog.golden[interval][bit_index] = !prog.golden[interval][bit_index];
    apb_write(addr, bit_index >= 32 ? prog.golden[interval][63:32] : prog.golden[interval][31:0]);
  endtask

  task automatic lock_refused_post();
    logic [31:0] data;
    logic slverr;
    longint done;
    longint cut_release;
    lb_prog_t prog;
    reset_block(5);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    read_reg(ADDR_STATUS, data, slverr);
    sb.check(data[ST_BUSY] && data[ST_POST_PENDING], edge_count,
             $sformatf("STATUS %h after the release, POST not pending", data));
    wait_cycles(CHECK_CYCLES + 40);
    done = trace_find(TR_IRQ, 1'b1, reset_release_edge, edge_count);
    cut_release = trace_find(TR_CUT_RST, 1'b1, reset_release_edge, edge_count);
    $display("%0d: refused POST: DONE %0d and CUT reset released %0d cycles after the release",
             edge_count, done - longint'(reset_release_edge),
             cut_release - longint'(reset_release_edge));
    sb.check(done >= longint'(reset_release_edge + CHECK_CYCLES) &&
             done <= longint'(reset_release_edge + CHECK_CYCLES + 3), edge_count,
             "refused POST: DONE not after the check");
    sb.check(trace_find(TR_REQ, 1'b1, reset_release_edge, edge_count) < 0, edge_count,
             "refused POST requested power");
    sb.check(cut_release >= 0 && fail_lock && iso_active, edge_count,
             "refused POST: CUT not released, or lock or isolation off");
    for (longint unsigned c = reset_release_edge; c < edge_count; c++) begin
      if (!trace_at(c).iso_active || !trace_at(c).stim_safe) begin
        sb.error(c, "refused POST: isolation off");
        break;
      end
    end
    busy_expected = 1'b0;
    post_pending_expected = 1'b0;
    done_expected = 1'b1;
    err_expected = config_error(CFG.post, CFG);
    sb.result.done = 1'b1;
    sb.result.source = SRC_POST;
    sb.lock = 1'b1;
    sb.idle_known = 1'b1;
    apb_read_check(ADDR_STATUS);

    // A passing APB run releases it
    prog = short_program(1, 2, 4);
    learn_goldens(prog);
    sb.check(!fail_lock && !iso_active, edge_count, "lock not released by a passing run");
  endtask

  task automatic lock_cases();
    lb_prog_t prog;
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned fall;
    longint unsigned load;
    longint unsigned period;
    longint compare;
    longint unsigned compare_rel;
    watchdog_limit = 3_000_000;
    if (CFG.post_enable) begin
      sb.check(config_error(CFG.post, CFG) != ERR_NONE, 0,
               "lock_cases in a POST build needs a refused POST program");
      lock_refused_post();
      return;
    end
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // Four intervals of two patterns with learned goldens
    prog = CFG.post;
    prog.patterns = 16'd2;
    prog.intervals = 4'd4;
    prog.grant_timeout = '0;
    learn_goldens(prog);
    load = longint'(prog.shift_len) * prog.shift_div;
    period = load + prog.window;
    u_pmu.manual = 1'b1;

    // GOLDEN[2] corrupted, then an abort in the capture of pattern 6, after its compare
    $display("%0d: mismatch in interval 2, then an abort", edge_count);
    prog.golden[2][5] = !prog.golden[2][5];
    write_program(prog);
    start_apb();
    grant_request(4, request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    drive_pin(cycle0 + T_ENTRY + 6 * period + load + 12, early_offset(), 1'b0, 1'b1);
    release_pins(2);
    wait_run();
    sb.check(sb.result.aborted && sb.result.fail && sb.result.fail_map == 8'b0000_0100 &&
             fail_lock && iso_active && !pmu_req, edge_count,
             "abort after a mismatch: FAIL, ABORTED, lock or isolation wrong");
    wait_cycles(200);
    sb.check(fail_lock && iso_active && cut_req.rst_n, edge_count,
             "lock, isolation or the CUT release not held after the abort");
    apb_read_check(ADDR_STATUS);

    // GOLDEN[3] corrupted: find the cycle of its compare, then aborts seen around it
    $display("%0d: mismatch in the last interval, aborts at its compare", edge_count);
    prog.golden[2][5] = !prog.golden[2][5];
    prog.golden[3][40] = !prog.golden[3][40];
    write_program(prog);
    start_apb();
    grant_request(4, request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    release_pins(1);
    wait_run();
    compare = -1;
    for (longint unsigned c = cycle0; c < edge_count; c++) begin
      if (trace_at(c).sig_valid) compare = longint'(c);
    end
    compare_rel = compare - longint'(cycle0);
    $display("last compare in run cycle %0d, exit at %0d", compare_rel,
             T_ENTRY + 8 * period + load);
    sb.check(sb.result.fail_map == 8'b0000_1000 && fail_lock, edge_count,
             "last interval did not fail");
    apb_read_check(ADDR_STATUS);
    for (longint d = -1; d <= 2; d++) begin
      clear_lock(prog, 3, 40);
      abort_failing_compare(prog, compare_rel + d - 1, compare_rel, 8'b0000_1000);
    end

    // A failing run after which the PMU drops its grant and raises the abort at once: the
    // kill path is disarmed, so nothing is reset or reported as aborted
    $display("%0d: grant dropped after a failing run", edge_count);
    start_apb();
    grant_request(4, request, grant_edge);
    wait_level(TR_REQ, 1'b0, 100_000, fall);
    #(0.1ns);
    u_pmu.drive_grant(1'b0);
    u_pmu.drive_abort(1'b1);
    wait_run();
    wait_cycles(60);
    u_pmu.drive_abort(1'b0);
    wait_cycles(20);
    sb.check(trace_find(TR_CUT_RST, 1'b0, fall, edge_count - 1) < 0, edge_count,
             "CUT reset after the request fell");
    sb.check(!sb.result.aborted && sb.result.fail && fail_lock && iso_active, edge_count,
             "failing run with a late grant drop reported wrongly");
    apb_read_check(ADDR_STATUS);

    // A passing run releases the lock
    $display("%0d: lock released by a passing run", edge_count);
    prog.golden[3][40] = !prog.golden[3][40];
    u_pmu.manual = 1'b0;
    run_program(prog);
    sb.check(sb.result.pass && !fail_lock && !iso_active, edge_count,
             "passing run did not release the lock");

    // A reset releases it
    $display("%0d: lock released by a reset", edge_count);
    prog.golden[0] = ~prog.golden[0];
    run_program(prog);
    sb.check(fail_lock && iso_active, edge_count, "failing run set no lock");
    reset_block(3);
    wait_cycles(3);
    sb.check(!fail_lock, edge_count, "lock not cleared by the reset");
    check_release_without_post();
    apb_read_check(ADDR_STATUS);
    sb.check(!fail_lock && !iso_active, edge_count, "lock or isolation after the reset");
  endtask
