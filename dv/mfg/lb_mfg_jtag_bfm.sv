// JTAG driver with a free-running tck, a TAP state tracker and tdo/tdo_en checks
module lb_mfg_jtag_bfm
  import lb_mfg_model_pkg::*;
#(
    parameter realtime HALF_PERIOD = 18.65ns,
    parameter realtime FIRST_EDGE  = 7.77ns
) (
    output logic tck,
    output logic trst_n,
    output logic tms,
    output logic tdi,
    input  logic tdo,
    input  logic tdo_en
);
  timeunit 1ns; timeprecision 10ps;


  localparam int unsigned MAX_DR = 64;
  localparam int unsigned IR_W = 4;
  localparam realtime DRIVE_DELAY = 2ns;

  lb_mfg_tap_e     state;
  longint unsigned rises;
  logic            tdo_sample;
  int unsigned     errors;
  int unsigned     checks;

  // Cleared by tests that reset the TAP in the middle of a scan
  bit              check_scan_end = 1'b1;
  realtime         last_fall;
  realtime         last_trst;

  // Rising edges that entered these states, for tests that time other events against the
  // Update-DR edge, which comes one tck period after Exit1-DR
  event            exit1_dr_entered;
  event            update_dr_entered;
  event            update_ir_entered;

  // The edge that leaves Update-DR, at which a REGACC update takes effect
  event            update_dr_left;

  // Set by a test to stop tck low after its next falling edge, cleared to restart it
  bit              hold_low = 1'b0;

  function automatic void error(string text);
    errors++;
    if (errors <= 50) $display("%0t: JTAG ERROR %s", $realtime, text);
  endfunction

  function automatic lb_mfg_tap_e next_state(lb_mfg_tap_e current, logic mode);
    case (current)
      TEST_LOGIC_RESET: return mode ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: return mode ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: return mode ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return mode ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return mode ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: return mode ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return mode ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: return mode ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: return mode ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return mode ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return mode ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: return mode ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return mode ? UPDATE_IR : SHIFT_IR;
      default: return mode ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  // Test clock
  initial begin
    tck = 1'b0;
    trst_n = 1'b1;
    tms = 1'b1;
    tdi = 1'b0;
    state = TEST_LOGIC_RESET;
    rises = 0;
    errors = 0;
    checks = 0;
    last_fall = 0;
    last_trst = 0;
    #(FIRST_EDGE);
    forever begin
      tck = 1'b1;
      #(HALF_PERIOD);
      tck = 1'b0;
      #(HALF_PERIOD);
      wait (!hold_low);
    end
  end

  // Tracker: tdo_en must be high exactly in the shift states, and tdo is sampled here
  always @(posedge tck) begin
    rises++;
    if (trst_n && $realtime - last_trst > 2 * HALF_PERIOD) begin
      checks++;
      if (tdo_en !== (state == SHIFT_DR || state == SHIFT_IR)) begin
        error($sformatf("tdo_en %b in state %s", tdo_en, state.name()));
      end
    end
    tdo_sample = tdo;
    if (!trst_n) begin
      state = TEST_LOGIC_RESET;
    end else begin
      if (state == UPDATE_DR)->update_dr_left;
      state = next_state(state, tms);
      if (state == EXIT1_DR)->exit1_dr_entered;
      if (state == UPDATE_DR)->update_dr_entered;
      if (state == UPDATE_IR)->update_ir_entered;
    end
  end

  always @(negedge tck) last_fall = $realtime;

  always @(negedge trst_n) begin
    state = TEST_LOGIC_RESET;
    last_trst = $realtime;
  end

  always @(posedge trst_n) last_trst = $realtime;

  // tdo and tdo_en change only on a falling edge of tck, or with trst_n
  always @(tdo or tdo_en) begin
    if ($realtime > FIRST_EDGE && tdo_en && $realtime != last_fall && $realtime != last_trst) begin
      error($sformatf("tdo/tdo_en changed %0t after the falling edge", $realtime - last_fall));
    end
  end

  // Every tms and tdi sequence runs in this one process. Tests call the tasks below, which
  // hand it a sequence and wait, so Verilator does not copy the tck loop into every caller.
  localparam int unsigned MAX_SEQUENCE = 128;

  logic        [MAX_SEQUENCE-1:0] sequence_tms;
  logic        [MAX_SEQUENCE-1:0] sequence_tdi;
  logic        [MAX_SEQUENCE-1:0] sequence_tdo;
  int unsigned                    sequence_length;
  bit                             sequence_pending = 1'b0;

  // tms and tdi change after the falling edge, tdo is taken at the rising edge
  initial begin
    forever begin
      wait (sequence_pending);
      for (int i = 0; i < int'(sequence_length); i++) begin
        @(negedge tck);
        #(DRIVE_DELAY);
        tms = sequence_tms[i];
        tdi = sequence_tdi[i];
        @(posedge tck);
        #(0.1ns);
        sequence_tdo[i] = tdo_sample;
      end
      sequence_pending = 1'b0;
    end
  end

  task automatic run_sequence(input int unsigned length, input logic [MAX_SEQUENCE-1:0] mode,
                              input logic [MAX_SEQUENCE-1:0] data,
                              output logic [MAX_SEQUENCE-1:0] sampled);
    wait (!sequence_pending);
    sequence_length = length;
    sequence_tms = mode;
    sequence_tdi = data;
    sequence_pending = 1'b1;
    wait (!sequence_pending);
    sampled = sequence_tdo;
  endtask

  task automatic clock(input logic mode, input logic data, output logic sampled);
    logic [MAX_SEQUENCE-1:0] bits;
    run_sequence(1, MAX_SEQUENCE'(mode), MAX_SEQUENCE'(data), bits);
    sampled = bits[0];
  endtask

  task automatic step(input logic mode);
    logic [MAX_SEQUENCE-1:0] bits;
    run_sequence(1, MAX_SEQUENCE'(mode), '0, bits);
  endtask

  task automatic idle(input int unsigned cycles);
    logic [MAX_SEQUENCE-1:0] bits;
    int unsigned left;
    left = cycles;
    while (left > 0) begin
      run_sequence(left > MAX_SEQUENCE ? MAX_SEQUENCE : left, '0, '0, bits);
      left -= left > MAX_SEQUENCE ? MAX_SEQUENCE : left;
    end
  endtask

  // Five tck cycles with tms high, then Run-Test/Idle
  task automatic reset_by_tms();
    logic [MAX_SEQUENCE-1:0] bits;
    run_sequence(5, MAX_SEQUENCE'(5'b11111), '0, bits);
    expect_state(TEST_LOGIC_RESET);
    step(1'b0);
  endtask

  // Asynchronous TAP reset, asserted and released away from the tck edges
  task automatic pulse_trst(input int unsigned cycles);
    wait (!sequence_pending);
    @(negedge tck);
    #(5ns);
    trst_n = 1'b0;
    tms = 1'b1;
    repeat (cycles) @(negedge tck);
    #(5ns);
    trst_n = 1'b1;
  endtask

  // trst_n at once, for tests that place it against clk
  function automatic void set_trst(input logic value);
    trst_n = value;
    if (!value) tms = 1'b1;
  endfunction

  function automatic void expect_state(input lb_mfg_tap_e expected);
    checks++;
    if (state != expected) error($sformatf("in %s, expected %s", state.name(), expected.name()));
  endfunction

  // Scans start and end in Run-Test/Idle. An IR scan longer than the register shows the
  // register length, because the first bits shifted in come out after it.
  task automatic ir_scan_bits(input int unsigned length, input logic [MAX_DR-1:0] data,
                              output logic [MAX_DR-1:0] captured);
    logic [MAX_SEQUENCE-1:0] mode;
    logic [MAX_SEQUENCE-1:0] bits;
    logic [MAX_SEQUENCE-1:0] sampled;
    expect_state(RUN_TEST_IDLE);
    mode = MAX_SEQUENCE'(4'b0011);
    bits = '0;
    for (int i = 0; i < int'(length); i++) bits[4+i] = data[i];
    mode[3+length] = 1'b1;
    mode[4+length] = 1'b1;
    run_sequence(length + 6, mode, bits, sampled);
    captured = '0;
    for (int i = 0; i < int'(length); i++) captured[i] = sampled[4+i];
    if (check_scan_end) expect_state(RUN_TEST_IDLE);
  endtask

  task automatic ir_scan(input logic [IR_W-1:0] code, output logic [IR_W-1:0] captured);
    logic [MAX_DR-1:0] bits;
    ir_scan_bits(IR_W, MAX_DR'(code), bits);
    captured = bits[IR_W-1:0];
  endtask

  // A DR scan of length bits, least significant first. With pause_at above zero the scan
  // stops in Pause-DR after that many bits and resumes through Exit2-DR.
  task automatic dr_scan(input int unsigned length, input logic [MAX_DR-1:0] data,
                         output logic [MAX_DR-1:0] captured, input int unsigned pause_at = 0);
    logic [MAX_SEQUENCE-1:0] mode;
    logic [MAX_SEQUENCE-1:0] bits;
    logic [MAX_SEQUENCE-1:0] sampled;
    int unsigned position[MAX_DR];
    int unsigned n;
    expect_state(RUN_TEST_IDLE);
    mode = MAX_SEQUENCE'(3'b001);
    bits = '0;
    n = 3;
    for (int i = 0; i < int'(length); i++) begin
      if (pause_at != 0 && i == int'(pause_at)) begin
        // Pause-DR, stay, Exit2-DR, Shift-DR
        mode[n+2] = 1'b1;
        n += 4;
      end
      position[i] = n;
      bits[n] = data[i];
      mode[n] = i == int'(length) - 1 || (pause_at != 0 && i == int'(pause_at) - 1);
      n++;
    end
    mode[n] = 1'b1;
    run_sequence(n + 2, mode, bits, sampled);
    captured = '0;
    for (int i = 0; i < int'(length); i++) captured[i] = sampled[position[i]];
    if (check_scan_end) expect_state(RUN_TEST_IDLE);
  endtask

  // From Run-Test/Idle through Capture-DR straight to Exit1-DR and Update-DR, so the update
  // takes what was captured
  task automatic dr_capture_update();
    logic [MAX_SEQUENCE-1:0] sampled;
    expect_state(RUN_TEST_IDLE);
    run_sequence(5, MAX_SEQUENCE'(5'b01101), '0, sampled);
    if (check_scan_end) expect_state(RUN_TEST_IDLE);
  endtask

  // Two DR scans with the second started from Update-DR through Select-DR, so its capture
  // comes three tck periods after the first update
  task automatic dr_scan_pair(
      input int unsigned length, input logic [MAX_DR-1:0] first, input logic [MAX_DR-1:0] second,
      output logic [MAX_DR-1:0] captured_first, output logic [MAX_DR-1:0] captured_second);
    logic [MAX_SEQUENCE-1:0] mode;
    logic [MAX_SEQUENCE-1:0] bits;
    logic [MAX_SEQUENCE-1:0] sampled;
    int unsigned start;
    expect_state(RUN_TEST_IDLE);
    mode = MAX_SEQUENCE'(3'b001);
    bits = '0;
    for (int i = 0; i < int'(length); i++) bits[3+i] = first[i];
    mode[2+length] = 1'b1;
    mode[3+length] = 1'b1;
    mode[4+length] = 1'b1;
    start = length + 7;
    for (int i = 0; i < int'(length); i++) bits[start+i] = second[i];
    mode[start+length-1] = 1'b1;
    mode[start+length]   = 1'b1;
    run_sequence(start + length + 2, mode, bits, sampled);
    captured_first  = '0;
    captured_second = '0;
    for (int i = 0; i < int'(length); i++) begin
      captured_first[i]  = sampled[3+i];
      captured_second[i] = sampled[start+i];
    end
    if (check_scan_end) expect_state(RUN_TEST_IDLE);
  endtask

endmodule
