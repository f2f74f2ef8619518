// Random legal programs with APB reads and refused writes during the run and random grant delays

  // STATUS while a run is in progress: busy, nothing of the new result before DONE, the lock
  // kept from an earlier run and the fail map a subset of the model's mismatches so far
  task automatic status_in_run();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [NUM_INTERVALS-1:0] mismatches;
    logic slverr;
    bit lock_before;
    lock_before = sb.lock;
    u_apb.transfer(1'b0, ADDR_STATUS, '0, '0, rdata, slverr);
    expected = status_expected();
    sb.check(!slverr && (rdata & 32'h0000_F7BF) == (expected & 32'h0000_F7BF), edge_count,
             $sformatf("STATUS %h during the run, expected %h in bits 0000F7BF", rdata, expected));
    mismatches = sb.state == SB_RUN ? sb.run.fail_map : '0;
    sb.check(!lock_before || rdata[6], edge_count, "STATUS.LOCK of an earlier run lost");
    sb.check(!rdata[6] || lock_before || mismatches != '0, edge_count,
             "STATUS.LOCK with no mismatch in this or an earlier run");
    sb.check((rdata[23:16] & ~mismatches) == '0, edge_count,
             $sformatf("STATUS.FAIL_MAP %b, model mismatches so far %b", rdata[23:16], mismatches));
  endtask

  // Bus traffic until the run is close to its end
  task automatic traffic_in_run();
    logic [APB_ADDR_W-1:0] list[$];
    lb_tb_regs::program_addresses(list);
    forever begin
      if (!sb.busy()) break;
      if (sb.state == SB_RUN && sb.run.t + 64 > sb.run.done_cycle) break;
      case ($urandom_range(0, 5))
        0, 1: status_in_run();
        2, 3: apb_read_check(list[$urandom_range(0, list.size()-1)]);
        4: apb_write(list[$urandom_range(0, list.size()-1)], $urandom());
        default: apb_read_check(ADDR_ID);
      endcase
      wait_cycles($urandom_range(0, 40));
    end
  endtask

  task automatic random_range();
    lb_prog_t prog;
    int unsigned programs;
    int unsigned passes;
    watchdog_limit = 20_000_000;
    if (!$value$plusargs("programs=%d", programs)) programs = 40;
    sb.check(!CFG.post_enable, 0, "random_range needs a build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    passes = 0;
    for (int n = 0; n < int'(programs); n++) begin
      // Every third run repeats the one before with the model's signatures as goldens
      if (n % 3 == 2) begin
        for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
      end else begin
        prog = random_program(4, 4);

        // A load shorter than the CUT's longest chain leaves cells with state from earlier
        // patterns, so only a full load repeats its signatures
        if (n % 3 == 1) prog.shift_len = LEN_W'(MAX_CHAIN_LEN);
      end
      u_pmu.grant_min = $urandom_range(1, 8);
      u_pmu.grant_max = u_pmu.grant_min + $urandom_range(0, 300);
      u_pmu.release_max = $urandom_range(0, 30);
      $display("%0d: random %0d, grant after %0d to %0d: %s", edge_count, n, u_pmu.grant_min,
               u_pmu.grant_max, describe(prog));
      write_program(prog);
      start_apb();
      fork
        traffic_in_run();
        wait_run();
      join
      sb.check(sb.result.length == run_cycles(prog), edge_count,
               $sformatf("run length %0d, formula %0d", sb.result.length, run_cycles(prog)));
      apb_read_check(ADDR_STATUS);
      if (sb.result.pass) passes++;
      if (n % 3 == 2) sb.check(sb.result.pass, edge_count, "repeated run did not pass");
      wait_cycles($urandom_range(0, 50));
    end
    $display("%0d runs, %0d passed", sb.runs, passes);
    sb.check(sb.runs == programs, edge_count, $sformatf("%0d runs completed", sb.runs));
    sb.check(u_timing.windows != 0, edge_count, "the timing checks saw no capture window");
  endtask
