// Random legal programs written over APB and started back to back

  task automatic apb_run();
    lb_prog_t prog;
    int unsigned programs;
    logic [APB_ADDR_W-1:0] unmapped[7] = '{12'h00C, 12'h040, 12'h0FC, 12'h18C, 12'h1BC, 12'h240,
                                           12'hFFC};
    programs = 6;
    watchdog_limit = 4_000_000;
    sb.check(!CFG.post_enable, 0, "apb_run needs the build without POST");
    reset_block(5);

    // Served in the first cycle after the release, while the CUT leaves reset
    fork
      check_release_without_post();
      begin
        apb_read_check(ADDR_ID);
        apb_read_check(ADDR_STATUS);
        apb_read_check(ADDR_CTRL);
      end
    join
    read_program();
    foreach (unmapped[i]) begin
      apb_read_check(unmapped[i]);
      apb_write(unmapped[i], '1);
    end
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    for (int n = 0; n < programs; n++) begin
      prog = random_program(3, 4);
      $display("%0d: program %0d: %s", edge_count, n, describe(prog));

      // Random goldens first, so the model predicts the fail map
      write_program(prog);
      read_program();
      start_apb();

      // Locked while busy, CTRL without START still taken
      apb_write(ADDR_SHIFT, 32'h0001_0040);
      apb_write(ADDR_GOLDEN, '0);
      apb_write(ADDR_STATUS, 32'h0000_0082);
      apb_write(ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN));
      apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
      apb_read_check(ADDR_STATUS);
      apb_read_check(ADDR_COUNT);
      wait_run();
      sb.check(sb.result.length == run_cycles(prog), edge_count, "run length");
      apb_read_check(ADDR_STATUS);

      // Then the model's signatures as goldens: a passing run
      for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
      run_program(prog);
      sb.check(sb.result.pass, edge_count, "second run with the model's signatures did not pass");
    end
  endtask
