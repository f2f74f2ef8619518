// A corrupted golden signature: FAIL, the fail lock, then release by a passing run

  task automatic failing_run();
    lb_prog_t prog;
    longint unsigned passing_length;
    watchdog_limit = 2_000_000;
    sb.check(!CFG.post_enable, 0, "failing_run needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // Four intervals of two patterns; the first run learns the signatures
    prog = CFG.post;
    prog.patterns = 16'd2;
    prog.intervals = 4'd4;
    prog.golden = '0;
    $display("%0d: program %s", edge_count, describe(prog));
    run_program(prog);
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];

    // Correct goldens: a pass, and the length of a passing run
    run_program(prog);
    sb.check(sb.result.pass && !sb.lock, edge_count, "run with correct goldens did not pass");
    passing_length = sb.result.length;

    // GOLDEN[2] with one bit flipped
    prog.golden[2][17] = !prog.golden[2][17];
    run_program(prog);
    sb.check(sb.result.fail && sb.result.fail_map == 8'b0000_0100, edge_count,
             $sformatf("fail map %b, expected interval 2 only", sb.result.fail_map));
    sb.check(sb.result.length == passing_length, edge_count, "failing run length differs");
    sb.check(fail_lock && iso_active && !pmu_req && stim_out == CFG.stim_safe[STIM_W-1:0],
             edge_count, "fail lock, isolation or pmu_req wrong after the failing run");
    wait_cycles(200);
    sb.check(fail_lock && iso_active, edge_count, "fail lock not held");
    apb_read_check(ADDR_STATUS);

    // Corrected: the passing run releases the lock
    prog.golden[2][17] = !prog.golden[2][17];
    run_program(prog);
    sb.check(sb.result.pass && !fail_lock && !iso_active, edge_count,
             "passing run did not release the fail lock");
    sb.check(sb.result.length == passing_length, edge_count, "passing run length differs");
  endtask
