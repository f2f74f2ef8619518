// Common steps of the manufacturing tests, methods of the test class in lb_mfg_tb_top

  localparam int unsigned JTAG_IDLE = 32;
  localparam int unsigned JTAG_DR_W = 64;
  localparam int unsigned STATUS_AGE_TCK = 12;

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset of the clk domain, released a little after a rising edge
  task automatic reset_block(int unsigned cycles);
    @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    reset_applied = 1'b1;
    wait_cycles(cycles);
    #(0.3ns);
    rst_n = 1'b1;
    reset_release_edge = edge_count + 1;
    reset_shadow();
    if (resets_seen++ > 1) forget_jtag_status();
  endtask

  function automatic void reset_shadow();
    regs = new(CFG.post);
    busy_expected = CFG.post_enable;
    post_pending_expected = CFG.post_enable;
    done_expected = 1'b0;
    missed_tick_expected = 1'b0;
    err_expected = ERR_NONE;
  endfunction

  // TAP reset by trst_n, then Run-Test/Idle
  task automatic reset_tap();
    u_jtag.pulse_trst(2);
    u_jtag.step(1'b0);
    ir_loaded = IR_IDCODE;
    if (resets_seen++ > 1) forget_jtag_status();
  endtask

  // Expected pslverr (or RESULT 2) of a write
  function automatic bit write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                       logic [3:0] strb);
    if (!lb_mfg_regs::mfg_mapped(addr)) return 1'b1;
    if (addr == ADDR_CTRL) return strb[0] && data[CTRL_START] && busy_expected;
    return busy_expected;
  endfunction

  // Shadow update of an accepted write
  function automatic void store_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                      logic [3:0] strb);
    logic [31:0] merged;
    merged = (regs.value(addr) & ~lb_tb_regs::strobe_mask(strb)) |
             (data & lb_tb_regs::strobe_mask(strb));
    if (addr == ADDR_STATUS) begin
      if (strb[0] && data[1]) done_expected = 1'b0;
      if (strb[0] && data[7]) missed_tick_expected = 1'b0;
    end else if (!lb_mfg_regs::read_only(addr)) begin
      regs.store(addr, merged);
    end
    if (addr == ADDR_CTRL) sb.irq_enable = regs.irq_enable;
  endfunction

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    bit refused;
    refused = write_refused(addr, data, strb);
    u_apb.transfer(1'b1, addr, data, strb, rdata, slverr);
    sb.check(slverr == refused, edge_count,
             $sformatf("APB write %h = %h (strobes %b): pslverr %0b, expected %0b", addr, data,
                       strb, slverr, refused));
    if (!refused) store_write(addr, data, strb);
  endtask

  function automatic logic [31:0] status_expected();
    logic [31:0] status;
    status = sb.status_after(missed_tick_expected);
    status[0] = busy_expected;
    status[1] = done_expected;
    status[8] = post_pending_expected;
    status[15:12] = err_expected;
    return status;
  endfunction

  function automatic logic [31:0] read_expected(logic [APB_ADDR_W-1:0] addr);
    if (addr == ADDR_STATUS) return status_expected();
    if (addr == ADDR_ID) return ID_VALUE | 32'(CFG.mfg);
    return regs.value(addr);
  endfunction

  task automatic apb_read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic slverr;
    u_apb.transfer(1'b0, addr, '0, '0, rdata, slverr);
    if (!lb_mfg_regs::mfg_mapped(addr)) begin
      sb.check(slverr, edge_count, $sformatf("APB read of unmapped %h without pslverr", addr));
      return;
    end
    expected = read_expected(addr);
    sb.check(!slverr && (rdata & mask) == (expected & mask), edge_count,
             $sformatf("APB read %h = %h (pslverr %0b), expected %h", addr, rdata, slverr,
                       expected));
  endtask

  // JTAG: instruction load with the Capture-IR value checked
  task automatic jtag_ir(logic [3:0] code);
    logic [3:0] captured;
    u_jtag.ir_scan(code, captured);
    sb.check(captured == IR_CAPTURE, edge_count,
             $sformatf("Capture-IR gave %b, expected %b", captured, IR_CAPTURE));
    ir_loaded = code;
  endtask

  function automatic lb_mfg_regacc_t regacc_request(bit write, logic [APB_ADDR_W-1:0] addr,
                                                     logic [31:0] data);
    lb_mfg_regacc_t request;
    request.result = RESULT_DONE;
    request.write = write;
    request.addr = addr[APB_ADDR_W-1:2];
    request.data = data;
    return request;
  endfunction

  // One REGACC scan: the update starts request, the capture returns the last access
  task automatic regacc_scan(lb_mfg_regacc_t request, output lb_mfg_regacc_t captured,
                             input int unsigned pause_at = 0);
    logic [JTAG_DR_W-1:0] bits;
    if (ir_loaded != IR_REGACC) jtag_ir(IR_REGACC);
    u_jtag.dr_scan(REGACC_W, JTAG_DR_W'(request), bits, pause_at);
    captured = bits[REGACC_W-1:0];
  endtask

  // A complete access: the request, idle, then a scan that captures its outcome and starts
  // a harmless read of ID, and idle again so that read is done before the next access
  task automatic jtag_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                             output lb_mfg_regacc_t reply, input int unsigned pause_at = 0);
    lb_mfg_regacc_t ignored;
    regacc_scan(regacc_request(write, addr, data), ignored, pause_at);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.write == write && reply.addr == addr[APB_ADDR_W-1:2] &&
             reply.result != RESULT_BUSY, edge_count,
             $sformatf("REGACC %s %h: captured result %0d for %s %h",
                       write ? "write" : "read", addr, reply.result,
                       reply.write ? "write" : "read", {reply.addr, 2'b00}));
  endtask

  task automatic jtag_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            input int unsigned pause_at = 0);
    lb_mfg_regacc_t reply;
    bit refused;
    refused = write_refused(addr, data, 4'hF);
    jtag_access(1'b1, addr, data, reply, pause_at);
    sb.check(reply.result == (refused ? RESULT_REFUSED : RESULT_DONE) &&
             (refused || reply.data == data), edge_count,
             $sformatf("JTAG write %h = %h: result %0d data %h, expected result %0d", addr, data,
                       reply.result, reply.data, refused ? 2 : 0));
    if (!refused) store_write(addr, data, 4'hF);
  endtask

  task automatic jtag_read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask = '1);
    lb_mfg_regacc_t reply;
    logic [31:0] expected;
    jtag_access(1'b0, addr, '0, reply);
    if (!lb_mfg_regs::mfg_mapped(addr)) begin
      sb.check(reply.result == RESULT_REFUSED && reply.data == '0, edge_count,
               $sformatf("JTAG read of unmapped %h: result %0d data %h", addr, reply.result,
                         reply.data));
      return;
    end
    expected = read_expected(addr);
    sb.check(reply.result == RESULT_DONE && (reply.data & mask) == (expected & mask), edge_count,
             $sformatf("JTAG read %h = %h (result %0d), expected %h", addr, reply.data,
                       reply.result, expected));
  endtask

  // STATUS data register
  task automatic jtag_status(output logic [STATUS_DR_W-1:0] value);
    logic [JTAG_DR_W-1:0] bits;
    if (ir_loaded != IR_STATUS) jtag_ir(IR_STATUS);
    u_jtag.dr_scan(STATUS_DR_W, '0, bits);
    value = bits[STATUS_DR_W-1:0];
  endtask

  function automatic logic [STATUS_DR_W-1:0] jtag_status_expected();
    logic [31:0] status;
    status = status_expected();
    return {abandoned_seen, jtag_refused_expected, status[8], status[6], status[3:0]};
  endfunction

  // A capture may be up to 12 tck plus 8 clk periods old, so the check idles 12 tck
  // first. With the scan's own Select-DR and Capture-DR the capture comes 14 tck after a
  // change that happened before the call.
  task automatic jtag_status_check(logic [STATUS_DR_W-1:0] mask = '1);
    logic [STATUS_DR_W-1:0] value;
    logic [STATUS_DR_W-1:0] expected;
    if (ir_loaded != IR_STATUS) jtag_ir(IR_STATUS);
    u_jtag.idle(STATUS_AGE_TCK);
    jtag_status(value);
    expected = jtag_status_expected();
    if (!refused_known) mask[6] = 1'b0;
    if (!abandoned_known) mask[7] = 1'b0;
    sb.check((value & mask) == (expected & mask), edge_count,
             $sformatf("JTAG STATUS %b, expected %b", value, expected));
  endtask

  // STATUS bits 6 and 7 are not defined again until the next JTAG start or abandoned access
  function automatic void forget_jtag_status();
    refused_known = 1'b0;
    abandoned_known = 1'b0;
  endfunction

  // Every program register, some with split byte strobes
  task automatic write_program(lb_prog_t prog);
    logic [APB_ADDR_W-1:0] list[$];
    lb_mfg_regs target;
    target = new(prog);
    lb_mfg_regs::mfg_program_addresses(list);
    foreach (list[i]) begin
      logic [31:0] data;
      data = target.value(list[i]);
      if ($urandom_range(0, 7) == 0) begin
        apb_write(list[i], data, 4'b0101);
        apb_write(list[i], data, 4'b1010);
      end else begin
        apb_write(list[i], data);
      end
    end
  endtask

  task automatic read_program();
    logic [APB_ADDR_W-1:0] list[$];
    lb_mfg_regs::mfg_program_addresses(list);
    foreach (list[i]) apb_read_check(list[i]);
  endtask

  task automatic read_signatures(bit over_jtag);
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      if (over_jtag) begin
        jtag_read_check(ADDR_SIG + 12'(8 * k));
        jtag_read_check(ADDR_SIG + 12'(8 * k + 4));
      end else begin
        apb_read_check(ADDR_SIG + 12'(8 * k));
        apb_read_check(ADDR_SIG + 12'(8 * k + 4));
      end
    end
  endtask

  // A run is accepted: the expectations of the scoreboard that will watch it
  function automatic void expect_run(lb_prog_t prog, lb_src_e source, lb_mfg_pattern_set data);
    if (prog.compressed) begin
      u_tester.load_run(data, int'(prog.patterns) * int'(prog.intervals));
      comp_sb.arm(prog, data, sb.lock, regs.irq_enable);
      sb.result.source = source;
    end else begin
      sb.arm(prog, source);
    end
    window_pulses = int'(prog.core_pulses) + int'(prog.half_pulses) + 2;
  endfunction

  function automatic void run_accepted();
    err_expected = ERR_NONE;
    busy_expected = 1'b1;
    done_expected = 1'b0;
    regs.clear_signatures();
  endfunction

  task automatic start_apb(lb_mfg_pattern_set data = null);
    logic [31:0] ctrl;
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    apb_write(ADDR_CTRL, ctrl);
    expect_run(regs.prog, SRC_APB, data);
    run_accepted();
  endtask

  // The scoreboard is armed first, because the outcome is captured only after the run
  // has requested power
  task automatic start_jtag(lb_mfg_pattern_set data = null);
    logic [31:0] ctrl;
    lb_mfg_regacc_t reply;
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    expect_run(regs.prog, SRC_JTAG, data);
    jtag_access(1'b1, ADDR_CTRL, ctrl, reply);
    sb.check(reply.result == RESULT_DONE, edge_count,
             $sformatf("JTAG start: result %0d", reply.result));
    jtag_refused_expected = 1'b0;
    refused_known = 1'b1;
    run_accepted();
  endtask

  // Until DONE, with the run length and the interval signatures kept for SIG
  task automatic wait_run();
    bit compressed;
    string outcome;
    compressed = comp_sb.busy();
    while (sb.busy() || comp_sb.busy()) @(posedge clk);
    busy_expected = 1'b0;
    post_pending_expected = 1'b0;
    done_expected = 1'b1;
    if (compressed) begin
      sb.result.done = 1'b1;
      sb.result.pass = 1'b0;
      sb.result.fail = 1'b0;
      sb.result.aborted = 1'b0;
      sb.result.fail_map = '0;
      sb.result.length = comp_sb.length;
      $display("%0d: compressed run done, length %0d", edge_count, comp_sb.length);
    end else begin
      if (!sb.result.aborted) begin
        for (int k = 0; k < int'(sb.run.prog.intervals); k++) regs.sig[k] = sb.signatures[k];
      end
      outcome = sb.result.aborted ? "aborted" : sb.result.pass ? "pass" : "fail";
      $display("%0d: run done, %s, fail map %b, length %0d", edge_count, outcome,
               sb.result.fail_map, sb.result.length);
    end
  endtask

  task automatic run_program(lb_prog_t prog, lb_src_e source = SRC_APB,
                             lb_mfg_pattern_set data = null);
    longint unsigned expected;
    write_program(prog);
    if (source == SRC_JTAG) start_jtag(data);
    else start_apb(data);
    wait_run();
    expected = prog.compressed ? comp_run_cycles(prog) : run_cycles(prog);
    sb.check(sb.result.length == expected, edge_count,
             $sformatf("run length %0d, formula %0d", sb.result.length, expected));
    apb_read_check(ADDR_STATUS);
  endtask

  // A legal weighted program with small counts
  function automatic lb_prog_t random_program(int unsigned max_patterns, int unsigned max_intervals);
    lb_prog_t prog;
    int unsigned minimum;
    prog = CFG.post;
    prog.shift_len = LEN_W'(MAX_CHAIN_LEN);
    prog.shift_div = DIV_W'($urandom_range(2, 6));
    prog.core_pulses = PULSE_W'($urandom_range(0, 3));
    prog.half_pulses = PULSE_W'($urandom_range(0, 3));
    prog.stagger = DEAD_W'($urandom_range(MIN_STAGGER, 9));
    prog.se_lead = DEAD_W'($urandom_range(1, 8));
    prog.so_release = DEAD_W'($urandom_range(1, int'(prog.se_lead)));
    prog.se_trail = DEAD_W'($urandom_range(1, 8));
    prog.se_settle = DEAD_W'($urandom_range(1, 8));
    minimum = window_min(prog);
    prog.window = WINDOW_W'(minimum + $urandom_range(0, 6));
    if (prog.shift_div == 2 && prog.window[0]) prog.window = prog.window + 1;
    prog.patterns = PATTERN_W'($urandom_range(1, max_patterns));
    prog.intervals = 4'($urandom_range(1, max_intervals));
    prog.hold_density = 4'($urandom_range(0, 15));
    prog.hold_enable = $urandom();
    do begin
      for (int s = 0; s < NUM_WSETS; s++) prog.run_length[s] = RUN_LEN_W'($urandom_range(0, 3));
    end while (prog.run_length == '0);
    prog.rereset = EXIT_W'($urandom_range(1, 24));
    prog.iso_hold = EXIT_W'($urandom_range(1, 24));
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      do prog.seed[k] = {$urandom(), $urandom()}; while (prog.seed[k] == '0);
      do prog.hold_seed[k] = HOLD_W'($urandom()); while (prog.hold_seed[k] == '0);
      prog.x_mask[k] = $urandom() & $urandom() | CFG.x_source_chains;
      prog.golden[k] = {$urandom(), $urandom()};
    end
    for (int s = 0; s < NUM_WSETS; s++) begin
      for (int b = 0; b < WCODE_W; b++) prog.weight_plane[s][b] = $urandom();
    end
    prog.compressed = 1'b0;
    prog.compactor_mask = $urandom() & $urandom() | CFG.x_source_chains;
    return prog;
  endfunction

  function automatic string describe(lb_prog_t prog);
    string text;
    text = prog.compressed ? "compressed" : "weighted";
    text = {text, $sformatf(" L %0d D %0d W %0d NC %0d NH %0d stagger %0d lead %0d", prog.shift_len,
                            prog.shift_div, prog.window, prog.core_pulses + 1,
                            prog.half_pulses + 1, prog.stagger, prog.se_lead)};
    text = {text, $sformatf(" release %0d trail %0d settle %0d P %0d I %0d comp mask %h",
                            prog.so_release, prog.se_trail, prog.se_settle, prog.patterns,
                            prog.intervals, prog.compactor_mask)};
    return text;
  endfunction

  // The pattern set a compressed program runs, checked against the program
  function automatic lb_mfg_pattern_set pattern_set(int unsigned index, lb_prog_t prog);
    foreach (pattern_sets[i]) begin
      if (pattern_sets[i].index == index) begin
        if (pattern_sets[i].shift_len != int'(prog.shift_len) ||
            pattern_sets[i].loads.size() != int'(prog.patterns) * int'(prog.intervals)) begin
          sb.error(edge_count, $sformatf("pattern run %0d does not fit the program", index));
        end
        return pattern_sets[i];
      end
    end
    sb.error(edge_count, $sformatf("no pattern run %0d (run.sh passes +patterns)", index));
    return null;
  endfunction

  function automatic lb_mfg_request_t request(int unsigned index, lb_prog_t prog,
                                              int unsigned seed);
    lb_mfg_request_t entry;
    entry.index = index;
    entry.shift_len = int'(prog.shift_len);
    entry.loads = int'(prog.patterns) * int'(prog.intervals);
    entry.care_min_ppm = 10_000;
    entry.care_max_ppm = 30_000;
    entry.seed = seed;
    return entry;
  endfunction

  // Reset release without POST: the CUT leaves reset with the exit timing
  task automatic settle_after_reset();
    wait_cycles(int'(CFG.post.rereset) + int'(CFG.post.iso_hold) + 8);
    sb.idle_known = 1'b1;
  endtask
