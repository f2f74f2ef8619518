// Resets of the clk domain in every phase of a run and in mid-APB transfers, the outputs
// forced asynchronously, and an access in the first cycle after the release

  int unsigned reset_forced_checks;

  // Reset asserted offset after rising edge cycle, the forced outputs checked between edges,
  // and released after cycles; both PMU pins fall while it is held
  task automatic reset_at(longint unsigned cycle, realtime offset, int unsigned cycles);
    lb_tb_trace_t entry;
    until_edge(cycle);
    #(offset);
    rst_n = 1'b0;
    reset_applied = 1'b1;
    #(0.05ns);
    entry = trace_now();
    sb.check(!entry.cut.rst_n && !entry.cut.test_mode && !entry.cut.se && !entry.cut.so_gate &&
             !entry.cut.clk_en_core && !entry.cut.clk_en_half && entry.cut.si == '0 &&
             entry.iso_active && entry.stim_safe && !entry.pmu_req && !apb_rsp.pready,
             edge_count, $sformatf({"outputs not forced at once by the reset: %s, ",
                                    "isolation %0b, pmu_req %0b, pready %0b"},
                                   show(entry.cut), entry.iso_active, entry.pmu_req,
                                   apb_rsp.pready));
    reset_forced_checks++;
    u_pmu.drive_grant(1'b0);
    u_pmu.drive_abort(1'b0);
    wait_cycles(cycles);
    #(0.1ns + 0.1ns * real'($urandom_range(0, 17)));
    rst_n = 1'b1;
    reset_release_edge = edge_count + 2;
    regs = new(CFG.post);
    busy_expected = CFG.post_enable;
    post_pending_expected = CFG.post_enable;
    done_expected = 1'b0;
    missed_tick_expected = 1'b0;
    err_expected = ERR_NONE;
  endtask

  // After a release without POST: registers, STATUS and the lock at their reset values
  task automatic check_after_reset();
    check_release_without_post();
    sb.check(!fail_lock && !irq, edge_count, "lock or irq after the reset");
    read_program();
    apb_read_check(ADDR_STATUS);
    apb_read_check(ADDR_CTRL);
  endtask

  // pready low in the cycle before the release and high in the first cycle after it, for an
  // access phase held across the release
  task automatic check_ready_at_release();
    sb.check(u_apb.access_cycle == reset_release_edge && !trace_at(reset_release_edge - 1).pready &&
             trace_at(reset_release_edge).pready, edge_count,
             $sformatf("access across the reset ended in cycle %0d, release at edge %0d",
                       u_apb.access_cycle, reset_release_edge));
  endtask

  task automatic field_resets();
    lb_prog_t prog;
    longint unsigned request;
    longint unsigned grant_edge;
    longint unsigned cycle0;
    longint unsigned target;
    longint unsigned load;
    longint unsigned exit_cycle;
    longint unsigned start;
    logic [31:0] rdata;
    logic [31:0] data;
    logic slverr;
    string phases[9] = '{"check", "grant wait", "entry", "shift", "capture", "exit re-reset",
                         "exit isolation hold", "abort re-reset", "idle with the lock"};
    reset_block(5);
    check_release_without_post();
    prog = short_program(2, 1, 3);
    load = longint'(prog.shift_len) * prog.shift_div;
    exit_cycle = T_ENTRY + 2 * (load + prog.window) + load;
    u_pmu.manual = 1'b1;

    // A reset in each phase of a run
    foreach (phases[n]) begin
      apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
      if (n == 8) prog.golden[0] = ~prog.golden[0];
      write_program(prog);
      if (n == 0) begin
        learn_goldens(prog);
      end
      start_apb();
      start = start_cycle;
      case (n)
        0: target = start + 6;
        1: begin
          wait_level(TR_REQ, 1'b1, 100, request);
          target = request + 10;
        end
        default: begin
          grant_request(n == 8 ? 2 : $urandom_range(1, 9), request, grant_edge);
          wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
          case (n)
            2: target = cycle0 + 10;
            3: target = cycle0 + T_ENTRY + 77;
            4: target = cycle0 + T_ENTRY + load + prog.se_lead;
            5: target = cycle0 + exit_cycle + 2;
            6: target = cycle0 + exit_cycle + prog.rereset + 2;
            7: begin
              drive_pin(cycle0 + 200, early_offset(), 1'b0, 1'b1);
              target = cycle0 + 206;
            end
            default: begin
              release_pins(1);
              wait_run();
              sb.check(fail_lock && iso_active, edge_count, "failing run set no lock");
              target = edge_count + 20;
            end
          endcase
        end
      endcase
      $display("%0d: reset in the %s, at cycle %0d", edge_count, phases[n], target);
      reset_at(target, n % 2 == 0 ? 0.3ns : 1.3ns, 2 + n % 4);
      check_after_reset();
      if (n == 8) prog.golden[0] = ~prog.golden[0];
    end

    // Resets in mid-APB transfers: in the setup phase and early in the access phase, so the
    // access completes after the release, and late in the access phase, so the write is lost
    $display("%0d: resets in mid-APB transfers", edge_count);
    for (int n = 0; n < 3; n++) begin
      data = 32'h0002_00F0 | n;
      @(posedge clk);
      start = edge_count;
      fork
        u_apb.transfer(1'b1, ADDR_SHIFT, data, 4'hF, rdata, slverr);
        reset_at(n == 0 ? start + 1 : start + 2, n == 2 ? 1.3ns : 0.3ns, 2);
      join
      if (n < 2) begin
        check_ready_at_release();
        sb.check(!slverr, edge_count, "write completed after the release refused");
        regs.store(ADDR_SHIFT, data);
      end else begin
        sb.check(u_apb.access_cycle == start + 2 && !slverr, edge_count,
                 "write before the reset did not complete in its access cycle");
      end
      check_after_reset();
    end

    // Accesses in the first cycle after the release: a write, then a read
    $display("%0d: accesses in the first cycle after the release", edge_count);
    for (int n = 0; n < 2; n++) begin
      @(posedge clk);
      reset_at(edge_count + 1, 0.4ns, 3);
      u_apb.transfer(n == 0, n == 0 ? ADDR_HOLD : ADDR_ID, 32'h0000_0009, 4'hF, rdata, slverr);
      sb.check(u_apb.access_cycle == reset_release_edge && trace_at(reset_release_edge).pready &&
               !slverr, edge_count,
               $sformatf("access in the first cycle after the release: cycle %0d, pslverr %0b",
                         u_apb.access_cycle, slverr));
      if (n == 0) regs.store(ADDR_HOLD, 32'h0000_0009);
      else sb.check(rdata == (ID_VALUE | 32'(CFG.mfg)), edge_count, "ID read wrong");
      check_after_reset();
    end
  endtask

  task automatic post_resets();
    longint unsigned request_delay;
    longint unsigned request;
    longint unsigned cycle0;
    longint unsigned target;
    longint unsigned release_edge;
    logic [31:0] rdata;
    logic slverr;
    string phases[6] = '{"check", "grant wait", "entry", "shift", "capture", "abort re-reset"};
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    u_pmu.manual = 1'b1;
    reset_block(5);
    sb.arm(CFG.post, SRC_POST);
    release_edge = reset_release_edge;
    wait_level(TR_REQ, 1'b1, 200, request);
    request_delay = request - release_edge;
    foreach (phases[n]) begin
      case (n)
        0: begin
          // A first reset while the grant is awaited, then one in the check of the next POST
          reset_at(request + 2, 0.5ns, 2);
          sb.arm(CFG.post, SRC_POST);
          target = reset_release_edge + 8;
        end
        1: begin
          wait_level(TR_REQ, 1'b1, 200, request);
          target = request + 10;
        end
        default: begin
          wait_level(TR_REQ, 1'b1, 200, request);
          drive_pin(request + 2, early_offset(), 1'b1, 1'b1);
          wait_level(TR_TEST_MODE, 1'b1, 64, cycle0);
          case (n)
            2: target = cycle0 + 7;
            3: target = cycle0 + T_ENTRY + 301;
            4: target = cycle0 + T_ENTRY + 256 * 4 + 4;
            default: begin
              drive_pin(cycle0 + 150, early_offset(), 1'b0, 1'b1);
              target = cycle0 + 157;
            end
          endcase
        end
      endcase
      $display("%0d: reset of the POST in the %s, at cycle %0d", edge_count, phases[n], target);
      reset_at(target, n % 2 == 0 ? 1.3ns : 0.3ns, 2 + n % 3);
      sb.arm(CFG.post, SRC_POST);
      release_edge = reset_release_edge;

      // First cycle after the release: the read shows POST pending, a write is refused
      u_apb.transfer(n % 2 == 1, n % 2 == 1 ? ADDR_HOLD : ADDR_STATUS, 32'h0000_0003, 4'hF, rdata,
                     slverr);
      sb.check(u_apb.access_cycle == release_edge, edge_count,
               $sformatf("access meant for the first cycle after the release in %0d",
                         u_apb.access_cycle));
      if (n % 2 == 1) begin
        sb.check(slverr, edge_count, "write accepted while POST was pending");
      end else begin
        sb.check(!slverr && rdata == 32'(1 << ST_BUSY | 1 << ST_POST_PENDING), edge_count,
                 $sformatf("STATUS %h in the first cycle after the release", rdata));
      end
      wait_level(TR_REQ, 1'b1, 200, request);
      sb.check(request == release_edge + request_delay && post_held(release_edge, request) &&
               !fail_lock, edge_count,
               $sformatf("POST after the reset: request in cycle %0d, expected %0d", request,
                         release_edge + request_delay));
    end
    reset_block(3);
    wait_cycles(10);
  endtask

  task automatic reset_cases();
    watchdog_limit = 2_000_000;
    reset_forced_checks = 0;
    if (CFG.post_enable) post_resets();
    else field_resets();
    $display("%0d resets with the forced outputs checked", reset_forced_checks);
  endtask
