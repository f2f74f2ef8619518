// Periodic starts from the timer, with a tick missed while a run is busy

  task automatic periodic_run();
    lb_prog_t prog;
    longint unsigned run_length;
    longint unsigned period;
    longint unsigned enabled;
    longint unsigned request_delay;
    longint unsigned expected_start;
    int unsigned prescale;
    int unsigned ticks;
    watchdog_limit = 2_000_000;
    sb.check(!CFG.post_enable, 0, "periodic_run needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // One APB run gives the delay from an accepted start to pmu_req
    prog = random_program(2, 2);
    $display("%0d: program %s", edge_count, describe(prog));
    run_program(prog);
    request_delay = sb.result.request_cycle - start_cycle;
    $display("pmu_req rises %0d cycles after an accepted start", request_delay);
    sb.check(request_delay > CHECK_CYCLES && request_delay <= CHECK_CYCLES + 4, edge_count,
             $sformatf("pmu_req %0d cycles after the start", request_delay));

    // A period between half and the whole of a run, so every other tick is missed
    run_length = run_cycles(prog) + request_delay + 64;
    prescale = 7;
    ticks = int'((run_length * 3 / 4) / (prescale + 1)) + 1;
    period = longint'(prescale + 1) * ticks;
    apb_write(ADDR_TIMER_PRESCALE, prescale);
    apb_write(ADDR_TIMER_PERIOD, ticks);
    apb_write(ADDR_STATUS, 32'h0000_0082);
    sb.arm(regs.prog, SRC_TIMER);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
    enabled = u_apb.access_cycle + 1;
    $display("%0d: timer on, a start every %0d cycles, runs take about %0d", edge_count, period,
             run_length);

    // Starts at ticks 1, 3 and 5, each while idle; ticks 2 and 4 fall in a run
    for (int n = 0; n < 3; n++) begin
      busy_expected = 1'b1;
      wait_run();
      expected_start = enabled + period * (2 * n + 1) + request_delay;
      sb.check(sb.result.request_cycle == expected_start, edge_count,
               $sformatf("periodic run %0d requested power in cycle %0d, expected %0d", n,
                         sb.result.request_cycle, expected_start));
      missed_tick_expected = 1'b1;
      if (n < 2) sb.arm(regs.prog, SRC_TIMER);
    end

    // Timer off: no further start
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    apb_read_check(ADDR_STATUS);
    wait_cycles(3 * period);
    sb.check(!sb.busy() && !pmu_req, edge_count, "periodic start after PERIOD_EN was cleared");
    apb_write(ADDR_STATUS, 32'h0000_0082);
    apb_read_check(ADDR_STATUS);
  endtask
