// Common steps of the top-level tests, included in lb_tb_top

  // The exit status comes from the C library, because $fatal would print after the result
  // line and the result must stay the last line of the log
  import "DPI-C" function void exit(input int status);

  lb_tb_regs       regs = new(CFG.post);
  longint unsigned watchdog_limit = 64'd20_000_000;
  longint unsigned reset_release_edge;
  bit              busy_expected;
  bit              post_pending_expected;
  bit              done_expected;
  bit              missed_tick_expected;
  lb_err_e         err_expected;
  longint unsigned start_cycle;

  // End of every test: the last line is PASS or FAIL
  task automatic finish_test();
    int unsigned failures;
    failures = sb.errors + u_checks.failures + u_timing.failures + u_apb.wait_errors;
    $display("%0d cycles, %0d checks, %0d scoreboard errors, %0d assertion failures",
             edge_count, sb.checks, sb.errors, u_checks.failures + u_timing.failures);
    if (failures == 0) begin
      $display("PASS");
      exit(0);
    end
    $display("FAIL");
    exit(1);
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Asynchronous reset, released a little after a rising edge
  task automatic reset_block(int unsigned cycles);
    wait_cycles(3);
    #(0.3ns);
    rst_n = 1'b0;
    reset_applied = 1'b1;
    wait_cycles(cycles);
    #(0.3ns);
    rst_n = 1'b1;
    // The reset synchronizer releases the clk domain at the second edge
    reset_release_edge = edge_count + 2;
    regs = new(CFG.post);
    busy_expected = CFG.post_enable;
    post_pending_expected = CFG.post_enable;
    done_expected = 1'b0;
    missed_tick_expected = 1'b0;
    err_expected = ERR_NONE;
  endtask

  // Expected pslverr of a write, from the register map and BUSY
  function automatic bit write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                       logic [3:0] strb);
    if (!lb_tb_regs::mapped(addr)) return 1'b1;
    if (addr == ADDR_CTRL) return strb[0] && data[CTRL_START] && busy_expected;
    return busy_expected;
  endfunction

  // Write with the expected response checked and the shadow updated
  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    logic [31:0] merged;
    bit refused;
    refused = write_refused(addr, data, strb);
    u_apb.transfer(1'b1, addr, data, strb, rdata, slverr);
    sb.check(slverr == refused, edge_count,
             $sformatf("write %h = %h (strobes %b): pslverr %0b, expected %0b", addr, data, strb,
                       slverr, refused));
    if (refused) return;
    merged = (regs.value(addr) & ~lb_tb_regs::strobe_mask(strb)) |
             (data & lb_tb_regs::strobe_mask(strb));
    if (addr == ADDR_STATUS) begin
      if (strb[0] && data[1]) done_expected = 1'b0;
      if (strb[0] && data[7]) missed_tick_expected = 1'b0;
    end else if (addr != ADDR_ID) begin
      regs.store(addr, merged);
    end
    if (addr == ADDR_CTRL) sb.irq_enable = regs.irq_enable;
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

  // Read with the value predicted from the shadow; mask selects the compared bits
  task automatic apb_read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic slverr;
    u_apb.transfer(1'b0, addr, '0, '0, rdata, slverr);
    if (!lb_tb_regs::mapped(addr)) begin
      sb.check(slverr, edge_count, $sformatf("read of unmapped %h without pslverr", addr));
      return;
    end
    if (addr == ADDR_STATUS) expected = status_expected();
    else if (addr == ADDR_ID) expected = ID_VALUE | 32'(CFG.mfg);
    else expected = regs.value(addr);
    sb.check(!slverr && (rdata & mask) == (expected & mask), edge_count,
             $sformatf("read %h = %h (pslverr %0b), expected %h", addr, rdata, slverr, expected));
  endtask

  // Every program register into the design, some with split byte strobes
  task automatic write_program(lb_prog_t prog);
    logic [APB_ADDR_W-1:0] list[$];
    lb_tb_regs target;
    target = new(prog);
    lb_tb_regs::program_addresses(list);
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
    lb_tb_regs::program_addresses(list);
    foreach (list[i]) apb_read_check(list[i]);
  endtask

  // Start over APB: accepted, BUSY from the next cycle
  task automatic start_apb();
    logic [31:0] ctrl;
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    apb_write(ADDR_CTRL, ctrl);
    start_cycle = u_apb.access_cycle;
    sb.arm(regs.prog, SRC_APB);
    err_expected = ERR_NONE;
    busy_expected = 1'b1;
    done_expected = 1'b0;
    window_pulses = int'(regs.prog.core_pulses) + int'(regs.prog.half_pulses) + 2;
  endtask

  // Until the scoreboard has seen DONE
  task automatic wait_run();
    while (sb.busy()) @(posedge clk);
    busy_expected = 1'b0;
    post_pending_expected = 1'b0;
    done_expected = 1'b1;
    $display("%0d: run done, %s, fail map %b, length %0d, cycle 0 at %0d", edge_count,
             sb.result.aborted ? "aborted" : sb.result.pass ? "pass" : "fail", sb.result.fail_map,
             sb.result.length, sb.result.cycle0);
  endtask

  // A legal program with small counts, drawn from the current random state
  function automatic lb_prog_t random_program(int unsigned max_patterns, int unsigned max_intervals);
    lb_prog_t prog;
    int unsigned longest;
    int unsigned minimum;
    longest = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(CFG.chain_length[c]) > longest) longest = int'(CFG.chain_length[c]);
    end
    prog = CFG.post;
    prog.shift_len = LEN_W'($urandom_range(longest, MAX_CHAIN_LEN));
    case ($urandom_range(0, 3))
      0: prog.shift_div = 5'd2;
      1: prog.shift_div = 5'd16;
      default: prog.shift_div = DIV_W'($urandom_range(2, 16));
    endcase
    prog.core_pulses = PULSE_W'($urandom_range(0, 3));
    prog.half_pulses = PULSE_W'($urandom_range(0, 3));
    prog.stagger = DEAD_W'($urandom_range(MIN_STAGGER, 15));
    prog.se_lead = DEAD_W'($urandom_range(1, 15));
    prog.so_release = DEAD_W'($urandom_range(1, int'(prog.se_lead)));
    prog.se_trail = DEAD_W'($urandom_range(1, 15));
    prog.se_settle = DEAD_W'($urandom_range(1, 15));
    minimum = window_min(prog);
    prog.window = WINDOW_W'(minimum + $urandom_range(0, 6));
    if (prog.shift_div == 2 && prog.window[0]) prog.window = prog.window + 1;
    prog.patterns = PATTERN_W'($urandom_range(1, max_patterns));
    prog.intervals = 4'($urandom_range(1, max_intervals));
    case ($urandom_range(0, 3))
      0: prog.hold_density = 4'd0;
      1: prog.hold_density = 4'd15;
      default: prog.hold_density = 4'($urandom_range(1, 14));
    endcase
    prog.hold_enable = $urandom();
    do begin
      for (int s = 0; s < NUM_WSETS; s++) prog.run_length[s] = RUN_LEN_W'($urandom_range(0, 3));
    end while (prog.run_length == '0);
    prog.rereset = EXIT_W'($urandom_range(1, 40));
    prog.iso_hold = EXIT_W'($urandom_range(1, 40));
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      do prog.seed[k] = {$urandom(), $urandom()}; while (prog.seed[k] == '0);
      do prog.hold_seed[k] = HOLD_W'($urandom()); while (prog.hold_seed[k] == '0);
      prog.x_mask[k] = $urandom() & $urandom() | CFG.x_source_chains;
      prog.golden[k] = {$urandom(), $urandom()};
    end
    for (int s = 0; s < NUM_WSETS; s++) begin
      for (int b = 0; b < WCODE_W; b++) prog.weight_plane[s][b] = $urandom();
    end
    return prog;
  endfunction

  function automatic string describe(lb_prog_t prog);
    return $sformatf({"L %0d D %0d W %0d NC %0d NH %0d stagger %0d lead %0d release %0d ",
                      "trail %0d settle %0d P %0d I %0d d %0d runs %0d/%0d/%0d/%0d exit %0d/%0d"},
                     prog.shift_len, prog.shift_div, prog.window, prog.core_pulses + 1,
                     prog.half_pulses + 1, prog.stagger, prog.se_lead, prog.so_release,
                     prog.se_trail, prog.se_settle, prog.patterns, prog.intervals,
                     prog.hold_density, prog.run_length[0], prog.run_length[1],
                     prog.run_length[2], prog.run_length[3], prog.rereset, prog.iso_hold);
  endfunction

  // Program, start and check one run, then STATUS
  task automatic run_program(lb_prog_t prog);
    write_program(prog);
    start_apb();
    wait_run();
    sb.check(sb.result.length == run_cycles(prog), edge_count,
             $sformatf("run length %0d, formula %0d", sb.result.length, run_cycles(prog)));
    apb_read_check(ADDR_STATUS);
  endtask

  // Reset release without POST: the CUT leaves reset with the exit timing
  task automatic check_release_without_post();
    longint unsigned cut_release;
    longint unsigned iso_release;
    cut_release = 0;
    iso_release = 0;
    for (int i = 0; i < int'(CFG.post.rereset) + int'(CFG.post.iso_hold) + 16; i++) begin
      @(negedge clk);
      if (cut_release == 0 && cut_req.rst_n) cut_release = edge_count;
      if (iso_release == 0 && !iso_active) iso_release = edge_count;
    end
    // The reset is released through a synchronizer, so its internal release may come up to
    // two cycles after the pin
    sb.check(cut_release >= reset_release_edge + CFG.post.rereset &&
             cut_release <= reset_release_edge + CFG.post.rereset + 2, edge_count,
             $sformatf("CUT reset released in cycle %0d, %0d after the reset release", cut_release,
                       cut_release - reset_release_edge));
    $display("CUT reset released %0d cycles after the reset pin", cut_release - reset_release_edge);
    sb.check(iso_release == cut_release + CFG.post.iso_hold, edge_count,
             $sformatf("isolation released in cycle %0d, CUT reset in %0d", iso_release,
                       cut_release));
    sb.idle_known = 1'b1;
  endtask

  // Trace of the outputs in every cycle, and of the PMU pins at every rising edge, so that a
  // test can check a case against the specification after it has run
  localparam int unsigned TRACE_DEPTH = 1 << 18;

  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_FAIL = 3;
  localparam int unsigned ST_ABORTED = 4;
  localparam int unsigned ST_TIMEOUT = 5;
  localparam int unsigned ST_LOCK = 6;
  localparam int unsigned ST_MISSED_TICK = 7;
  localparam int unsigned ST_POST_PENDING = 8;

  typedef struct packed {
    logic     rst_n;
    cut_req_t cut;
    logic     pmu_req;
    logic     iso_active;
    logic     fail_lock;
    logic     irq;
    logic     pready;
    logic     sig_valid;
    logic     stim_safe;
    logic     stim_through;
  } lb_tb_trace_t;

  typedef enum int {
    TR_REQ,
    TR_ISO,
    TR_TEST_MODE,
    TR_CUT_RST,
    TR_IRQ,
    TR_LOCK,
    TR_KILLED,
    TR_SIG,
    TR_GNT,
    TR_ABORT
  } lb_tb_trace_sig_e;

  lb_tb_trace_t    trace_ring[TRACE_DEPTH];
  logic [1:0]      pin_ring[TRACE_DEPTH];
  longint unsigned trace_last = 0;

  function automatic lb_tb_trace_t trace_now();
    lb_tb_trace_t entry;
    entry.rst_n = rst_n;
    entry.cut = cut_req;
    entry.pmu_req = pmu_req;
    entry.iso_active = iso_active;
    entry.fail_lock = fail_lock;
    entry.irq = irq;
    entry.pready = apb_rsp.pready;
    entry.sig_valid = dut.u_core.sig_valid;
    entry.stim_safe = stim_out == CFG.stim_safe[STIM_W-1:0];
    entry.stim_through = stim_out == stim_in;
    return entry;
  endfunction

  always @(negedge clk) begin
    trace_ring[edge_count%TRACE_DEPTH] = trace_now();
    trace_last = edge_count;
  end

  always @(posedge clk) pin_ring[edge_count%TRACE_DEPTH] = {pmu_gnt, pmu_abort};

  function automatic lb_tb_trace_t trace_at(longint unsigned cycle);
    return trace_ring[cycle%TRACE_DEPTH];
  endfunction

  // Outputs killed: no clock or scan enable, no test mode, CUT in reset and isolated
  function automatic bit killed_outputs(lb_tb_trace_t entry);
    return !entry.cut.test_mode && !entry.cut.se && !entry.cut.clk_en_core &&
           !entry.cut.clk_en_half && !entry.cut.rst_n && entry.iso_active;
  endfunction

  function automatic bit trace_bit(lb_tb_trace_t entry, logic [1:0] pins, lb_tb_trace_sig_e name);
    case (name)
      TR_REQ: return entry.pmu_req;
      TR_ISO: return entry.iso_active;
      TR_TEST_MODE: return entry.cut.test_mode;
      TR_CUT_RST: return entry.cut.rst_n;
      TR_IRQ: return entry.irq;
      TR_LOCK: return entry.fail_lock;
      TR_KILLED: return killed_outputs(entry);
      TR_SIG: return entry.sig_valid;
      TR_GNT: return pins[1];
      default: return pins[0];
    endcase
  endfunction

  // First cycle in [from, to] with the signal at level, or -1. The pins are the values seen
  // at the rising edge that begins the cycle.
  function automatic longint trace_find(lb_tb_trace_sig_e name, bit level, longint unsigned from,
                                        longint unsigned to);
    for (longint unsigned c = from; c <= to; c++) begin
      if (c > trace_last) return -1;
      if (trace_bit(trace_at(c), pin_ring[c%TRACE_DEPTH], name) == level) return longint'(c);
    end
    return -1;
  endfunction

  // Wait, at falling edges, until the signal has the level; the cycle is returned. The trace
  // entry of that cycle is written here too, because the monitor may not have run yet.
  task automatic wait_level(lb_tb_trace_sig_e name, bit level, longint unsigned limit,
                            output longint unsigned cycle);
    longint unsigned start;
    start = edge_count;
    forever begin
      @(negedge clk);
      trace_ring[edge_count%TRACE_DEPTH] = trace_now();
      trace_last = edge_count;
      if (trace_bit(trace_now(), {pmu_gnt, pmu_abort}, name) == level) break;
      if (edge_count > start + limit) begin
        sb.error(edge_count, $sformatf("signal %s not %0b within %0d cycles", name.name(), level,
                                       limit));
        break;
      end
    end
    cycle = edge_count;
  endtask

  // Return just after rising edge cycle, which must lie ahead
  task automatic until_edge(longint unsigned cycle);
    if (edge_count >= cycle) begin
      sb.error(edge_count, $sformatf("edge %0d is already past", cycle));
      return;
    end
    while (edge_count < cycle) @(posedge clk);
  endtask

  // Drive a PMU pin inside cycle, offset after its rising edge (below one period), so that
  // edge cycle + 1 is the first to see it
  task automatic drive_pin(longint unsigned cycle, realtime offset, bit grant, logic level);
    until_edge(cycle);
    #(offset);
    if (grant) u_pmu.drive_grant(level);
    else u_pmu.drive_abort(level);
  endtask

  // An offset that keeps a pin change before the falling edge, where the monitor samples
  function automatic realtime early_offset();
    return 0.2ns + 0.1ns * real'($urandom_range(0, 6));
  endfunction

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    u_apb.transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  // STATUS against expected bits, compared where mask is set
  task automatic expect_status(logic [31:0] expected, logic [31:0] mask, string what);
    logic [31:0] data;
    logic slverr;
    read_reg(ADDR_STATUS, data, slverr);
    sb.check(!slverr && (data & mask) == (expected & mask), edge_count,
             $sformatf("%s: STATUS %h, expected %h under mask %h", what, data, expected, mask));
  endtask

  // Start over APB and check the case without the scoreboard
  task automatic start_apb_unscored();
    start_apb();
    sb.paused = 1'b1;
  endtask

  // Hand the state after a case checked by the test back to the scoreboard
  task automatic resume_scoreboard(bit aborted, bit timeout, logic [NUM_INTERVALS-1:0] fail_map,
                                   bit pass, bit lock, lb_src_e source);
    sb.state = SB_IDLE;
    sb.result.done = 1'b1;
    sb.result.aborted = aborted;
    sb.result.timeout = timeout;
    sb.result.fail_map = fail_map;
    sb.result.fail = fail_map != '0;
    sb.result.pass = pass;
    sb.result.source = source;
    sb.lock = lock;
    sb.idle_known = 1'b1;
    sb.paused = 1'b0;
    busy_expected = 1'b0;
    done_expected = 1'b1;
    post_pending_expected = 1'b0;
    err_expected = ERR_NONE;
  endtask

  // A short legal program on the CUT: L = the longest chain, two-pulse windows
  function automatic lb_prog_t short_program(int unsigned patterns, int unsigned intervals,
                                             int unsigned divide);
    lb_prog_t prog;
    int unsigned longest;
    longest = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(CFG.chain_length[c]) > longest) longest = int'(CFG.chain_length[c]);
    end
    prog = CFG.post;
    prog.shift_len = LEN_W'(longest);
    prog.shift_div = DIV_W'(divide);
    prog.core_pulses = 2'd1;
    prog.half_pulses = 2'd1;
    prog.window = WINDOW_W'(window_min(prog) + (divide == 2 ? window_min(prog) % 2 : 0));
    prog.patterns = PATTERN_W'(patterns);
    prog.intervals = 4'(intervals);
    prog.rereset = 8'd5;
    prog.iso_hold = 8'd7;
    prog.grant_timeout = '0;
    return prog;
  endfunction

  // Run a program once with the PMU model to learn its signatures, then once more with them as
  // goldens, so that it passes and no lock is left
  task automatic learn_goldens(inout lb_prog_t prog);
    bit manual;
    manual = u_pmu.manual;
    u_pmu.manual = 1'b0;
    run_program(prog);
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
    run_program(prog);
    sb.check(sb.result.pass && !fail_lock, edge_count, "run with learned goldens did not pass");

    // The model releases its pins within 12 cycles of the request's fall
    wait_cycles(16);
    u_pmu.manual = manual;
  endtask

  // Manual PMU: wait for the request, grant it after delay cycles, and return both cycles
  task automatic grant_request(int unsigned delay, output longint unsigned request,
                               output longint unsigned grant_edge);
    wait_level(TR_REQ, 1'b1, 4000, request);
    drive_pin(request + delay, early_offset(), 1'b1, 1'b1);
    grant_edge = request + delay + 1;
  endtask

  // Manual PMU: after the request falls, drop both pins after delay cycles
  task automatic release_pins(int unsigned delay);
    longint unsigned fall;
    wait_level(TR_REQ, 1'b0, watchdog_limit, fall);
    drive_pin(fall + 1 + delay, early_offset(), 1'b1, 1'b0);
    u_pmu.drive_abort(1'b0);
  endtask
