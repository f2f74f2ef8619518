// PMU aborts before the grant and at random points of short runs

  task automatic abort_run();
    lb_prog_t prog;
    longint unsigned load_cycles;
    longint unsigned exit_cycle;
    longint unsigned target;
    int unsigned pattern;
    watchdog_limit = 3_000_000;
    sb.check(!CFG.post_enable, 0, "abort_run needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    for (int n = 0; n < 24; n++) begin
      prog = random_program(2, 3);
      load_cycles = longint'(prog.shift_len) * prog.shift_div;
      exit_cycle = T_ENTRY + longint'(prog.patterns) * prog.intervals *
                   (load_cycles + prog.window) + load_cycles;
      pattern = $urandom_range(0, int'(prog.patterns) * int'(prog.intervals) - 1);

      // The abort edge comes abort_after cycles after the grant edge, and cycle 0 three or
      // four cycles after the grant edge
      u_pmu.grant_enable = n % 4 != 0;
      u_pmu.abort_request = 1'b1;
      case (n % 4)
        0: target = $urandom_range(2, 30);
        1: target = $urandom_range(8, 60);
        2: target = T_ENTRY + pattern * (load_cycles + prog.window) + load_cycles +
                    prog.se_lead + 2 + $urandom_range(0, int'(prog.core_pulses) +
                                                         int'(prog.stagger) +
                                                         2 * int'(prog.half_pulses) + 1);
        default: target = $urandom_range(8, int'(exit_cycle) - 8);
      endcase
      u_pmu.abort_after = target;
      $display("%0d: program %0d, abort %0d cycles after the %s: %s", edge_count, n, target,
               n % 4 == 0 ? "request" : "grant", describe(prog));
      write_program(prog);
      start_apb();
      wait_run();
      u_pmu.abort_request = 1'b0;
      u_pmu.grant_enable = 1'b1;
      wait_cycles(8);
      sb.check(sb.result.aborted && !pmu_req, edge_count, "run not aborted");
      apb_read_check(ADDR_STATUS, sb.result.aborted ? 32'hFFFF_FFF7 : '1);
      wait_cycles(20);
    end
  endtask
