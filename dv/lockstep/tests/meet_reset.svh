// Requests that meet a core reset: a mismatch, a response and an accepted request in the
// cycle s the reset request is seen, a queue error in the cycle b the walk starts, and a
// reset request seen in a check cycle of the walk, passing and failing
class lb_ls_meet_reset extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Mismatch flags in cycle s, the cycle the request is seen: contained and the error pair
  // from s + 1, the cores reset as usual, and the walk clears both
  task mismatch_and_reset();
    longint unsigned t;
    longint unsigned e;
    longint unsigned b;
    word_t mask;
    wait_cycles($urandom_range(30, 60));
    first_error = NEVER;
    t = now() + 4;
    mask = '0;
    mask[group_bit(num_groups-1)] = 1'b1;
    flip_output(0, t, mask);
    core_reset(2 * delay + 2, e, t + delay);
    b = walk_start(e, 2 * delay + 2);
    expect_error(t + delay + 3, "mismatch in the cycle the reset request is seen");
    lb_ls_report::check(!vif.main_rst_n, now(), "main_rst_n after the reset request");
    wait_running();
    lb_ls_report::check(core_release == b + width + 3, now(), $sformatf(
                        "main_rst_n rose in cycle %0d, expected %0d", core_release, b + width + 3));
    lb_ls_report::check(!vif.err, now(), "the walk did not clear the error pair");
    read_expect(ADDR_STATUS, 32'h0000_0201, 32'h0000_0F0F, "STATUS after the walk");
    mark(MARK_MEET_MISMATCH_RESET);
    recover();
  endtask

  // A response in the response register in cycle s goes to both cores, one in s + 1 for a
  // request accepted up to s is discarded. The request accepted in s is handed over.
  // Interrupts are off, so that the core requests in every cycle.
  task response_and_reset();
    longint unsigned s;
    longint unsigned e;
    bit delivered_main;
    bit delivered_chk;
    bit next_given;
    bit next_discarded;
    bit accepted;
    bit handed;
    req_t request;
    system.ready_pct = 100;
    system.latency_min = 6;
    system.latency_max = 6;
    system.irq_pct = 0;
    wait_cycles($urandom_range(30, 60));
    s = NEVER;
    while (s == NEVER) begin
      after_edge();
      foreach (system.pending[i]) begin
        if (s == NEVER && system.pending[i].due >= now() + 4) s = system.pending[i].due + 1;
      end
    end
    first_error = NEVER;
    delivered_main = 1'b0;
    delivered_chk = 1'b0;
    next_given = 1'b0;
    next_discarded = 1'b0;
    accepted = 1'b0;
    handed = 1'b0;
    fork
      core_reset(2 * delay + 2, e, s - 2);
      begin
        at_cycle(s);
        for (int k = 0; k <= delay; k++) begin
          @(negedge vif.clk);
          if (k == 0) begin
            delivered_main = vif.main_rsp.rvalid;
            accepted = vif.main_req.valid && vif.main_rsp.ready;
            request = vif.main_req;
            next_given = vif.sys_rsp.rvalid;
          end
          if (k == 1) next_discarded = !vif.main_rsp.rvalid;
          if (k == delay) delivered_chk = vif.chk_rsp.rvalid;
        end
      end
      begin
        at_cycle(s + 1);
        repeat (delay + 20) begin
          @(negedge vif.clk);
          if (accepted && vif.sys_req.valid && vif.sys_rsp.ready && vif.sys_req == request) begin
            handed = 1'b1;
          end
        end
      end
    join
    lb_ls_report::check(e + 1 == s, s, "the reset request was not seen in the response cycle");
    lb_ls_report::check(delivered_main, s, "the response of cycle s did not reach the main core");
    lb_ls_report::check(delivered_chk, s + delay,
                        "the response of cycle s did not reach the checker");
    if (next_given) begin
      lb_ls_report::check(next_discarded, s + 1, "the response of cycle s + 1 was not discarded");
    end
    lb_ls_report::check(accepted, s, "no request accepted in cycle s at full rate");
    lb_ls_report::check(handed, s, "the request accepted in cycle s was not handed to the system");
    if (delivered_main && delivered_chk) mark(MARK_MEET_RESPONSE_RESET);
    if (accepted && handed) mark(MARK_MEET_ACCEPT_RESET);
    wait_running();
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 1;
  endtask

  // A sys_side parity error in cycle b: still contained after the walk, which runs and
  // releases the cores as usual
  task queue_error_at_walk_start();
    longint unsigned e;
    longint unsigned b;
    wait_cycles($urandom_range(30, 60));
    first_error = NEVER;
    core_reset(2 * delay + 2, e);
    b = walk_start(e, 2 * delay + 2);
    at_cycle(b);
    upset_side_once($urandom_range(0, SIDE_W - 1));
    expect_error(b + 1, "queue error in the cycle the walk starts");
    wait_running();
    lb_ls_report::check(core_release == b + width + 3, now(), $sformatf(
                        "main_rst_n rose in cycle %0d, expected %0d", core_release, b + width + 3));
    lb_ls_report::check(vif.err && !vif.main_rsp.ready, now(),
                        "not contained after a queue error in the walk's first cycle");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a queue error in cycle b");
    mark(MARK_MEET_ERROR_WALK_START);
    recover();
  endtask

  // A request seen in the last check cycle, after a failed walk: the cores stay in reset,
  // and DONE, PASS and FAIL_BIT keep the failed result until the next walk passes
  task reset_in_last_check();
    longint unsigned e;
    longint unsigned b;
    int unsigned i;
    wait_cycles($urandom_range(30, 60));
    i = $urandom_range(1, width - 2);
    core_reset(2 * delay + 2, e);
    b = walk_start(e, 2 * delay + 2);
    hold_diff_at(b, i, 1'b0);
    at_cycle(b + i + 4);
    free_diff(i);
    read_expect(ADDR_SELFTEST, 32'h1 | i << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03,
                "SELFTEST after the failed walk");
    core_reset(2, e);
    b = e + 4;
    fork
      core_reset_checked(2, e, b + width, 1'b0);
      begin
        at_cycle(b + width + 2);
        read_expect(ADDR_SELFTEST, 32'h1 | i << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03,
                    "SELFTEST after the walk stopped in its last check");
      end
    join
    read_expect(ADDR_SELFTEST, 32'h3 | i << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03,
                "SELFTEST after the walk that passed");
    mark(MARK_MEET_RESET_CHECK);
    recover();
  endtask

  // A request seen in the cycle of a failing check: the failure counts
  task reset_in_failing_check();
    longint unsigned e;
    longint unsigned e2;
    longint unsigned b;
    int unsigned i;
    logic slverr;
    wait_cycles($urandom_range(30, 60));
    first_error = NEVER;
    i = $urandom_range(0, width - 1);
    core_reset(2 * delay + 2, e);
    b = walk_start(e, 2 * delay + 2);
    hold_diff_at(b, i, 1'b0);
    at_cycle(b + i);
    fork
      core_reset_checked(3, e2, b + i, 1'b0);
      begin
        at_cycle(b + i + 3);
        free_diff(i);
      end
    join
    lb_ls_report::check(e2 + 1 == b + i + 2, now(), "the request was not seen in the check cycle");
    lb_ls_report::check(
        first_error == b + i + 3, now(), $sformatf(
        "error pair from cycle %0d, expected %0d after the failing check", first_error, b + i + 3));
    read_expect(ADDR_SELFTEST, 32'h3 | i << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03,
                "SELFTEST after the failing check and the walk that passed");
    read_expect(ADDR_STATUS, 32'h0000_0204, 32'h0000_0F0F, "STATUS after the walk that passed");
    mark(MARK_MEET_RESET_FAILED_CHECK);
    apb_write(ADDR_STATUS, 32'hF, slverr);
    first_error = NEVER;
  endtask

  task body();
    watchdog_limit = 60_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 1;
    power_on(3);
    for (int round = 0; round < 2; round++) begin
      mismatch_and_reset();
      response_and_reset();
      queue_error_at_walk_start();
      reset_in_last_check();
      reset_in_failing_check();
    end
    wait_cycles(50);
    drain();
  endtask

endclass
