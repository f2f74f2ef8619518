// Reset of the clk domain at random points of a run, with APB traffic across it

  task automatic reset_run();
    lb_prog_t prog;
    longint unsigned delay;
    logic [31:0] rdata;
    logic slverr;
    watchdog_limit = 2_000_000;
    sb.check(!CFG.post_enable, 0, "reset_run needs the build without POST");
    reset_block(5);
    check_release_without_post();
    for (int n = 0; n < 8; n++) begin
      apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
      prog = random_program(2, 2);
      write_program(prog);
      start_apb();
      delay = $urandom_range(1, int'(run_cycles(prog)) + 60);
      $display("%0d: program %0d, reset %0d cycles after the start: %s", edge_count, n, delay,
               describe(prog));
      wait_cycles(delay);

      // A read that begins in reset completes only after the release
      fork
        reset_block($urandom_range(1, 8));
        begin
          wait_cycles(3);
          @(negedge clk);
          sb.check(!rst_n && !apb_rsp.pready && !pmu_req && iso_active && !cut_req.rst_n &&
                   !cut_req.test_mode && !cut_req.clk_en_core && !cut_req.clk_en_half &&
                   !cut_req.se && !cut_req.so_gate && cut_req.si == '0, edge_count,
                   "outputs not forced by the reset");
          u_apb.transfer(1'b0, ADDR_STATUS, '0, '0, rdata, slverr);
        end
      join
      sb.check(u_apb.access_cycle == reset_release_edge && !slverr && rdata == '0, edge_count,
               $sformatf("read across the reset ended in cycle %0d with %h, release at edge %0d",
                         u_apb.access_cycle, rdata, reset_release_edge));
      check_release_without_post();
      read_program();
      apb_read_check(ADDR_STATUS);
      apb_read_check(ADDR_CTRL);
    end

    // Back to normal
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    run_program(random_program(2, 2));
  endtask
