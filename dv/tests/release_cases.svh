// The CUT release after a reset or a refused POST, EXIT writes and runs that meet it, and a
// periodic start in the cycle of a program write

  typedef struct {
    longint unsigned access;
    logic [EXIT_W-1:0] rereset;
    logic [EXIT_W-1:0] iso_hold;
  } lb_tb_exit_write_t;

  typedef enum int {
    END_GRANT,
    END_TIMEOUT,
    END_ABORT
  } lb_tb_run_end_e;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF;

  // DONE of the refused POST, in cycles after the reset release, measured in the first round
  longint unsigned refused_done_offset;
  logic [MISR_W-1:0] release_goldens[2];

  // Write at an exact access cycle, which must lie at least two ahead; accepted expected
  task automatic write_at(longint unsigned access, logic [APB_ADDR_W-1:0] addr,
                          logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    if (access < edge_count + 2) begin
      sb.error(edge_count, $sformatf("write meant for cycle %0d", access));
    end
    while (edge_count + 2 < access) @(posedge clk);
    u_apb.transfer(1'b1, addr, data, 4'hF, rdata, slverr);
    sb.check(u_apb.access_cycle == access && !slverr, edge_count,
             $sformatf("write %h = %h in cycle %0d (meant for %0d): pslverr %0b", addr, data,
                       u_apb.access_cycle, access, slverr));
    if (!slverr) regs.store(addr, data);
  endtask

  function automatic logic [31:0] exit_word(lb_tb_exit_write_t write);
    return {16'h0000, write.iso_hold, write.rereset};
  endfunction

  // The scoreboard has no model of the release, so the rule is coded here. Both counts are
  // read in every cycle of the release, and an output follows the counts read in the cycle
  // before it. A write in access cycle a is read from cycle a + 1, so it can move an output
  // from cycle a + 2 on. The CUT reset rises in the first cycle c with c >= first + RERESET,
  // and isolation turns off in the first cycle c with c >= rise + ISO_HOLD.
  function automatic void release_expected(longint unsigned first, logic [EXIT_W-1:0] rereset,
                                           logic [EXIT_W-1:0] iso_hold,
                                           lb_tb_exit_write_t writes[$],
                                           output longint unsigned cut_rise,
                                           output longint unsigned iso_off);
    int n;
    longint unsigned c;
    n = 0;
    c = first;
    for (int i = 0; i < 2000; i++) begin
      while (n < writes.size() && writes[n].access + 1 < c) begin
        rereset = writes[n].rereset;
        iso_hold = writes[n].iso_hold;
        n++;
      end
      if (c >= first + longint'(rereset)) break;
      c++;
    end
    cut_rise = c;
    for (int i = 0; i < 2000; i++) begin
      while (n < writes.size() && writes[n].access + 1 < c) begin
        rereset = writes[n].rereset;
        iso_hold = writes[n].iso_hold;
        n++;
      end
      if (c >= cut_rise + longint'(iso_hold)) break;
      c++;
    end
    iso_off = c;
  endfunction

  // CUT reset and isolation in cycles from to to, after they have passed; NEVER keeps the CUT
  // in reset or isolation on throughout
  task automatic check_release(string what, longint unsigned origin, longint unsigned from,
                               longint unsigned to, longint unsigned cut_rise,
                               longint unsigned iso_off);
    longint got_rise;
    longint got_off;
    longint wrong;
    while (edge_count <= to + 1) @(posedge clk);
    got_rise = trace_find(TR_CUT_RST, 1'b1, from, to);
    got_off = trace_find(TR_ISO, 1'b0, from, to);
    wrong = -1;
    for (longint unsigned c = from; c <= to; c++) begin
      if (trace_at(c).cut.rst_n != (c >= cut_rise) ||
          trace_at(c).iso_active != (c < iso_off)) begin
        wrong = longint'(c);
        break;
      end
    end
    sb.check(wrong < 0, edge_count,
             $sformatf({"%s: first wrong cycle %0d; CUT reset rises at +%0d, expected +%0d; ",
                        "isolation off at +%0d, expected +%0d (cycles after %0d, -1 none)"},
                       what, wrong, got_rise < 0 ? -1 : got_rise - longint'(origin),
                       cut_rise == NEVER ? -1 : longint'(cut_rise - origin),
                       got_off < 0 ? -1 : got_off - longint'(origin),
                       iso_off == NEVER ? -1 : longint'(iso_off - origin), origin));
  endtask

  // Reset, and in the refused build the POST that the check refuses; returns the first cycle of
  // the release
  task automatic reset_for_release(output longint unsigned first);
    reset_block($urandom_range(2, 6));
    first = reset_release_edge;
    if (!CFG.post_enable) return;
    write_at(reset_release_edge, ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    sb.irq_enable = 1'b1;
    first = reset_release_edge + refused_done_offset + 1;
  endtask

  // Refused POST over: STATUS and the lock as they read from its DONE on
  task automatic refused_post_over();
    busy_expected = 1'b0;
    post_pending_expected = 1'b0;
    done_expected = 1'b1;
    err_expected = config_error(CFG.post, CFG);
    sb.result.done = 1'b1;
    sb.result.source = SRC_POST;
    sb.lock = 1'b1;
  endtask

  task automatic check_refused_done(longint unsigned done);
    longint got;
    got = trace_find(TR_IRQ, 1'b1, reset_release_edge, edge_count);
    sb.check(got == longint'(done) && fail_lock, edge_count,
             $sformatf("refused POST: DONE in cycle %0d, expected %0d, lock %0b", got, done,
                       fail_lock));
  endtask

  // The release after a refused POST starts in the cycle after its DONE. Later rounds place
  // their writes from the offset of DONE measured here and check it again.
  task automatic calibrate_refused();
    longint done;
    longint unsigned first;
    longint unsigned cut_rise;
    longint unsigned iso_off;
    lb_tb_exit_write_t none[$];
    refused_done_offset = 0;
    reset_for_release(first);
    wait_cycles(CHECK_CYCLES + 16);
    done = trace_find(TR_IRQ, 1'b1, reset_release_edge, edge_count);
    sb.check(done >= longint'(reset_release_edge + CHECK_CYCLES), edge_count,
             $sformatf("refused POST: DONE in cycle %0d, release at %0d", done,
                       reset_release_edge));
    refused_done_offset = longint'(done) - longint'(reset_release_edge);
    $display("%0d: refused POST: DONE %0d cycles after the reset release", edge_count,
             refused_done_offset);
    first = longint'(done) + 1;
    refused_post_over();
    release_expected(first, CFG.post.rereset, CFG.post.iso_hold, none, cut_rise, iso_off);
    check_release("release after the refused POST", first, reset_release_edge,
                  cut_rise + CFG.post.iso_hold + 8, cut_rise, NEVER);
    sb.idle_known = 1'b1;
    apb_read_check(ADDR_STATUS);
  endtask

  // EXIT written once or twice while the release runs, in the CUT reset or the isolation hold;
  // offset places the new end relative to the cycle after the last write (negative: passed)
  task automatic exit_write_round(bit in_hold, int unsigned count, int offset);
    lb_tb_exit_write_t writes[$];
    lb_tb_exit_write_t write;
    longint unsigned first;
    longint unsigned phase_start;
    longint unsigned phase_length;
    longint unsigned cut_rise;
    longint unsigned iso_off;
    longint target;
    reset_for_release(first);
    phase_start = in_hold ? first + CFG.post.rereset : first;
    phase_length = in_hold ? CFG.post.iso_hold : CFG.post.rereset;

    // A first write that lengthens the phase
    if (count == 2) begin
      write.access = phase_start + $urandom_range(0, 4);
      write.rereset = EXIT_W'(in_hold ? $urandom_range(1, 40) :
                                        phase_length + $urandom_range(10, 30));
      write.iso_hold = EXIT_W'(in_hold ? phase_length + $urandom_range(10, 30) :
                                         $urandom_range(1, 40));
      writes.push_back(write);
      write.access = write.access + $urandom_range(3, 12);
    end else begin
      write.access = phase_start + (offset < 0 ? 6 : 0) + $urandom_range(0, phase_length - 7);
    end

    // The write under test
    target = longint'(write.access) + 1 + offset - longint'(phase_start);
    if (target < 1) target = 1;
    write.rereset = EXIT_W'(in_hold ? $urandom_range(1, 40) : target);
    write.iso_hold = EXIT_W'(in_hold ? target : $urandom_range(1, 40));
    writes.push_back(write);
    if (CFG.post_enable) refused_post_over();
    foreach (writes[i]) write_at(writes[i].access, ADDR_EXIT, exit_word(writes[i]));

    release_expected(first, CFG.post.rereset, CFG.post.iso_hold, writes, cut_rise, iso_off);
    $display("%s", $sformatf({"%0d: EXIT written %0d times in the %s, last %0d/%0d in cycle ",
                              "+%0d; expected CUT reset rise +%0d, isolation off +%0d"},
                             edge_count, count, in_hold ? "isolation hold" : "CUT reset",
                             write.rereset, write.iso_hold, write.access - first,
                             cut_rise - first, iso_off - first));
    if (CFG.post_enable) begin
      check_refused_done(first - 1);
      iso_off = NEVER;
    end
    check_release($sformatf("EXIT written in the %s", in_hold ? "isolation hold" : "CUT reset"),
                  first, reset_release_edge,
                  (iso_off == NEVER ? cut_rise + write.iso_hold : iso_off) + 8, cut_rise,
                  iso_off);
    sb.idle_known = 1'b1;
    apb_read_check(ADDR_EXIT);
    apb_read_check(ADDR_STATUS);
  endtask

  // Goldens of the takeover runs (P = 1 and 2, one interval), learned from the model
  task automatic learn_release_goldens();
    bit manual;
    longint unsigned first;
    manual = u_pmu.manual;
    u_pmu.manual = 1'b0;
    reset_for_release(first);
    wait_cycles(CFG.post.rereset + CFG.post.iso_hold + 4);
    sb.idle_known = 1'b1;
    for (int p = 0; p < 2; p++) begin
      apb_write(ADDR_COUNT, regs.value(ADDR_COUNT) & 32'hFFF0_0000 | 32'(1 << 16) | (p + 1));
      start_apb();
      wait_run();
      release_goldens[p] = sb.signatures[0];
    end
    wait_cycles(16);
    u_pmu.manual = manual;
  endtask

  // A run started in the CUT reset or the isolation hold of the release, whose check passes
  // before the release ends. It ends in a completed run, a grant timeout or an abort before the
  // grant. The scoreboard checks the run from cycle 0 on, and the test the cycles before and
  // the restarted phase.
  task automatic takeover_round(bit in_hold, lb_tb_run_end_e run_end);
    lb_tb_exit_write_t writes[$];
    lb_tb_exit_write_t write;
    lb_tb_exit_write_t none[$];
    longint unsigned first;
    longint unsigned release_end;
    longint unsigned request;
    longint unsigned cycle0;
    longint unsigned done;
    longint unsigned cut_rise;
    longint unsigned iso_off;
    longint unsigned restart_rise;
    longint unsigned restart_off;
    longint found;
    longint latest;
    int unsigned patterns;
    lb_prog_t prog;
    string what;
    reset_for_release(first);
    what = $sformatf("run started in the %s, %s", in_hold ? "isolation hold" : "CUT reset",
                     run_end == END_GRANT ? "completed" :
                     run_end == END_TIMEOUT ? "grant timeout" : "abort before the grant");

    // Counts of the release, which are also the run's exit counts
    write.access = first;
    write.rereset = EXIT_W'(in_hold ? $urandom_range(1, 8) : $urandom_range(60, 140));
    write.iso_hold = EXIT_W'(in_hold ? $urandom_range(90, 200) : $urandom_range(20, 120));
    writes.push_back(write);
    if (CFG.post_enable) refused_post_over();
    write_at(write.access, ADDR_EXIT, exit_word(write));
    release_expected(first, CFG.post.rereset, CFG.post.iso_hold, writes, cut_rise, iso_off);
    release_end = in_hold ? iso_off : cut_rise;

    // A short program, and the start
    prog = regs.prog;
    patterns = $urandom_range(1, 2);
    prog.shift_div = DIV_W'($urandom_range(2, 5));
    prog.patterns = PATTERN_W'(patterns);
    prog.intervals = 4'd1;
    prog.grant_timeout = run_end == END_TIMEOUT ? TIMEOUT_W'($urandom_range(4, 60)) : '0;
    apb_write(ADDR_SHIFT, {11'd0, prog.shift_div, 7'd0, prog.shift_len});
    apb_write(ADDR_COUNT, {12'd0, prog.intervals, prog.patterns});
    apb_write(ADDR_GNT_TIMEOUT, 32'(prog.grant_timeout));
    if (!CFG.post_enable) begin
      apb_write(ADDR_GOLDEN, release_goldens[patterns-1][31:0]);
      apb_write(ADDR_GOLDEN + 4, release_goldens[patterns-1][63:32]);
      apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    end
    sb.check(config_error(regs.prog, CFG) == ERR_NONE, edge_count, "takeover program refused");
    if (run_end == END_TIMEOUT) start_apb_unscored();
    else start_apb();
    sb.check(start_cycle + CHECK_CYCLES + 4 < release_end &&
             (!in_hold || start_cycle > cut_rise + 4), edge_count,
             $sformatf("%s: start in cycle +%0d does not fit the phase (CUT reset +%0d, end +%0d)",
                       what, start_cycle - first, cut_rise - first, release_end - first));
    wait_level(TR_REQ, 1'b1, 400, request);
    $display("%0d: %s: EXIT %0d/%0d, start +%0d, request +%0d, release end +%0d", edge_count,
             what, write.rereset, write.iso_hold, start_cycle - first, request - first,
             release_end - first);

    // The grant, anywhere up to past the end the release had
    if (run_end == END_GRANT) begin
      latest = longint'(first + write.rereset + write.iso_hold + 20) - longint'(request);
      drive_pin(request + $urandom_range(1, latest < 2 ? 2 : int'(latest)), early_offset(), 1'b1,
                1'b1);
      wait_level(TR_TEST_MODE, 1'b1, 1000, cycle0);
      $display("%0d: cycle 0 at +%0d", edge_count, cycle0 - first);
      check_release({what, ", up to cycle 0"}, first, reset_release_edge, cycle0 - 1,
                    in_hold ? cut_rise : NEVER, NEVER);
      wait_run();
      release_pins($urandom_range(0, 3));
      sb.check(sb.result.length == run_cycles(regs.prog), edge_count,
               $sformatf("run length %0d, formula %0d", sb.result.length, run_cycles(regs.prog)));
      apb_read_check(ADDR_STATUS);
      return;
    end

    // Ended before the grant: the phase that was interrupted starts again in the cycle after
    // DONE
    if (run_end == END_TIMEOUT) begin
      done = request + prog.grant_timeout + 1;
      until_edge(done + 2);
    end else begin
      drive_pin(request + $urandom_range(1, 20), early_offset(), 1'b0, 1'b1);
      wait_level(TR_REQ, 1'b0, 64, done);
      drive_pin(done + $urandom_range(1, 3), early_offset(), 1'b0, 1'b0);
      wait_cycles(4);
      found = trace_find(TR_IRQ, 1'b1, request, edge_count);
      sb.check(found >= longint'(done), edge_count,
               $sformatf("%s: DONE in cycle %0d, request fell in %0d", what, found, done));
      done = found < 0 ? edge_count : longint'(found);
    end
    found = trace_find(TR_IRQ, 1'b1, request, edge_count);
    sb.check(found == longint'(done) && trace_find(TR_REQ, 1'b0, request, edge_count) <= found,
             edge_count, $sformatf("%s: DONE in cycle %0d, expected %0d", what, found, done));
    if (in_hold) begin
      restart_rise = cut_rise;
      restart_off = done + 1 + write.iso_hold;
    end else begin
      release_expected(done + 1, write.rereset, write.iso_hold, none, restart_rise,
                       restart_off);
    end
    if (CFG.post_enable) restart_off = NEVER;
    $display("%0d: DONE at +%0d, expected CUT reset rise +%0d, isolation off +%0d", edge_count,
             done - first, restart_rise - first,
             restart_off == NEVER ? -1 : longint'(restart_off - first));
    if (run_end == END_TIMEOUT) begin
      resume_scoreboard(1'b0, 1'b1, '0, 1'b0, CFG.post_enable, SRC_APB);
    end else begin
      busy_expected = 1'b0;
      done_expected = 1'b1;
    end
    sb.idle_known = 1'b0;
    check_release(what, first, reset_release_edge,
                  (restart_off == NEVER ? restart_rise + write.iso_hold : restart_off) + 8,
                  restart_rise, restart_off);
    sb.idle_known = 1'b1;
    apb_read_check(ADDR_STATUS);
  endtask

  // A periodic start in the cycle of an accepted program write runs with the new value. The
  // write changes one register, or makes the program fail its check.
  task automatic periodic_write_round(int unsigned choice);
    lb_tb_regs written;
    lb_prog_t prog;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [31:0] old;
    longint unsigned tick;
    longint done;
    lb_err_e code;
    int unsigned prescale;
    int unsigned period;
    string what;
    prescale = $urandom_range(0, 3);
    period = $urandom_range(16, 40);
    apb_write(ADDR_TIMER_PRESCALE, prescale);
    apb_write(ADDR_TIMER_PERIOD, period);
    apb_write(ADDR_CTRL, 32'(1 << CTRL_PERIOD_EN | 1 << CTRL_IRQ_EN));
    tick = u_apb.access_cycle + 1 + (prescale + 1) * period;

    // The write
    prog = regs.prog;
    case (choice)
      0: begin
        what = "COUNT";
        addr = ADDR_COUNT;
        prog.patterns = prog.patterns == 1 ? 16'd2 : 16'd1;
        prog.intervals = 4'($urandom_range(1, 2));
        data = {12'd0, prog.intervals, prog.patterns};
      end
      1: begin
        what = "EXIT";
        addr = ADDR_EXIT;
        data = 32'($urandom_range(1, 40) << 8 | $urandom_range(1, 40));
      end
      2: begin
        what = "SEED_LO[0]";
        addr = ADDR_SEED;
        data = $urandom() | 32'h1;
      end
      3: begin
        what = "SHIFT";
        addr = ADDR_SHIFT;
        data = {11'd0, DIV_W'($urandom_range(0, 1) ? 3 : $urandom_range(5, 8)), 7'd0,
                prog.shift_len};
      end
      4: begin
        what = "HOLD";
        addr = ADDR_HOLD;
        data = 32'(prog.hold_density == 4'd15 ? 0 : 15);
      end
      default: begin
        what = "SHIFT, refused";
        addr = ADDR_SHIFT;
        data = {11'd0, 5'd1, 7'd0, prog.shift_len};
      end
    endcase
    old = regs.value(addr);
    written = new(regs.prog);
    written.store(addr, data);
    prog = written.prog;
    code = config_error(prog, CFG);
    $display("%0d: periodic start in cycle %0d meets a write of %s = %h, check %0d", edge_count,
             tick, what, data, code);
    sb.arm(prog, SRC_TIMER);
    write_at(tick, addr, data);
    start_cycle = tick;
    busy_expected = 1'b1;
    done_expected = 1'b0;
    err_expected = ERR_NONE;
    window_pulses = int'(prog.core_pulses) + int'(prog.half_pulses) + 2;

    // Timer off before its next start
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    if (code == ERR_NONE) begin
      wait_run();
      sb.check(sb.result.length == run_cycles(prog), edge_count,
               $sformatf("%s: run length %0d, formula with the new value %0d", what,
                         sb.result.length, run_cycles(prog)));
    end else begin
      sb.state = SB_IDLE;
      wait_cycles(CHECK_CYCLES + 8);
      done = trace_find(TR_IRQ, 1'b1, tick + 1, edge_count);
      sb.check(done == longint'(tick + CHECK_CYCLES + 1) &&
               trace_find(TR_REQ, 1'b1, tick + 1, edge_count) < 0, edge_count,
               $sformatf("%s: DONE in cycle %0d, expected %0d, no request", what, done,
                         tick + CHECK_CYCLES + 1));
      busy_expected = 1'b0;
      done_expected = 1'b1;
      err_expected = code;
      sb.result.done = 1'b1;
    end
    apb_read_check(ADDR_STATUS);
    apb_read_check(addr);
    if (code != ERR_NONE) apb_write(addr, old);
  endtask

  task automatic release_cases();
    longint unsigned first;
    int offsets[5] = '{-4, -1, 0, 1, 5};
    watchdog_limit = 4_000_000;
    u_pmu.manual = 1'b1;
    sb.check(CFG.post_enable == (config_error(CFG.post, CFG) != ERR_NONE), 0,
             "release_cases runs on the build without POST or with a refused POST");
    if (CFG.post_enable) calibrate_refused();

    // EXIT written during the release
    for (int n = 0; n < 12; n++) begin
      if (CFG.post_enable && n % 2 == 1) continue;
      exit_write_round(n % 2 == 1, n % 3 == 2 ? 2 : 1,
                       n < 10 ? offsets[n/2] : $urandom_range(2, 12));
    end

    // Runs that take the release over
    if (!CFG.post_enable) learn_release_goldens();
    for (int n = 0; n < 12; n++) begin
      if (CFG.post_enable && n % 2 == 1) continue;
      takeover_round(n % 2 == 1, lb_tb_run_end_e'((n / 2) % 3));
    end
    if (CFG.post_enable) return;

    // Periodic starts that meet a program write
    u_pmu.manual = 1'b0;
    reset_for_release(first);
    wait_cycles(CFG.post.rereset + CFG.post.iso_hold + 4);
    sb.idle_known = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    write_program(short_program(1, 1, 4));
    for (int n = 0; n < 7; n++) periodic_write_round(n % 6);
  endtask
