// Register access over JTAG: every register class, the lock, resets in mid-access and
// collisions with APB

  localparam logic [APB_ADDR_W-1:0] TAP_RESET_TARGET = 12'h128;
  localparam logic [APB_ADDR_W-1:0] CLK_RESET_TARGET = 12'h148;
  localparam logic [APB_ADDR_W-1:0] FIRST_CYCLE_TARGET = 12'h030;
  localparam logic [APB_ADDR_W-1:0] COLLISION_TARGET = 12'h16C;

  // A value that differs from the old one in every byte, so a partial write would show
  function automatic logic [31:0] fresh_value(logic [31:0] old, logic [31:0] mask = '1);
    logic [31:0] flip;
    flip = $urandom();
    for (int b = 0; b < 4; b++) if (flip[8*b+:8] == 0) flip[8*b] = 1'b1;
    return (old ^ flip) & mask;
  endfunction

  // Bits that a register keeps, from the shadow
  function automatic logic [31:0] register_mask(logic [APB_ADDR_W-1:0] addr);
    lb_mfg_regs probe;
    probe = new(CFG.post);
    probe.store(addr, '1);
    return probe.value(addr);
  endfunction

  // Clk cycles from the Exit1-DR edge to about the Update-DR edge, and a clk-domain reset
  // that lasts over two tck periods
  localparam int UPDATE_CYCLES = 22;
  localparam int RESET_HOLD = 60;

  // Clk cycles after the release of a clk-domain reset beyond which an Update-DR is served:
  // 5 tck plus 6 clk periods, rounded up
  localparam int SERVED_AFTER_RELEASE = 119;

  // A release ahead of Exit1-DR is timed from EARLY_TCK tck periods before it, which is
  // about EARLY_CYCLES clk cycles
  localparam int EARLY_TCK = 6;
  localparam int EARLY_CYCLES = 135;

  // Waits, alongside a REGACC scan, until offset clk cycles after its Update-DR edge
  task automatic wait_from_update(int offset);
    if (UPDATE_CYCLES + offset >= 0) begin
      @(u_jtag.exit1_dr_entered);
      wait_cycles(UPDATE_CYCLES + offset);
    end else begin
      wait (u_jtag.state == SHIFT_DR);
      repeat (REGACC_W - EARLY_TCK) @(posedge tck);
      wait_cycles(UPDATE_CYCLES + offset + EARLY_CYCLES);
    end
  endtask

  // Clk cycles from the Update-DR edge of a JTAG write to the first APB read that returns
  // the new value, to place the collision sweeps around the cycle the write is done in
  task automatic jtag_write_latency(logic [APB_ADDR_W-1:0] addr, output int cycles);
    logic [31:0] value;
    logic [31:0] rdata;
    logic slverr;
    lb_mfg_regacc_t ignored;
    longint unsigned update_edge;
    longint unsigned seen_edge;
    value = fresh_value(regs.value(addr));
    seen_edge = 0;
    fork
      regacc_scan(regacc_request(1'b1, addr, value), ignored);
      begin
        @(u_jtag.update_dr_entered);
        update_edge = edge_count;
        for (int i = 0; i < 200 && seen_edge == 0; i++) begin
          u_apb.transfer(1'b0, addr, '0, '0, rdata, slverr);
          if (rdata == value) seen_edge = u_apb.access_cycle;
        end
      end
    join
    u_jtag.idle(JTAG_IDLE);
    sb.check(seen_edge != 0, edge_count, "JTAG write never seen over APB");
    regs.store(addr, value);
    cycles = int'(seen_edge - update_edge);
    $display("%0d: a JTAG write is seen over APB %0d cycles after the Update-DR edge", edge_count,
             cycles);
  endtask

  // Every register class: program registers, CTRL, STATUS, ID, the added ones, unmapped
  task automatic regacc_classes();
    logic [APB_ADDR_W-1:0] list[$];
    logic [31:0] data;
    lb_mfg_regs::mfg_program_addresses(list);
    foreach (list[i]) begin
      data = $urandom();
      if (list[i] == ADDR_MODE) data = 32'h1;
      jtag_write(list[i], data);
      jtag_read_check(list[i]);
      apb_read_check(list[i]);
    end
    jtag_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN) | 32'hFFFF_FFF8);
    jtag_read_check(ADDR_CTRL);
    apb_read_check(ADDR_CTRL);
    jtag_write(ADDR_CTRL, '0);
    jtag_read_check(ADDR_STATUS);
    jtag_read_check(ADDR_ID);
    jtag_write(ADDR_ID, 32'h1234_5678);
    jtag_read_check(ADDR_ID);
    jtag_write(ADDR_SIG + 12'h014, 32'hDEAD_BEEF);
    jtag_read_check(ADDR_SIG + 12'h014);
    apb_read_check(ADDR_SIG + 12'h014);
    foreach (UNMAPPED[i]) begin
      jtag_read_check(UNMAPPED[i]);
      jtag_write(UNMAPPED[i], '1);
    end
    read_program();
    regacc_busy();
    regacc_busy_read();

    // Back to a legal program
    write_program(CFG.post);
  endtask

  // A capture three tck periods after an update finds the access in flight. The update of
  // that second scan comes long after the first access is done, so it is a normal write.
  task automatic regacc_busy();
    lb_mfg_regacc_t reply;
    logic [JTAG_DR_W-1:0] ignored;
    logic [JTAG_DR_W-1:0] bits;
    logic [31:0] value;
    value = fresh_value(regs.value(ADDR_TIMER_PERIOD));
    if (ir_loaded != IR_REGACC) jtag_ir(IR_REGACC);
    u_jtag.dr_scan_pair(REGACC_W, JTAG_DR_W'(regacc_request(1'b1, ADDR_TIMER_PERIOD, value)),
                        JTAG_DR_W'(regacc_request(1'b1, ADDR_RETRY_DELAY, 32'h0000_0BAD)),
                        ignored, bits);
    reply = bits[REGACC_W-1:0];
    sb.check(reply.result == RESULT_BUSY && reply.write &&
             reply.addr == ADDR_TIMER_PERIOD[APB_ADDR_W-1:2], edge_count,
             $sformatf("capture right after an update: result %0d for %h", reply.result,
                       {reply.addr, 2'b00}));
    regs.store(ADDR_TIMER_PERIOD, value);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_DONE && reply.write &&
             reply.addr == ADDR_RETRY_DELAY[APB_ADDR_W-1:2] && reply.data == 32'h0000_0BAD,
             edge_count, $sformatf("second write of the pair: result %0d for %h data %h",
                                   reply.result, {reply.addr, 2'b00}, reply.data));
    regs.store(ADDR_RETRY_DELAY, 32'h0000_0BAD);
    apb_read_check(ADDR_TIMER_PERIOD);
    apb_read_check(ADDR_RETRY_DELAY);
  endtask

  // The same for a read, after a read of ID has left non-zero data in the bridge. A read
  // captures zero data while busy.
  task automatic regacc_busy_read();
    lb_mfg_regacc_t reply;
    logic [JTAG_DR_W-1:0] ignored;
    logic [JTAG_DR_W-1:0] bits;
    jtag_read_check(ADDR_ID);
    if (ir_loaded != IR_REGACC) jtag_ir(IR_REGACC);
    u_jtag.dr_scan_pair(REGACC_W, JTAG_DR_W'(regacc_request(1'b0, ADDR_TIMER_PERIOD, '0)),
                        JTAG_DR_W'(regacc_request(1'b0, ADDR_RETRY_DELAY, '0)), ignored, bits);
    reply = bits[REGACC_W-1:0];
    sb.check(reply.result == RESULT_BUSY && !reply.write &&
             reply.addr == ADDR_TIMER_PERIOD[APB_ADDR_W-1:2] && reply.data == '0, edge_count,
             $sformatf("capture right after the update of a read: result %0d for %s %h data %h",
                       reply.result, reply.write ? "write" : "read", {reply.addr, 2'b00},
                       reply.data));
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_DONE && !reply.write &&
             reply.addr == ADDR_RETRY_DELAY[APB_ADDR_W-1:2] &&
             reply.data == read_expected(ADDR_RETRY_DELAY), edge_count,
             $sformatf("second read of the pair: result %0d for %s %h data %h, expected %h",
                       reply.result, reply.write ? "write" : "read", {reply.addr, 2'b00},
                       reply.data, read_expected(ADDR_RETRY_DELAY)));
  endtask

  // While a run is busy: writes refused except CTRL without START, reads served
  task automatic regacc_locked();
    lb_prog_t prog;
    prog = random_program(1, 1);
    prog.shift_div = 5'd16;
    prog.patterns = 16'd8;
    prog.intervals = 4'd2;
    write_program(prog);
    start_apb();
    wait_cycles(40);
    jtag_write(ADDR_SHIFT, 32'h0004_0100);
    jtag_write(ADDR_MODE, 32'h1);
    jtag_write(ADDR_COMP_MASK, '1);
    jtag_write(ADDR_GOLDEN + 12'h8, 32'h0);
    jtag_read_check(ADDR_COUNT);
    jtag_read_check(ADDR_STATUS, 32'hFF00_FFBF);
    jtag_write(ADDR_CTRL, 32'(1 << CTRL_START | 1 << CTRL_IRQ_EN));
    jtag_refused_expected = 1'b1;
    refused_known = 1'b1;
    jtag_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    jtag_write(ADDR_STATUS, 32'h0000_0082);
    jtag_write(ADDR_SIG, 32'h1);
    jtag_read_check(12'h048);
    jtag_write(12'h048, 32'h1);
    // LOCK can rise at an interval compare in the middle of the run
    jtag_status_check(8'h6F);
    sb.check(sb.busy(), edge_count, "the run ended before the locked accesses did");
    wait_run();
    jtag_status_check(8'h7F);
    jtag_write(ADDR_STATUS, 32'h0000_0002);
    jtag_status_check(8'h7F);
    apb_read_check(ADDR_STATUS);
    read_signatures(1'b0);
  endtask

  // trst_n at points of a write from the Update-DR edge on: the write is done whole or not
  // at all, and once it has certainly crossed to clk it is done
  task automatic regacc_tap_reset();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    logic slverr;
    lb_mfg_regacc_t ignored;
    lb_mfg_regacc_t reply;
    int unsigned done_count;
    done_count = 0;
    for (int delay = 0; delay <= 90; delay += 3) begin
      old_value = regs.value(TAP_RESET_TARGET);
      new_value = fresh_value(old_value);
      u_jtag.check_scan_end = 1'b0;
      fork
        regacc_scan(regacc_request(1'b1, TAP_RESET_TARGET, new_value), ignored);
        begin
          @(u_jtag.update_dr_entered);
          wait_cycles(delay);
          #(0.3ns);
          u_jtag.set_trst(1'b0);
          wait_cycles(50);
          #(0.3ns);
          u_jtag.set_trst(1'b1);
        end
      join
      u_jtag.check_scan_end = 1'b1;
      u_jtag.idle(4);
      u_jtag.expect_state(RUN_TEST_IDLE);
      ir_loaded = IR_IDCODE;
      forget_jtag_status();

      // RESULT reads 0 after the TAP reset
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      sb.check(reply.result == RESULT_DONE, edge_count,
               $sformatf("trst_n %0d cycles after Update-DR: result %0d", delay, reply.result));

      u_apb.transfer(1'b0, TAP_RESET_TARGET, '0, '0, rdata, slverr);
      sb.check(!slverr && (rdata == old_value || rdata == new_value), edge_count,
               $sformatf("trst_n %0d cycles after Update-DR: register %h, old %h new %h", delay,
                         rdata, old_value, new_value));
      sb.check(delay < 3 * UPDATE_CYCLES || rdata == new_value, edge_count,
               $sformatf("trst_n %0d cycles after Update-DR dropped a write that had crossed",
                         delay));
      if (rdata == new_value) begin
        regs.store(TAP_RESET_TARGET, new_value);
        done_count++;
      end
      read_program();
    end
    $display("%0d: TAP reset sweep, %0d of 31 writes done", edge_count, done_count);
  endtask

  // A clk-domain reset at points of a write, held for more than two tck periods: RESULT 3
  // while the write is in flight, and the write is never done, also not from the request
  // still high at the release. The first points write CTRL with START, so a start that is
  // performed late would show up as a run.
  task automatic regacc_clk_reset();
    logic [APB_ADDR_W-1:0] target;
    logic [31:0] new_value;
    lb_mfg_regacc_t ignored;
    lb_mfg_regacc_t reply;
    bit start_write;
    int unsigned abandoned;
    abandoned = 0;
    for (int delay = 0; delay <= 240; delay += 4) begin
      start_write = delay % 8 == 0 && delay <= 16;
      target = start_write ? ADDR_CTRL : CLK_RESET_TARGET;
      new_value = start_write ? 32'(1 << CTRL_START) : fresh_value(regs.value(target), 32'hFFFF);
      fork
        regacc_scan(regacc_request(1'b1, target, new_value), ignored);
        begin
          @(u_jtag.update_dr_entered);
          wait_cycles(delay);
          #(0.3ns);
          rst_n = 1'b0;
          wait_cycles(RESET_HOLD);
          #(0.3ns);
          rst_n = 1'b1;
          reset_release_edge = edge_count + 1;
          reset_shadow();
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      sb.check(reply.write && reply.addr == target[APB_ADDR_W-1:2] &&
               (reply.result == RESULT_ABANDONED ||
                (reply.result == RESULT_DONE && delay >= UPDATE_CYCLES - 2)), edge_count,
               $sformatf("clk reset %0d cycles after Update-DR of a write to %h: result %0d",
                         delay, target, reply.result));
      forget_jtag_status();
      if (reply.result == RESULT_ABANDONED && abandoned == 0) begin
        abandoned_seen  = 1'b1;
        abandoned_known = 1'b1;
        jtag_status_check();
        abandoned_known = 1'b0;
      end
      if (reply.result == RESULT_ABANDONED) abandoned++;
      settle_after_reset();
      apb_read_check(target);
      apb_read_check(ADDR_STATUS);
      if (delay % 40 == 0) begin
        jtag_write(CLK_RESET_TARGET + 12'h4, $urandom());
        apb_read_check(CLK_RESET_TARGET + 12'h4);
      end
    end
    $display("%0d: clk reset sweep, %0d of 61 writes abandoned", edge_count, abandoned);
  endtask

  // The clk-domain reset released at points around the Update-DR edge of a write: an update
  // taken well after the release is served, one taken in reset is abandoned, and the result
  // always says which
  task automatic regacc_first_cycle();
    logic [31:0] new_value;
    logic [31:0] rdata;
    logic slverr;
    lb_mfg_regacc_t ignored;
    lb_mfg_regacc_t reply;
    forget_jtag_status();
    for (int offset = -SERVED_AFTER_RELEASE - 20; offset <= 50; offset += 3) begin
      new_value = fresh_value(CFG.post.grant_timeout, 32'h00FF_FFFF);
      @(posedge clk);
      #(0.3ns);
      rst_n = 1'b0;
      fork
        regacc_scan(regacc_request(1'b1, FIRST_CYCLE_TARGET, new_value), ignored);
        begin
          wait_from_update(offset);
          #(0.3ns);
          rst_n = 1'b1;
          reset_release_edge = edge_count + 1;
          reset_shadow();
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      u_apb.transfer(1'b0, FIRST_CYCLE_TARGET, '0, '0, rdata, slverr);
      sb.check(reply.write && reply.addr == FIRST_CYCLE_TARGET[APB_ADDR_W-1:2] &&
               (reply.result == RESULT_DONE && rdata == new_value ||
                reply.result == RESULT_ABANDONED && rdata == 32'(CFG.post.grant_timeout)),
               edge_count,
               $sformatf("release %0d cycles from Update-DR: result %0d, register %h", offset,
                         reply.result, rdata));
      sb.check(offset >= -SERVED_AFTER_RELEASE || reply.result == RESULT_DONE, edge_count,
               $sformatf("write %0d cycles after the release not served", -offset));
      sb.check(offset <= 0 || reply.result == RESULT_ABANDONED, edge_count,
               $sformatf("write issued in reset (release %0d cycles after Update-DR) served",
                         offset));
      if (reply.result == RESULT_DONE) regs.store(FIRST_CYCLE_TARGET, new_value);
      settle_after_reset();
    end

    // Held in reset across a whole access: abandoned after the release, never performed
    rst_n = 1'b0;
    new_value = fresh_value(CFG.post.grant_timeout, 32'h00FF_FFFF);
    regacc_scan(regacc_request(1'b1, FIRST_CYCLE_TARGET, new_value), ignored);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    sb.check(reply.result == RESULT_BUSY || reply.result == RESULT_ABANDONED, edge_count,
             $sformatf("access in reset: result %0d", reply.result));
    #(0.3ns);
    rst_n = 1'b1;
    reset_release_edge = edge_count + 1;
    reset_shadow();
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_ABANDONED || reply.result == RESULT_DONE &&
             reply.addr == ADDR_ID[APB_ADDR_W-1:2], edge_count,
             $sformatf("after the release: result %0d for %h", reply.result, {reply.addr, 2'b00}));
    settle_after_reset();
    apb_read_check(FIRST_CYCLE_TARGET);

    // A read held in reset, after a read of ID has left non-zero data in the bridge. Until
    // tck sees the report withdrawn the read is busy, so the update of the scan that
    // captures it in reset is ignored and the next capture still shows the read.
    jtag_read_check(ADDR_ID);
    @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    regacc_scan(regacc_request(1'b0, FIRST_CYCLE_TARGET, '0), ignored);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    sb.check(reply.result == RESULT_BUSY && !reply.write &&
             reply.addr == FIRST_CYCLE_TARGET[APB_ADDR_W-1:2] && reply.data == '0, edge_count,
             $sformatf("read in reset: result %0d for %s %h data %h", reply.result,
                       reply.write ? "write" : "read", {reply.addr, 2'b00}, reply.data));
    #(0.3ns);
    rst_n = 1'b1;
    reset_release_edge = edge_count + 1;
    reset_shadow();

    // JTAG_IDLE is far beyond the 4 tck plus 6 clk periods in which tck sees the report
    // withdrawn, so this update is served
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_ABANDONED && !reply.write &&
             reply.addr == FIRST_CYCLE_TARGET[APB_ADDR_W-1:2] && reply.data == '0, edge_count,
             $sformatf("read in reset, after the release: result %0d for %s %h data %h",
                       reply.result, reply.write ? "write" : "read", {reply.addr, 2'b00},
                       reply.data));
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_DONE && !reply.write && reply.addr == ADDR_ID[APB_ADDR_W-1:2] &&
             reply.data == read_expected(ADDR_ID), edge_count,
             $sformatf("first read after the release: result %0d for %s %h data %h",
                       reply.result, reply.write ? "write" : "read", {reply.addr, 2'b00},
                       reply.data));
    settle_after_reset();

    // The TAP reset: an access from the first tck edge after trst_n rises, with APB traffic
    fork
      begin
        u_jtag.pulse_trst(2);
        u_jtag.step(1'b0);
        ir_loaded = IR_IDCODE;
        jtag_write(FIRST_CYCLE_TARGET, 32'h0012_3456);
      end
      begin
        @(posedge trst_n);
        apb_read_check(ADDR_ID);
        apb_read_check(FIRST_CYCLE_TARGET);
      end
    join
    jtag_read_check(FIRST_CYCLE_TARGET);
    apb_read_check(FIRST_CYCLE_TARGET);
  endtask

  // APB and JTAG on one register, the APB access swept across the JTAG one: every outcome
  // is one order or the other, and the order changes once
  task automatic regacc_collision();
    logic [31:0] apb_value;
    logic [31:0] jtag_value;
    logic [31:0] old_value;
    logic [31:0] rdata;
    logic slverr;
    lb_mfg_regacc_t ignored;
    lb_mfg_regacc_t reply;
    int first_after;
    int last_before;
    int latency;
    int low;
    int high;

    jtag_write_latency(COLLISION_TARGET, latency);
    low = latency > 2 ? latency - 16 : -14;
    high = latency + 8;

    // Write against write
    first_after = 1000;
    last_before = -1000;
    for (int offset = low; offset <= high; offset++) begin
      old_value = regs.value(COLLISION_TARGET);
      apb_value = fresh_value(old_value);
      jtag_value = fresh_value(apb_value);
      if (jtag_value == old_value) jtag_value = ~old_value;
      fork
        regacc_scan(regacc_request(1'b1, COLLISION_TARGET, jtag_value), ignored);
        begin
          @(u_jtag.exit1_dr_entered);
          wait_cycles(UPDATE_CYCLES + offset - 2);
          u_apb.transfer(1'b1, COLLISION_TARGET, apb_value, 4'hF, rdata, slverr);
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      u_apb.transfer(1'b0, COLLISION_TARGET, '0, '0, rdata, slverr);
      sb.check(reply.result == RESULT_DONE && (rdata == apb_value || rdata == jtag_value),
               edge_count,
               $sformatf("write collision at %0d: result %0d, register %h (APB %h, JTAG %h)",
                         offset, reply.result, rdata, apb_value, jtag_value));
      if (rdata == jtag_value) last_before = offset;
      else if (first_after == 1000) first_after = offset;
      regs.store(COLLISION_TARGET, rdata);
    end
    sb.check(last_before < first_after && last_before >= low && first_after <= high, edge_count,
             $sformatf("write collision: JTAG last at %0d, APB last from %0d", last_before,
                       first_after));
    $display("%0d: write collision, APB write last from offset %0d", edge_count, first_after);

    // JTAG read against an APB write
    first_after = 1000;
    last_before = -1000;
    for (int offset = low; offset <= high; offset++) begin
      old_value = regs.value(COLLISION_TARGET);
      apb_value = fresh_value(old_value);
      fork
        regacc_scan(regacc_request(1'b0, COLLISION_TARGET, '0), ignored);
        begin
          @(u_jtag.exit1_dr_entered);
          wait_cycles(UPDATE_CYCLES + offset - 2);
          u_apb.transfer(1'b1, COLLISION_TARGET, apb_value, 4'hF, rdata, slverr);
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      regs.store(COLLISION_TARGET, apb_value);
      sb.check(reply.result == RESULT_DONE && (reply.data == apb_value || reply.data == old_value),
               edge_count,
               $sformatf("read collision at %0d: result %0d, read %h (before %h, APB %h)",
                         offset, reply.result, reply.data, old_value, apb_value));
      if (reply.data == apb_value) last_before = offset;
      else if (first_after == 1000) first_after = offset;
    end
    sb.check(last_before < first_after && last_before >= low && first_after <= high, edge_count,
             $sformatf("read collision: APB write seen last at %0d, missed from %0d",
                       last_before, first_after));
    apb_read_check(COLLISION_TARGET);

    // Different registers: both done at every offset
    for (int offset = latency - 6; offset <= latency + 6; offset += 3) begin
      apb_value = $urandom();
      jtag_value = $urandom();
      fork
        regacc_scan(regacc_request(1'b1, COLLISION_TARGET + 12'h4, jtag_value), ignored);
        begin
          @(u_jtag.exit1_dr_entered);
          wait_cycles(UPDATE_CYCLES + offset - 2);
          apb_write(COLLISION_TARGET, apb_value);
        end
      join
      u_jtag.idle(JTAG_IDLE);
      regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
      u_jtag.idle(JTAG_IDLE);
      sb.check(reply.result == RESULT_DONE, edge_count, "write to a neighbour not done");
      regs.store(COLLISION_TARGET + 12'h4, jtag_value);
      apb_read_check(COLLISION_TARGET);
      apb_read_check(COLLISION_TARGET + 12'h4);
    end
  endtask

  task automatic regacc();
    watchdog_limit = 6_000_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();
    jtag_status_check();
    regacc_classes();
    regacc_locked();
    regacc_tap_reset();
    regacc_clk_reset();
    regacc_first_cycle();
    regacc_collision();
    jtag_status_check(8'h7F);
  endtask
