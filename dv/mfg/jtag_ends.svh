// JTAG starts that fail, pass, are aborted, time out and are refused by the check

  // Start over JTAG with the scoreboard paused, for an end that it does not model
  task automatic start_jtag_unscored();
    logic [31:0] ctrl;
    lb_mfg_regacc_t reply;
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    sb.paused = 1'b1;
    jtag_access(1'b1, ADDR_CTRL, ctrl, reply);
    sb.check(reply.result == RESULT_DONE, edge_count,
             $sformatf("JTAG start: result %0d", reply.result));
    jtag_refused_expected = 1'b0;
    refused_known = 1'b1;
    run_accepted();
  endtask

  // Poll STATUS over APB until DONE, and return it
  task automatic wait_done(longint unsigned limit, output logic [31:0] status);
    logic slverr;
    longint unsigned start;
    start = edge_count;
    do begin
      u_apb.transfer(1'b0, ADDR_STATUS, '0, '0, status, slverr);
    end while (!status[1] && edge_count < start + limit);
    sb.check(status[1], edge_count, "no DONE");
  endtask

  // Hand the outcome back to the scoreboard and the shadow
  task automatic resume_unscored(bit timeout, lb_err_e code);
    sb.state = SB_IDLE;
    sb.result.done = 1'b1;
    sb.result.pass = 1'b0;
    sb.result.fail = 1'b0;
    sb.result.aborted = 1'b0;
    sb.result.timeout = timeout;
    sb.result.fail_map = '0;
    sb.result.source = SRC_JTAG;
    sb.idle_known = 1'b1;
    sb.paused = 1'b0;
    busy_expected = 1'b0;
    done_expected = 1'b1;
    err_expected = code;
  endtask

  task automatic jtag_ends();
    lb_prog_t prog;
    lb_prog_t refused;
    logic [31:0] status;
    bit test_mode_seen;
    watchdog_limit = 2_000_000;
    sb.check(!CFG.post_enable, 0, "jtag_ends needs the build without POST");
    reset_block(5);
    reset_tap();
    settle_after_reset();
    jtag_ir(IR_REGACC);

    // Wrong goldens, then the model's signatures
    prog = random_program(3, 2);
    for (int k = 0; k < NUM_INTERVALS; k++) prog.golden[k] = {$urandom, $urandom};
    $display("%0d: program %s", edge_count, describe(prog));
    run_program(prog, SRC_JTAG);
    sb.check(sb.result.fail && !sb.result.aborted, edge_count, "JTAG run with wrong goldens");
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
    run_program(prog, SRC_JTAG);
    sb.check(sb.result.pass, edge_count, "JTAG run with the model's signatures did not pass");

    // Abort in mid-run
    u_pmu.abort_request = 1'b1;
    u_pmu.abort_after = 200;
    write_program(prog);
    start_jtag();
    wait_run();
    u_pmu.abort_request = 1'b0;
    sb.check(sb.result.aborted, edge_count, "JTAG run not aborted");
    wait_cycles(20);
    apb_read_check(ADDR_STATUS);

    // Grant timeout: no grant, the CUT not touched
    prog.grant_timeout = 24'd60;
    write_program(prog);
    u_pmu.grant_enable = 1'b0;
    test_mode_seen = 1'b0;
    status = '0;
    fork
      begin
        start_jtag_unscored();
        wait_done(4000, status);
      end
      while (!sb.paused || !status[1]) begin
        @(negedge clk);
        test_mode_seen |= cut_req.test_mode;
      end
    join
    u_pmu.grant_enable = 1'b1;
    sb.check(!test_mode_seen, edge_count, "test mode after a grant timeout");
    resume_unscored(1'b1, ERR_NONE);
    apb_read_check(ADDR_STATUS);
    wait_cycles(20);

    // Refused by the check: no power request
    refused = prog;
    refused.grant_timeout = '0;
    refused.window = WINDOW_W'(window_min(refused) - 1);
    sb.check(mfg_config_error(refused, CFG) == ERR_WINDOW, edge_count, "the model refuses no window");
    write_program(refused);
    start_jtag_unscored();
    wait_done(4000, status);
    sb.check(!pmu_req, edge_count, "power requested for a refused JTAG start");
    resume_unscored(1'b0, ERR_WINDOW);
    apb_read_check(ADDR_STATUS);
  endtask
