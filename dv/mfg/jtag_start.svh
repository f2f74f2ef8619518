// JTAG starts against the pending POST, a busy run, an APB start and a POST retry

  localparam logic [STATUS_DR_W-1:0] STATUS_BUSY_REFUSED = 8'b0100_0001;

  // Write CTRL with START over JTAG and take its outcome from the next scan
  task automatic jtag_start_attempt(output lb_mfg_regacc_t reply);
    lb_mfg_regacc_t ignored;
    logic [31:0] ctrl;
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    regacc_scan(regacc_request(1'b1, ADDR_CTRL, ctrl), ignored);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
  endtask

  task automatic jtag_start();
    lb_prog_t prog;
    lb_mfg_regacc_t ignored;
    lb_mfg_regacc_t reply;
    logic [31:0] ctrl;
    logic [31:0] rdata;
    logic slverr;
    bit apb_won;
    int first_jtag;
    int last_apb;
    int overlap;
    int latency;
    watchdog_limit = 3_000_000;
    sb.check(CFG.post_enable, 0, "jtag_start needs the build with POST");

    // The clk domain is held in reset from the start, while the TAP is set up
    @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    reset_applied = 1'b1;
    reset_tap();
    jtag_ir(IR_REGACC);

    // A JTAG start in the first cycles in which the bridge serves again after the release
    // meets the pending POST
    for (int n = 0; n < 3; n++) begin
      int offset;
      offset = -SERVED_AFTER_RELEASE - (n == 0 ? 20 : n == 1 ? 12 : 6);
      @(posedge clk);
      #(0.3ns);
      rst_n = 1'b0;
      reset_applied = 1'b1;
      ctrl = 32'(1 << CTRL_START);
      fork
        regacc_scan(regacc_request(1'b1, ADDR_CTRL, ctrl), ignored);
        begin
          wait_from_update(offset);
          #(0.3ns);
          rst_n = 1'b1;
          reset_release_edge = edge_count + 1;
          reset_shadow();
          sb.arm(CFG.post, SRC_POST);
          window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      sb.check(reply.result == RESULT_REFUSED && reply.write && reply.addr == ADDR_CTRL[11:2],
               edge_count, $sformatf("JTAG start %0d cycles after the release: result %0d",
                                     -offset, reply.result));
      jtag_refused_expected = 1'b1;
      refused_known = 1'b1;
      abandoned_known = 1'b0;
      jtag_status_check(STATUS_BUSY_REFUSED);
      apb_write(ADDR_CTRL, 32'(1 << CTRL_START));
      wait_run();
      apb_read_check(ADDR_STATUS);
    end

    // A JTAG start alone, then JTAG and APB starts refused while it runs
    prog = random_program(1, 1);
    prog.shift_div = 5'd16;
    prog.patterns = 16'd4;
    prog.intervals = 4'd2;
    write_program(prog);
    start_jtag();
    jtag_status_check(8'b0100_0001);
    jtag_write(ADDR_CTRL, 32'(1 << CTRL_START));
    jtag_refused_expected = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_START));
    jtag_status_check(STATUS_BUSY_REFUSED);
    sb.check(sb.busy(), edge_count, "the JTAG run ended before the refused starts");
    wait_run();
    sb.check(sb.result.length == run_cycles(prog), edge_count, "run length");
    apb_read_check(ADDR_STATUS);
    jtag_status_check(8'h7F);

    // JTAG against APB start, the APB access swept across the JTAG one: exactly one wins
    prog = random_program(1, 1);
    prog.shift_div = 5'd2;
    if (prog.window[0]) prog.window = prog.window + 1;
    write_program(prog);
    jtag_write_latency(COLLISION_TARGET, latency);
    first_jtag = 1000;
    last_apb = -1000;
    for (int offset = latency > 4 ? latency - 14 : -10; offset <= latency + 8; offset++) begin
      ctrl = regs.value(ADDR_CTRL);
      ctrl[CTRL_START] = 1'b1;
      expect_run(regs.prog, SRC_JTAG, null);
      fork
        regacc_scan(regacc_request(1'b1, ADDR_CTRL, ctrl), ignored);
        begin
          @(u_jtag.exit1_dr_entered);
          wait_cycles(UPDATE_CYCLES + offset - 2);
          u_apb.transfer(1'b1, ADDR_CTRL, ctrl, 4'hF, rdata, slverr);
          apb_won = !slverr;
          if (apb_won) sb.result.source = SRC_APB;
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      sb.check(reply.result == (apb_won ? RESULT_REFUSED : RESULT_DONE), edge_count,
               $sformatf("start collision at %0d: APB %s, JTAG result %0d", offset,
                         apb_won ? "accepted" : "refused", reply.result));
      if (apb_won) last_apb = offset;
      else if (first_jtag == 1000) first_jtag = offset;
      jtag_refused_expected = apb_won;
      run_accepted();
      wait_run();
      sb.check(sb.result.length == run_cycles(prog), edge_count, "run length");
      apb_read_check(ADDR_STATUS);
      jtag_status_check(8'h7F);
    end
    // With the metastability model on, a late first flop can move the JTAG access one cycle
    // later at one point than at the next, so the winners may overlap by one offset
    overlap = $test$plusargs("lb_sync_random") ? 1 : 0;
    sb.check(last_apb <= first_jtag + overlap && last_apb >= (latency > 4 ? latency - 14 : -10) &&
             first_jtag <= latency + 8,
             edge_count,
             $sformatf("start collision: APB won up to %0d, JTAG from %0d", last_apb, first_jtag));
    $display("%0d: start collision, JTAG start won from offset %0d", edge_count, first_jtag);

    // A POST that timed out waits for its retry, and JTAG and APB starts are refused
    u_pmu.grant_enable = 1'b0;
    reset_block(5);
    sb.arm(CFG.post, SRC_POST);
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    @(posedge clk iff pmu_req);
    @(posedge clk iff !pmu_req);
    $display("%0d: POST timed out, retry pending", edge_count);
    jtag_start_attempt(reply);
    sb.check(reply.result == RESULT_REFUSED, edge_count,
             $sformatf("JTAG start in the retry delay: result %0d", reply.result));
    jtag_refused_expected = 1'b1;
    refused_known = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_START));
    jtag_status_check(STATUS_BUSY_REFUSED | 8'b0010_0000);
    apb_read_check(ADDR_STATUS, 32'h0000_0101);
    sb.check(!pmu_req, edge_count, "retry before its delay");
    u_pmu.grant_enable = 1'b1;
    wait_run();
    apb_read_check(ADDR_STATUS);
  endtask
