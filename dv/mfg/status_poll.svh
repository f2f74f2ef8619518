// STATUS captured over JTAG around the start and the end of many short runs

  localparam int unsigned POLL_RUNS = 64;
  localparam int unsigned POLL_STATES = 4;
  localparam int unsigned POLL_STEP = 41;
  localparam longint unsigned POLL_UNKNOWN = '1;

  // Capture to the state it shows: the bound of a capture's age in clk edges, with one
  // edge of margin for the phase of each clock
  localparam realtime POLL_CLK_PERIOD = 1.66ns;
  localparam realtime POLL_TCK_PERIOD = 37.3ns;
  localparam int unsigned POLL_BOUND = int'((12.0 * POLL_TCK_PERIOD + 8.0 * POLL_CLK_PERIOD) /
                                            POLL_CLK_PERIOD) + 2;
  localparam int unsigned POLL_SCAN = int'(13.0 * POLL_TCK_PERIOD / POLL_CLK_PERIOD);

  // clk edge counts at each Capture-DR edge, taken from the driver's state tracker
  longint unsigned poll_capture_edges[$];
  int unsigned     poll_offsets[int];

  task automatic poll_capture_monitor();
    lb_mfg_tap_e previous;
    previous = u_jtag.state;
    forever begin
      @(posedge tck);
      #(0.1ns);
      if (previous == CAPTURE_DR && ir_loaded == IR_STATUS) begin
        poll_capture_edges.push_back(edge_count);
      end
      previous = u_jtag.state;
    end
  endtask

  // The states a run passes through, in order: before the start, running, running with
  // the lock raised by a mismatch, done
  function automatic void poll_states(bit lock_before, logic [STATUS_DR_W-1:0] start_state,
                                      bit failing,
                                      output logic [STATUS_DR_W-1:0] states[POLL_STATES],
                                      output bit present[POLL_STATES]);
    logic [STATUS_DR_W-1:0] fixed;
    fixed = {abandoned_seen, jtag_refused_expected, 6'b000000};
    states[0] = start_state;
    states[1] = fixed | 8'(lock_before) << 4 | 8'b0000_0001;
    states[2] = fixed | 8'b0001_0001;
    states[3] = fixed | (failing ? 8'b0001_1010 : 8'b0000_0110);
    present[0] = 1'b1;
    present[1] = 1'b1;
    present[2] = failing && !lock_before;
    present[3] = 1'b1;
  endfunction

  // One capture against the state sequence and the age bound
  function automatic void poll_check(logic [STATUS_DR_W-1:0] value, longint unsigned capture,
                                     longint unsigned accept_edge, longint unsigned done_edge,
                                     logic [STATUS_DR_W-1:0] states[POLL_STATES],
                                     bit present[POLL_STATES], ref int unsigned last_state);
    int found;
    int offset;
    found = -1;
    for (int s = int'(last_state); s < POLL_STATES; s++) begin
      if (present[s] && value == states[s]) begin
        found = s;
        break;
      end
    end
    sb.check(found >= 0, capture,
             $sformatf("STATUS %b is no state of the run at or after %b", value,
                       states[last_state]));
    if (found < 0) return;
    last_state = found;
    sb.check(!(capture <= done_edge && found == 3), capture,
             $sformatf("STATUS %b shows DONE %0d edges before it", value, done_edge - capture));
    if (done_edge == POLL_UNKNOWN) return;
    sb.check(!(capture >= done_edge + POLL_BOUND && found != 3), capture,
             $sformatf("STATUS %b still without DONE %0d edges after it", value,
                       capture - done_edge));
    sb.check(!(capture >= accept_edge + POLL_BOUND && found == 0), capture,
             $sformatf("STATUS %b still without BUSY %0d edges after the start", value,
                       capture - accept_edge));
    offset = int'(capture) - int'(done_edge);
    if (offset > -int'(POLL_BOUND) && offset < int'(POLL_BOUND)) begin
      offset = int'($floor(real'(offset) * POLL_CLK_PERIOD / POLL_TCK_PERIOD));
      if (poll_offsets.exists(offset)) poll_offsets[offset]++;
      else poll_offsets[offset] = 1;
    end
  endfunction

  // Captures from now until the clk edge count passes the limit
  task automatic poll_until(longint unsigned limit, longint unsigned accept_edge,
                            longint unsigned done_edge, logic [STATUS_DR_W-1:0] states[POLL_STATES],
                            bit present[POLL_STATES], ref int unsigned last_state);
    logic [STATUS_DR_W-1:0] value;
    longint unsigned capture;
    while (edge_count < limit) begin
      jtag_status(value);
      if (poll_capture_edges.size() != 1) begin
        sb.error(edge_count, $sformatf("%0d STATUS captures seen in one scan",
                                       poll_capture_edges.size()));
        poll_capture_edges.delete();
        continue;
      end
      capture = poll_capture_edges.pop_front();
      poll_check(value, capture, accept_edge, done_edge, states, present, last_state);
    end
  endtask

  task automatic status_poll();
    lb_prog_t prog;
    logic [MISR_W-1:0] signature;
    logic [STATUS_DR_W-1:0] states[POLL_STATES];
    logic [STATUS_DR_W-1:0] start_state;
    bit present[POLL_STATES];
    int unsigned passes;
    int unsigned fails;
    int unsigned captures;
    string summary;
    watchdog_limit = 2_000_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();
    jtag_ir(IR_STATUS);
    fork
      poll_capture_monitor();
    join_none

    // A short program, run once for the model's signature of its one interval
    prog = random_program(1, 1);
    prog.shift_div = 5'd2;
    if (prog.window[0]) prog.window = prog.window + 1;
    prog.patterns = 16'd1;
    run_program(prog);
    signature = regs.sig[0];
    start_state = jtag_status_expected();
    passes = 0;
    fails = 0;
    captures = 0;

    for (int unsigned r = 0; r < POLL_RUNS; r++) begin
      bit failing;
      bit lock_before;
      int unsigned last_state;
      longint unsigned accept_edge;
      longint unsigned done_edge;
      longint unsigned lead;

      // Passing and failing runs in random order, most with a short exit, so the lock of a
      // failing run rises a few cycles before DONE
      failing = r < 2 ? r[0] : 1'($urandom_range(0, 1));
      prog.golden[0] = failing ? ~signature : signature;
      prog.rereset = EXIT_W'($urandom_range(1, 3) + (r % 4 == 3 ? 20 : 0));
      prog.iso_hold = EXIT_W'($urandom_range(1, 3));
      write_program(prog);
      lock_before = sb.lock;
      poll_states(lock_before, start_state, failing, states, present);
      last_state = 0;
      poll_capture_edges.delete();
      wait_cycles($urandom_range(0, 40));

      accept_edge = POLL_UNKNOWN;
      done_edge = POLL_UNKNOWN;

      // Captures across the start, then from a lead before DONE that steps through one
      // scan period from run to run
      fork
        begin
          start_apb();
          accept_edge = edge_count;
          @(negedge clk iff cut_req.test_mode);
          done_edge = edge_count + run_cycles(prog);
          wait_run();
        end
        begin
          wait (accept_edge != POLL_UNKNOWN);
          poll_until(accept_edge + 2 * POLL_BOUND, accept_edge, POLL_UNKNOWN, states, present,
                     last_state);
          wait (done_edge != POLL_UNKNOWN);
          lead = POLL_BOUND + (r * POLL_STEP) % POLL_SCAN;
          wait (edge_count + lead >= done_edge);
          poll_until(done_edge + 2 * POLL_BOUND, accept_edge, done_edge, states, present,
                     last_state);
        end
      join
      sb.check(sb.result.fail == failing && sb.result.pass == !failing && sb.lock == failing,
               edge_count,
               $sformatf("run %0d: pass %0b fail %0b lock %0b, expected a %s", r, sb.result.pass,
                         sb.result.fail, sb.lock, failing ? "fail" : "pass"));
      sb.check(last_state == 3, edge_count,
               $sformatf("run %0d: the last capture shows state %0d, not DONE", r, last_state));
      start_state = states[3];
      if (failing) fails++;
      else passes++;
    end

    foreach (poll_offsets[offset]) captures += poll_offsets[offset];
    $display("%0d runs (%0d passing, %0d failing), %0d captures within %0d edges of DONE",
             POLL_RUNS, passes, fails, captures, POLL_BOUND);
    for (int offset = -14; offset <= 13; offset++) begin
      if (!poll_offsets.exists(offset)) poll_offsets[offset] = 0;
      summary = {summary, $sformatf(" %0d", poll_offsets[offset])};
      if (offset >= -12 && offset <= 12) begin
        sb.check(poll_offsets[offset] != 0, edge_count,
                 $sformatf("no capture in tck period %0d from DONE", offset));
      end
    end
    $display("captures per tck period from 14 before DONE to 13 after:%s", summary);
  endtask
