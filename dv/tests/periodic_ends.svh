// Periodic starts that end in a grant timeout, a refused program and a failing run

  // The timer on with a start every 8 * ticks cycles, and off again as soon as its first
  // start has shown itself
  task automatic timer_on(int unsigned ticks);
    apb_write(ADDR_STATUS, 32'h0000_0082);
    apb_write(ADDR_TIMER_PRESCALE, 32'd7);
    apb_write(ADDR_TIMER_PERIOD, 32'(ticks));
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
  endtask

  task automatic timer_off();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
  endtask

  task automatic periodic_ends();
    lb_prog_t prog;
    lb_prog_t refused;
    longint unsigned on_cycle;
    longint unsigned request;
    longint unsigned fall;
    longint unsigned done;
    watchdog_limit = 2_000_000;
    sb.check(!CFG.post_enable, 0, "periodic_ends needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // Grant timeout: the PMU never grants, and the CUT is not touched
    prog = short_program(3, 2, 4);
    prog.grant_timeout = 24'd40;
    write_program(prog);
    u_pmu.grant_enable = 1'b0;
    sb.paused = 1'b1;
    timer_on(40);
    on_cycle = u_apb.access_cycle;
    wait_level(TR_REQ, 1'b1, 1000, request);
    timer_off();
    wait_level(TR_REQ, 1'b0, 1000, fall);
    wait_level(TR_IRQ, 1'b1, 100, done);
    done = trace_find(TR_IRQ, 1'b1, request, edge_count);
    $display("%0d: periodic start: pmu_req %0d to %0d, DONE %0d", edge_count, request, fall, done);
    sb.check(fall >= request + prog.grant_timeout && fall <= request + prog.grant_timeout + 1 &&
             done == fall, edge_count, "periodic grant timeout timing");
    sb.check(trace_find(TR_ISO, 1'b1, request, fall) < 0 &&
             trace_find(TR_TEST_MODE, 1'b1, on_cycle, edge_count) < 0, edge_count,
             "periodic timeout touched the CUT");
    expect_status(32'(1 << ST_DONE | 1 << ST_TIMEOUT | SRC_TIMER << 9), 32'h00FF_FFFF,
                  "periodic grant timeout");
    resume_scoreboard(1'b0, 1'b1, '0, 1'b0, 1'b0, SRC_TIMER);
    u_pmu.grant_enable = 1'b1;
    wait_cycles(20);

    // Refused program: DONE after the check, no power request
    refused = faulty_program(ERR_WINDOW);
    write_program(refused);
    sb.check(config_error(refused, CFG) == ERR_WINDOW, edge_count, "the model refuses no window");
    sb.paused = 1'b1;
    timer_on(40);
    on_cycle = u_apb.access_cycle;
    wait_level(TR_IRQ, 1'b1, 1000, done);
    timer_off();
    sb.check(trace_find(TR_REQ, 1'b1, on_cycle, edge_count) < 0, edge_count,
             "power requested for a refused periodic start");
    resume_scoreboard(1'b0, 1'b0, '0, 1'b0, 1'b0, SRC_TIMER);
    err_expected = ERR_WINDOW;
    apb_read_check(ADDR_STATUS);
    $display("%0d: refused periodic start, DONE in cycle %0d", edge_count, done);

    // Failing run: goldens that do not match, so FAIL and the lock
    for (int k = 0; k < NUM_INTERVALS; k++) prog.golden[k] = {$urandom, $urandom};
    prog.grant_timeout = '0;
    write_program(prog);
    sb.arm(regs.prog, SRC_TIMER);
    err_expected = ERR_NONE;
    window_pulses = int'(prog.core_pulses) + int'(prog.half_pulses) + 2;
    timer_on(40);
    wait_level(TR_REQ, 1'b1, 1000, request);
    timer_off();
    busy_expected = 1'b1;
    wait_run();
    sb.check(sb.result.fail && sb.result.fail_map == 2'b11 && fail_lock, edge_count,
             "periodic run with wrong goldens did not fail");
    apb_read_check(ADDR_STATUS);
  endtask
