// PMU handshake cases: aborts before and with the grant, a grant lost in mid-run, stale
// grant and abort levels before a new request, and the grant timeout

  // The CUT untouched over [from, to]: controls idle with the CUT out of reset, isolation
  // off and the stimulation outputs passed through
  function automatic bit cut_untouched(longint unsigned from, longint unsigned to);
    cut_req_t idle;
    lb_tb_trace_t entry;
    idle = '0;
    idle.rst_n = 1'b1;
    for (longint unsigned c = from; c <= to; c++) begin
      entry = trace_at(c);
      if (entry.cut != idle || entry.iso_active || !entry.stim_through) begin
        $display("%0d: CUT touched: %s, isolation %0b", c, show(entry.cut), entry.iso_active);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Request pins low at the edge the block must have used, and the request soon after the
  // later of the two pins fell
  task automatic check_request_after_low(longint unsigned request, longint unsigned low_edge);
    sb.check(pin_ring[(request-2)%TRACE_DEPTH] == 2'b00, edge_count,
             $sformatf("pmu_req rose in cycle %0d with a pin high at edge %0d", request,
                       request - 2));
    sb.check(request >= low_edge + 2 && request <= low_edge + 4, edge_count,
             $sformatf("pins low from edge %0d, pmu_req rose in cycle %0d", low_edge, request));
  endtask

  // Abort pin delay cycles after the request rose, and the grant pin grant_lead cycles
  // earlier, or one cycle later for -1, or never for -2
  task automatic abort_around_grant(int unsigned delay, int grant_lead, realtime offset,
                                    lb_prog_t prog);
    longint unsigned start;
    longint unsigned request;
    longint unsigned abort_cycle;
    longint unsigned grant_cycle;
    longint unsigned fall;
    longint unsigned done;
    longint kill;
    longint iso_on;
    longint cut_release;
    bit taken;
    bit grant_driven;

    start_apb_unscored();
    start = start_cycle;
    wait_level(TR_REQ, 1'b1, 400, request);
    abort_cycle = request + delay;
    grant_cycle = abort_cycle - grant_lead;
    grant_driven = 1'b0;
    if (grant_lead > 0) begin
      drive_pin(grant_cycle, offset, 1'b1, 1'b1);
      grant_driven = 1'b1;
    end
    if (grant_lead == 0) begin
      until_edge(abort_cycle);
      #(offset);
      u_pmu.drive_grant(1'b1);
      u_pmu.drive_abort(1'b1);
      grant_driven = 1'b1;
    end else begin
      drive_pin(abort_cycle, offset, 1'b0, 1'b1);
    end
    if (grant_lead == -1) begin
      drive_pin(abort_cycle + 1, offset, 1'b1, 1'b1);
      grant_driven = 1'b1;
    end

    // A grant seen a cycle ahead of the abort is taken, and the kill resets the CUT
    taken = grant_lead > 0;
    wait_level(TR_REQ, 1'b0, 64, fall);
    drive_pin(fall + 1 + $urandom_range(0, 3), early_offset(), 1'b0, 1'b0);
    if (grant_driven) drive_pin(edge_count + 1 + $urandom_range(0, 3), early_offset(), 1'b1, 1'b0);
    wait_level(TR_IRQ, 1'b1, 400, done);
    wait_cycles(4);
    done = trace_find(TR_IRQ, 1'b1, start + 2, edge_count);
    $display({"%0d: abort pin in cycle %0d, grant lead %0d, offset %0t: ",
              "pmu_req fell in %0d, DONE in %0d"},
             edge_count, abort_cycle, grant_lead, offset, fall, done);
    sb.check(fall <= abort_cycle + 1 + ABORT_BOUND, edge_count,
             $sformatf("abort seen from edge %0d, pmu_req fell in cycle %0d", abort_cycle + 1,
                       fall));
    if (!taken) begin
      sb.check(cut_untouched(start, edge_count - 1), edge_count,
               "abort before the grant moved a CUT or stimulation output");
    end else begin
      iso_on = trace_find(TR_ISO, 1'b1, request, fall);
      sb.check(iso_on >= longint'(grant_cycle + 3) && iso_on <= longint'(grant_cycle + 4),
               edge_count, $sformatf("grant pin in cycle %0d, isolation on in %0d", grant_cycle,
                                     iso_on));
      kill = trace_find(TR_KILLED, 1'b1, abort_cycle + 1, abort_cycle + ABORT_BOUND);
      sb.check(kill >= 0 && fall == kill + 1, edge_count,
               $sformatf("abort in cycle %0d after the grant: killed in %0d, pmu_req fell in %0d",
                         abort_cycle, kill, fall));
      if (trace_find(TR_TEST_MODE, 1'b1, request, done) >= 0) begin
        $display("%0d: test mode rose before the kill", edge_count);
      end
      cut_release = trace_find(TR_CUT_RST, 1'b1, fall, done);
      sb.check(cut_release >= 0 && trace_find(TR_ISO, 1'b0, cut_release, done) ==
               cut_release + prog.iso_hold && done == cut_release + prog.iso_hold + 1,
               edge_count, $sformatf("CUT reset released in cycle %0d, DONE in %0d", cut_release,
                                     done));
    end
    expect_status(32'(1 << ST_DONE | 1 << ST_ABORTED | SRC_APB << 9), 32'h00FF_F7FF,
                  "abort around the grant");
    resume_scoreboard(1'b1, 1'b0, '0, 1'b0, 1'b0, SRC_APB);
  endtask

  // The grant falls in run cycle rel: a kill like an abort's
  task automatic grant_drop(longint unsigned rel, lb_prog_t prog);
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned low_edge;
    longint unsigned done;
    longint kill;
    longint fall;
    longint cut_release;
    longint iso_release;

    start_apb_unscored();
    grant_request($urandom_range(2, 20), request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    low_edge = cycle0 + rel;
    drive_pin(low_edge - 1, early_offset(), 1'b1, 1'b0);
    wait_level(TR_IRQ, 1'b1, 4000, done);
    wait_cycles(4);
    done = trace_find(TR_IRQ, 1'b1, cycle0, edge_count);
    kill = trace_find(TR_KILLED, 1'b1, low_edge, low_edge + 16);
    fall = trace_find(TR_REQ, 1'b0, low_edge, done);
    cut_release = trace_find(TR_CUT_RST, 1'b1, kill, done);
    iso_release = trace_find(TR_ISO, 1'b0, kill, done);
    $display({"%0d: grant low from edge %0d (run cycle %0d): kill %0d, pmu_req fell %0d, ",
              "CUT released %0d, DONE %0d"},
             edge_count, low_edge, rel, kill, fall, cut_release, done);
    sb.check(kill >= 0 && kill <= longint'(low_edge + ABORT_BOUND - 1), edge_count,
             "lost grant: outputs not killed within the abort bound");
    sb.check(fall == kill + 1, edge_count,
             "lost grant: pmu_req not low in the cycle after the kill");
    sb.check(cut_release >= kill + prog.rereset && cut_release <= kill + 1 + prog.rereset,
             edge_count, $sformatf("lost grant: CUT reset released %0d cycles after the kill",
                                   cut_release - kill));
    for (longint c = kill; c < cut_release; c++) begin
      if (!killed_outputs(trace_at(c))) begin
        sb.error(c, "lost grant: outputs left the killed state before the release");
        break;
      end
    end
    sb.check(iso_release == cut_release + prog.iso_hold && done == iso_release + 1, edge_count,
             "lost grant: isolation release or DONE out of place");
    expect_status(32'(1 << ST_DONE | 1 << ST_ABORTED | SRC_APB << 9), 32'h00FF_F7FF,
                  "lost grant");
    resume_scoreboard(1'b1, 1'b0, '0, 1'b0, 1'b0, SRC_APB);
  endtask

  // Timeout of a request with no grant, or with a grant pin in cycle request + grant_at
  // (grant_at < 0 for none). Returns whether the grant was taken.
  task automatic timeout_case(int grant_at, bit must_time_out, bit must_take, lb_prog_t prog,
                              output bit taken);
    longint unsigned start;
    longint unsigned request;
    longint unsigned fall;
    longint unsigned done;
    longint iso_on;
    start_apb_unscored();
    start = start_cycle;
    wait_level(TR_REQ, 1'b1, 400, request);
    if (grant_at >= 0) drive_pin(request + grant_at, early_offset(), 1'b1, 1'b1);
    wait_level(TR_REQ, 1'b0, 4000 + int'(prog.grant_timeout), fall);
    drive_pin(fall + 1 + $urandom_range(0, 3), early_offset(), 1'b1, 1'b0);
    wait_level(TR_IRQ, 1'b1, 400, done);
    wait_cycles(2);
    done = trace_find(TR_IRQ, 1'b1, start + 2, edge_count);
    iso_on = trace_find(TR_ISO, 1'b1, request, fall);
    taken = iso_on >= 0;
    $display("%0d: GNT_TIMEOUT %0d, grant pin at request + %0d: %s, pmu_req %0d to %0d, DONE %0d",
             edge_count, prog.grant_timeout, grant_at, taken ? "taken" : "timed out", request,
             fall, done);
    if (must_time_out) sb.check(!taken, edge_count, "grant seen after the timeout was taken");
    if (must_take) sb.check(taken, edge_count, "grant within the timeout was not taken");
    if (!taken) begin
      sb.check(fall >= request + prog.grant_timeout && fall <= request + prog.grant_timeout + 1 &&
               done == fall, edge_count,
               $sformatf("timeout: pmu_req from %0d to %0d, DONE %0d, GNT_TIMEOUT %0d", request,
                         fall, done, prog.grant_timeout));
      sb.check(cut_untouched(start, edge_count - 1), edge_count, "timeout touched the CUT");
      expect_status(32'(1 << ST_DONE | 1 << ST_TIMEOUT | SRC_APB << 9), 32'h00FF_F7FF,
                    "grant timeout");
      resume_scoreboard(1'b0, 1'b1, '0, 1'b0, 1'b0, SRC_APB);
    end else begin
      sb.check(done == fall, edge_count, "taken grant: DONE and the fall of pmu_req apart");
      expect_status(32'(1 << ST_DONE | 1 << ST_PASS | SRC_APB << 9), 32'h00FF_F7FF,
                    "run after a grant near the timeout");
      resume_scoreboard(1'b0, 1'b0, '0, 1'b1, 1'b0, SRC_APB);
    end
  endtask

  // A normal run; after its request falls the PMU raises the abort and keeps both pins high
  // for hold cycles, while the next start follows at once
  task automatic stale_after_run(int unsigned hold);
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned fall;
    longint unsigned low_edge;
    longint unsigned request2;
    start_apb();
    grant_request($urandom_range(1, 20), request, grant_edge);
    wait_level(TR_REQ, 1'b0, 200_000, fall);
    drive_pin(fall + 1, early_offset(), 1'b0, 1'b1);
    wait_run();
    apb_read_check(ADDR_STATUS);
    start_apb();
    drive_pin(fall + 1 + hold, early_offset(), 1'b0, 1'b0);
    drive_pin(fall + 4 + hold, early_offset(), 1'b1, 1'b0);
    low_edge = fall + 5 + hold;
    wait_level(TR_REQ, 1'b1, 400, request2);
    check_request_after_low(request2, low_edge);
    sb.check(cut_untouched(fall, request2), edge_count,
             "stale pins after a run moved a CUT or stimulation output");
    grant_request($urandom_range(1, 20), request, grant_edge);
    release_pins($urandom_range(0, 4));
    wait_run();
    sb.check(sb.result.pass, edge_count, "run after stale pins did not pass");
    apb_read_check(ADDR_STATUS);
  endtask

  task automatic pmu_cases();
    lb_prog_t prog;
    lb_prog_t post_small;
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned release_edge;
    longint unsigned request2;
    longint unsigned fall;
    longint unsigned start;
    bit taken;
    watchdog_limit = 3_000_000;
    sb.check(!CFG.post_enable, 0, "pmu_cases needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    prog = short_program(1, 1, 4);
    learn_goldens(prog);
    u_pmu.manual = 1'b1;

    // Aborts before the grant, with it, and one cycle either side of it
    $display("%0d: aborts around the grant", edge_count);
    abort_around_grant(1, -2, 0.3ns, prog);
    abort_around_grant(4, -2, 1.4ns, prog);
    abort_around_grant(20, -2, 0.7ns, prog);
    abort_around_grant(3, 0, 0.3ns, prog);
    abort_around_grant(9, 0, 1.5ns, prog);
    abort_around_grant(5, -1, 0.4ns, prog);
    abort_around_grant(5, 1, 0.4ns, prog);
    abort_around_grant(6, 1, 1.6ns, prog);
    abort_around_grant(6, 2, 0.5ns, prog);

    // Grant lost in the entry, a shift, and a capture window
    $display("%0d: grant lost in mid-run", edge_count);
    grant_drop(5, prog);
    grant_drop(T_ENTRY + 37, prog);
    grant_drop(T_ENTRY + longint'(prog.shift_len) * prog.shift_div + prog.se_lead + 1, prog);

    // Stale pins after a run
    $display("%0d: stale grant and abort after a run", edge_count);
    stale_after_run(150);

    // Grant timeout: none, one clearly inside, one clearly after, and the two in between
    $display("%0d: grant timeout", edge_count);
    prog.grant_timeout = 24'd50;
    apb_write(ADDR_GNT_TIMEOUT, 32'(prog.grant_timeout));
    timeout_case(-1, 1'b1, 1'b0, prog, taken);
    timeout_case(int'(prog.grant_timeout) - 4, 1'b0, 1'b1, prog, taken);
    timeout_case(int'(prog.grant_timeout) - 1, 1'b1, 1'b0, prog, taken);
    timeout_case(int'(prog.grant_timeout) - 3, 1'b0, 1'b0, prog, taken);
    timeout_case(int'(prog.grant_timeout) - 2, 1'b0, 1'b0, prog, taken);

    // Stale pins after a timeout: a grant and an abort that come just after it, and a start
    // straight after DONE
    $display("%0d: stale grant and abort after a timeout", edge_count);
    start_apb_unscored();
    start = start_cycle;
    wait_level(TR_REQ, 1'b1, 400, request);
    wait_level(TR_REQ, 1'b0, 400, fall);
    drive_pin(fall + 1, early_offset(), 1'b1, 1'b1);
    drive_pin(fall + 2, early_offset(), 1'b0, 1'b1);
    sb.check(fall >= request + prog.grant_timeout && fall <= request + prog.grant_timeout + 1,
             edge_count, $sformatf("timeout: pmu_req from %0d to %0d", request, fall));
    wait_cycles(3);
    expect_status(32'(1 << ST_DONE | 1 << ST_TIMEOUT | SRC_APB << 9), 32'h00FF_F7FF,
                  "timeout with a late grant");
    resume_scoreboard(1'b0, 1'b1, '0, 1'b0, 1'b0, SRC_APB);
    start_apb();
    drive_pin(fall + 120, early_offset(), 1'b0, 1'b0);
    drive_pin(fall + 125, early_offset(), 1'b1, 1'b0);
    wait_level(TR_REQ, 1'b1, 400, request2);
    check_request_after_low(request2, fall + 126);
    sb.check(cut_untouched(start, request2), edge_count,
             "stale pins after a timeout moved a CUT or stimulation output");
    grant_request(10, request, grant_edge);
    release_pins(1);
    wait_run();
    sb.check(sb.result.pass, edge_count, "run after a timeout with stale pins did not pass");
    apb_read_check(ADDR_STATUS);

    // GNT_TIMEOUT = 0 waits
    $display("%0d: no timeout", edge_count);
    prog.grant_timeout = '0;
    apb_write(ADDR_GNT_TIMEOUT, 0);
    start_apb();
    grant_request(20_000, request, grant_edge);
    sb.check(trace_find(TR_REQ, 1'b0, request, request + 20_000) < 0, edge_count,
             "pmu_req fell while waiting with GNT_TIMEOUT = 0");
    release_pins(0);
    wait_run();
    sb.check(sb.result.pass, edge_count, "run after a long wait did not pass");
    apb_read_check(ADDR_STATUS);

    // Stale pins after a reset, last because the reset clears the program: a small program
    // run to learn its signature, then a run cut by a reset while the PMU keeps both pins
    // high past the release
    $display("%0d: stale grant and abort after a reset", edge_count);
    post_small = CFG.post;
    post_small.patterns = 16'd1;
    post_small.intervals = 4'd1;
    u_pmu.manual = 1'b0;
    run_program(post_small);
    post_small.golden[0] = sb.signatures[0];
    wait_cycles(16);
    u_pmu.manual = 1'b1;
    start_apb();
    grant_request(7, request, grant_edge);
    wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
    wait_cycles(100);
    reset_block(4);
    u_pmu.drive_abort(1'b1);
    release_edge = reset_release_edge;
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    apb_write(ADDR_COUNT, 32'h0001_0001);
    apb_write(ADDR_GOLDEN, post_small.golden[0][31:0]);
    apb_write(ADDR_GOLDEN + 4, post_small.golden[0][63:32]);
    start_apb();
    drive_pin(release_edge + 150, early_offset(), 1'b1, 1'b0);
    drive_pin(release_edge + 153, early_offset(), 1'b0, 1'b0);
    wait_level(TR_REQ, 1'b1, 400, request2);
    check_request_after_low(request2, release_edge + 154);
    sb.check(cut_untouched(release_edge + post_small.rereset + post_small.iso_hold + 3, request2),
             edge_count, "stale pins after a reset moved a CUT or stimulation output");
    grant_request(3, request, grant_edge);
    release_pins(2);
    wait_run();
    sb.check(sb.result.pass, edge_count, "run after a reset with stale pins did not pass");
    apb_read_check(ADDR_STATUS);
    u_pmu.manual = 1'b0;
  endtask
