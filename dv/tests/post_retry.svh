// POST retry: a POST that times out and one that is aborted stay pending with the CUT in
// reset and start again RETRY_DELAY cycles after their DONE, then pass. A periodic run that
// is aborted waits for the next periodic start.

  // POST pending over [from, to]: CUT in reset, no test mode, isolated
  function automatic bit post_held(longint unsigned from, longint unsigned to);
    lb_tb_trace_t entry;
    for (longint unsigned c = from; c <= to; c++) begin
      entry = trace_at(c);
      if (entry.cut.rst_n || entry.cut.test_mode || !entry.iso_active || !entry.stim_safe) begin
        $display("%0d: POST pending but %s, isolation %0b", c, show(entry.cut), entry.iso_active);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam logic [31:0] POST_STATUS_MASK = 32'h00FF_F7FF;

  task automatic post_retry();
    lb_prog_t prog;
    longint unsigned release_edge;
    longint unsigned request_delay;
    longint unsigned request;
    longint unsigned fall;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned first_edge;
    longint unsigned fall_edge;
    longint unsigned apb_delay;
    longint unsigned enabled;
    longint unsigned period;
    longint unsigned expected;
    longint done;
    longint kill;
    longint cut_release;
    longint cycle0_next;
    watchdog_limit = 64'd6_000_000;
    sb.check(CFG.post_enable, 0, "post_retry needs the build with POST");
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    u_pmu.manual = 1'b1;
    reset_block(5);
    release_edge = reset_release_edge;
    sb.paused = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // First attempt: no grant, so it times out
    $display("%0d: POST with no grant", edge_count);
    wait_level(TR_REQ, 1'b1, 200, request);
    request_delay = request - release_edge;
    $display("POST requests power %0d cycles after the release", request_delay);
    expect_status(32'(1 << ST_BUSY | 1 << ST_POST_PENDING), POST_STATUS_MASK, "POST waiting");
    wait_level(TR_REQ, 1'b0, CFG.post.grant_timeout + 100, fall);
    wait_cycles(4);
    done = trace_find(TR_IRQ, 1'b1, request, edge_count);
    sb.check(fall >= request + CFG.post.grant_timeout &&
             fall <= request + CFG.post.grant_timeout + 1 && done == longint'(fall), edge_count,
             $sformatf("POST timeout: pmu_req %0d to %0d, DONE %0d", request, fall, done));
    sb.check(post_held(release_edge, edge_count - 1), edge_count,
             "CUT released or isolation off while POST waited");
    expect_status(32'(1 << ST_BUSY | 1 << ST_DONE | 1 << ST_TIMEOUT | 1 << ST_POST_PENDING),
                  POST_STATUS_MASK, "POST timed out");
    apb_write(ADDR_STATUS, 32'h0000_0002);
    expect_status(32'(1 << ST_BUSY | 1 << ST_DONE | 1 << ST_TIMEOUT | 1 << ST_POST_PENDING),
                  POST_STATUS_MASK, "POST timed out, DONE cleared while busy");

    // Second attempt after RETRY_DELAY: granted, then aborted in mid-run
    $display("%0d: POST retry, to be aborted", edge_count);
    wait_level(TR_REQ, 1'b1, CFG.post.retry_delay + 400, request);
    sb.check(request == done + CFG.post.retry_delay + request_delay, edge_count,
             $sformatf("POST retried with pmu_req in cycle %0d, DONE was in %0d", request, done));
    sb.check(post_held(done, request), edge_count, "CUT released during the retry delay");
    expect_status(32'(1 << ST_BUSY | 1 << ST_POST_PENDING), POST_STATUS_MASK, "POST retried");
    drive_pin(request + 6, early_offset(), 1'b1, 1'b1);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    first_edge = cycle0 + T_ENTRY + 2 * (256 * 4 + 24) + 300;
    drive_pin(first_edge - 1, 1.3ns, 1'b0, 1'b1);
    wait_level(TR_REQ, 1'b0, 64, fall);
    drive_pin(fall + 1, early_offset(), 1'b0, 1'b0);
    drive_pin(fall + 3, early_offset(), 1'b1, 1'b0);
    fall_edge = fall + 2;
    wait_level(TR_IRQ, 1'b1, 400, fall);
    wait_cycles(4);
    kill = trace_find(TR_KILLED, 1'b1, first_edge, first_edge + 8);
    done = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    sb.check(kill >= 0 && kill <= longint'(first_edge + ABORT_BOUND - 1), edge_count,
             $sformatf("POST abort from edge %0d: killed in %0d", first_edge, kill));
    sb.check(done >= longint'(fall_edge + 1 + CFG.post.rereset + CFG.post.iso_hold + 1) &&
             done <= longint'(fall_edge + 2 + CFG.post.rereset + CFG.post.iso_hold + 1),
             edge_count, $sformatf("POST abort: abort low from edge %0d, DONE in %0d", fall_edge,
                                   done));
    sb.check(post_held(kill, edge_count - 1), edge_count, "CUT released after the POST abort");
    expect_status(32'(1 << ST_BUSY | 1 << ST_DONE | 1 << ST_ABORTED | 1 << ST_POST_PENDING),
                  POST_STATUS_MASK, "POST aborted");
    sb.check(!fail_lock, edge_count, "aborted POST set the lock");

    // Third attempt: runs to the end and passes, under the scoreboard
    $display("%0d: POST retry, to pass", edge_count);
    sb.paused = 1'b0;
    sb.state = SB_IDLE;
    sb.idle_known = 1'b0;
    sb.lock = 1'b0;
    sb.arm(CFG.post, SRC_POST);
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    wait_level(TR_REQ, 1'b1, CFG.post.retry_delay + 400, request);
    sb.check(request == done + CFG.post.retry_delay + request_delay, edge_count,
             $sformatf("POST retried with pmu_req in cycle %0d, DONE was in %0d", request, done));
    drive_pin(request + 9, early_offset(), 1'b1, 1'b1);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    sb.check(post_held(kill, cycle0 - 1), edge_count, "CUT released before the POST retry");
    release_pins(2);
    busy_expected = 1'b1;
    wait_run();
    sb.check(sb.result.pass && sb.result.length == run_cycles(CFG.post), edge_count,
             $sformatf("POST retry: pass %0b, length %0d", sb.result.pass, sb.result.length));
    apb_read_check(ADDR_STATUS);

    // Periodic run aborted: no retry before the next periodic start, and no lock
    $display("%0d: periodic run aborted", edge_count);
    prog = short_program(1, 1, 4);
    learn_goldens(prog);
    apb_delay = sb.result.request_cycle - start_cycle;
    apb_write(ADDR_TIMER_PRESCALE, 7);
    apb_write(ADDR_TIMER_PERIOD, 1000);
    period = 8000;
    apb_write(ADDR_STATUS, 32'h0000_0082);
    sb.arm(regs.prog, SRC_TIMER);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
    enabled = u_apb.access_cycle + 1;
    busy_expected = 1'b1;
    expected = enabled + period + apb_delay;
    wait_level(TR_REQ, 1'b1, period + 400, request);
    sb.check(request == expected, edge_count,
             $sformatf("periodic request in cycle %0d, expected %0d", request, expected));
    drive_pin(request + 3, early_offset(), 1'b1, 1'b1);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    drive_pin(cycle0 + 500, early_offset(), 1'b0, 1'b1);
    release_pins(1);
    wait_run();
    sb.check(sb.result.aborted && !fail_lock, edge_count, "periodic abort reported wrongly");
    apb_read_check(ADDR_STATUS);
    sb.arm(regs.prog, SRC_TIMER);
    done = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    expected = enabled + 2 * period + apb_delay;
    wait_level(TR_REQ, 1'b1, period + 400, request);
    sb.check(request == expected && trace_find(TR_REQ, 1'b1, done, request - 1) < 0, edge_count,
             $sformatf("after the abort, periodic request in cycle %0d, expected %0d", request,
                       expected));
    busy_expected = 1'b1;
    drive_pin(request + 3, early_offset(), 1'b1, 1'b1);
    release_pins(1);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    wait_run();
    sb.check(sb.result.pass, edge_count, "periodic run after the abort did not pass");
    apb_read_check(ADDR_STATUS);
    u_pmu.manual = 1'b0;
  endtask
