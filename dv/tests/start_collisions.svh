// Start sources that meet in one cycle, starts and register writes while busy, and STATUS
// writes next to the cycle that sets DONE

  // An APB transfer whose access phase is cycle access, which must lie at least two ahead
  task automatic transfer_at(longint unsigned access, logic write, logic [APB_ADDR_W-1:0] addr,
                             logic [31:0] data, output logic [31:0] rdata, output logic slverr);
    until_edge(access - 2);
    u_apb.transfer(write, addr, data, 4'hF, rdata, slverr);
    sb.check(u_apb.access_cycle == access, edge_count,
             $sformatf("access phase in cycle %0d, meant for %0d", u_apb.access_cycle, access));
  endtask

  // APB start at tick + delta, where tick is the cycle of the first periodic start
  task automatic apb_meets_tick(int delta, longint unsigned request_delay);
    logic [31:0] rdata;
    logic slverr;
    logic [31:0] ctrl;
    longint unsigned tick;
    longint unsigned request;
    bit apb_wins;
    apb_write(ADDR_STATUS, 32'h0000_0082);
    apb_write(ADDR_TIMER_PRESCALE, 3);
    apb_write(ADDR_TIMER_PERIOD, 25);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
    tick = u_apb.access_cycle + 1 + 100;
    apb_wins = delta <= 0;
    sb.arm(regs.prog, apb_wins ? SRC_APB : SRC_TIMER);
    ctrl = 32'(1 << CTRL_START | 1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN);
    transfer_at(longint'(tick) + delta, 1'b1, ADDR_CTRL, ctrl, rdata, slverr);
    sb.check(slverr == !apb_wins, edge_count,
             $sformatf("APB start at tick %0d: pslverr %0b", delta, slverr));
    busy_expected = 1'b1;
    done_expected = 1'b0;
    if (apb_wins) start_cycle = longint'(tick) + delta;
    else start_cycle = tick;

    // Timer off while busy, a CTRL write without START
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    apb_read_check(ADDR_CTRL);
    wait_level(TR_REQ, 1'b1, 400, request);
    @(posedge clk);
    request = trace_find(TR_REQ, 1'b1, tick - 1, edge_count);
    sb.check(request == start_cycle + request_delay, edge_count,
             $sformatf("APB start at tick %0d: pmu_req in cycle %0d, start in %0d", delta, request,
                       start_cycle));
    missed_tick_expected = apb_wins;
    apb_read_check(ADDR_STATUS);
    wait_run();
    apb_read_check(ADDR_STATUS);
  endtask

  // Start the program and return cycle 0 and the cycle of its DONE
  task automatic start_and_find_done(lb_prog_t prog, output longint unsigned cycle0,
                                     output longint unsigned done);
    start_apb();
    wait_level(TR_TEST_MODE, 1'b1, 400, cycle0);
    done = cycle0 + run_cycles(prog);
  endtask

  task automatic field_collisions();
    lb_prog_t prog;
    logic [31:0] rdata;
    logic slverr;
    longint unsigned request_delay;
    longint unsigned cycle0;
    longint unsigned done;
    longint irq_rise;
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    prog = short_program(1, 1, 4);
    learn_goldens(prog);
    request_delay = sb.result.request_cycle - start_cycle;
    $display("%0d: pmu_req %0d cycles after an accepted start", edge_count, request_delay);

    // APB and periodic start in the same cycle, and one cycle either side
    for (int delta = -1; delta <= 1; delta++) apb_meets_tick(delta, request_delay);

    // Starts and writes while busy, in the check, the grant wait, the run and the exit
    $display("%0d: starts and writes while busy", edge_count);
    u_pmu.grant_min = 40;
    u_pmu.grant_max = 40;
    apb_write(ADDR_TIMER_PRESCALE, 0);
    apb_write(ADDR_TIMER_PERIOD, 30);
    start_apb();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN));
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
    apb_write(ADDR_STATUS, 32'h0000_0082);
    wait_cycles(100);
    missed_tick_expected = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    apb_write(ADDR_STATUS, 32'h0000_0082);
    apb_read_check(ADDR_STATUS);
    apb_write(ADDR_CTRL, 32'h0000_0000);
    apb_read_check(ADDR_CTRL);
    apb_write(ADDR_HOLD, 32'h0000_0005);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_START));
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    apb_read_check(ADDR_CTRL);
    wait_level(TR_TEST_MODE, 1'b1, 400, cycle0);
    cycle0 = trace_find(TR_TEST_MODE, 1'b1, start_cycle, edge_count);
    done = cycle0 + run_cycles(prog);
    transfer_at(done - 2, 1'b1, ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN), rdata,
                slverr);
    sb.check(slverr, edge_count, "start two cycles before DONE accepted");
    wait_run();
    apb_read_check(ADDR_STATUS);
    u_pmu.grant_min = 1;
    u_pmu.grant_max = 40;

    // Starts and W1C writes in the cycle before DONE (busy) and in the cycle of DONE
    $display("%0d: starts and STATUS writes at DONE", edge_count);
    start_and_find_done(prog, cycle0, done);
    transfer_at(done - 1, 1'b1, ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN), rdata,
                slverr);
    sb.check(slverr, edge_count, "start in the cycle before DONE accepted");
    wait_run();
    irq_rise = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    sb.check(irq_rise == longint'(done), edge_count,
             $sformatf("DONE in cycle %0d, expected %0d", irq_rise, done));
    apb_read_check(ADDR_STATUS);

    start_and_find_done(prog, cycle0, done);
    transfer_at(done, 1'b1, ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN), rdata, slverr);
    sb.check(!slverr, edge_count, "start in the cycle of DONE refused");
    wait_run();
    sb.arm(regs.prog, SRC_APB);
    start_cycle = done;
    busy_expected = 1'b1;
    done_expected = 1'b0;
    wait_run();
    apb_read_check(ADDR_STATUS);

    start_and_find_done(prog, cycle0, done);
    transfer_at(done - 1, 1'b1, ADDR_STATUS, 32'h0000_0082, rdata, slverr);
    sb.check(slverr, edge_count, "STATUS write in the cycle before DONE accepted");
    wait_run();
    apb_read_check(ADDR_STATUS);

    start_and_find_done(prog, cycle0, done);
    transfer_at(done, 1'b1, ADDR_STATUS, 32'h0000_0082, rdata, slverr);
    sb.check(!slverr, edge_count, "STATUS write in the cycle of DONE refused");
    wait_run();
    wait_cycles(2);
    sb.check(trace_at(done).irq && !trace_at(done + 1).irq, edge_count,
             "DONE not cleared by a write in its first cycle");
    done_expected = 1'b0;
    missed_tick_expected = 1'b0;
    apb_read_check(ADDR_STATUS);
  endtask

  // POST, APB and periodic starts in one cycle: a POST retry is placed on the first periodic
  // start by the time its abort falls, measured in a first pass
  task automatic post_collisions();
    logic [31:0] rdata;
    logic slverr;
    longint unsigned request;
    longint unsigned cycle0;
    longint unsigned fall;
    longint unsigned fall_edge;
    longint unsigned tick;
    longint unsigned retry_request;
    longint done;
    longint unsigned done_after_low;
    longint unsigned start_to_request;
    watchdog_limit = 64'd3_000_000;
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    u_pmu.manual = 1'b1;

    // First pass: from the abort's fall to DONE, and from the retry to its request
    reset_block(5);
    sb.paused = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    wait_level(TR_REQ, 1'b1, 200, request);
    drive_pin(request + 3, early_offset(), 1'b1, 1'b1);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    drive_pin(cycle0 + 100, early_offset(), 1'b0, 1'b1);
    wait_level(TR_REQ, 1'b0, 64, fall);
    drive_pin(fall + 10, early_offset(), 1'b0, 1'b0);
    drive_pin(fall + 11, early_offset(), 1'b1, 1'b0);
    fall_edge = fall + 11;
    wait_level(TR_IRQ, 1'b1, 400, fall);
    done = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    done_after_low = done - fall_edge;
    wait_level(TR_REQ, 1'b1, CFG.post.retry_delay + 400, retry_request);
    start_to_request = retry_request - (done + CFG.post.retry_delay);
    $display({"%0d: POST abort: DONE %0d cycles after the abort fell, ",
              "retry request %0d cycles after its start"},
             edge_count, done_after_low, start_to_request);

    // Second pass: the retry, an APB start and the first periodic start all in one cycle
    reset_block(5);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN | 1 << CTRL_PERIOD_EN));
    tick = u_apb.access_cycle + 1 +
           (longint'(CFG.post.timer_prescale) + 1) * longint'(CFG.post.timer_period);
    $display("%0d: first periodic start in cycle %0d", edge_count, tick);
    wait_level(TR_REQ, 1'b1, 200, request);
    drive_pin(request + 3, early_offset(), 1'b1, 1'b1);
    fall_edge = tick - CFG.post.retry_delay - done_after_low;
    drive_pin(fall_edge - 60, early_offset(), 1'b0, 1'b1);
    drive_pin(fall_edge - 1, early_offset(), 1'b0, 1'b0);
    wait_level(TR_REQ, 1'b0, 64, fall);
    drive_pin(fall + 2, early_offset(), 1'b1, 1'b0);
    wait_level(TR_IRQ, 1'b1, 400, fall);
    done = trace_find(TR_IRQ, 1'b1, fall_edge - 60, edge_count);
    sb.check(done + CFG.post.retry_delay == tick, edge_count,
             $sformatf("POST retry due in cycle %0d, periodic start in %0d",
                       done + CFG.post.retry_delay, tick));
    transfer_at(tick, 1'b1, ADDR_CTRL,
                32'(1 << CTRL_START | 1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN), rdata, slverr);
    sb.check(slverr, edge_count, "APB start that met the POST retry accepted");
    wait_level(TR_REQ, 1'b1, 400, retry_request);
    sb.check(retry_request == tick + start_to_request, edge_count,
             $sformatf("POST retry request in cycle %0d, expected %0d", retry_request,
                       tick + start_to_request));
    expect_status(32'(1 << ST_BUSY | 1 << ST_MISSED_TICK | 1 << ST_POST_PENDING | SRC_POST << 9),
                  32'h00FF_F7FF, "POST retry met the APB and periodic starts");
    drive_pin(edge_count + 1, early_offset(), 1'b0, 1'b1);
    wait_cycles(100);
    u_pmu.drive_abort(1'b0);
    wait_cycles(100);
    u_pmu.manual = 1'b0;
  endtask

  task automatic start_collisions();
    watchdog_limit = 3_000_000;
    if (CFG.post_enable) post_collisions();
    else field_collisions();
  endtask
