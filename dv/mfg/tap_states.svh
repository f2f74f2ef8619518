// TAP state machine, instruction decode and the four data registers

  localparam logic [63:0] SCAN_PATTERN = 64'hC3A5_96F0_1E2D_4B78;

  // Random tms walk with tdi held high, checked against a model of the IR and of the IDCODE
  // and BYPASS registers. Shifting ones into the IR after 0101 gives only BYPASS codes, so
  // no other data register can be selected on the walk.
  task automatic tap_walk(int unsigned steps);
    logic [3:0] ir;
    logic [3:0] ir_shift;
    logic [63:0] dr;
    int unsigned dr_length;
    logic sampled;
    logic mode;
    lb_mfg_tap_e previous;
    u_jtag.reset_by_tms();
    ir = IR_IDCODE;
    ir_shift = '0;
    dr = '0;
    dr_length = 1;
    for (int n = 0; n < int'(steps); n++) begin
      if ($urandom_range(0, 199) == 0) begin
        u_jtag.pulse_trst($urandom_range(1, 3));
        ir = IR_IDCODE;
        continue;
      end
      previous = u_jtag.state;
      mode = $urandom_range(0, 99) < 40;
      u_jtag.clock(mode, 1'b1, sampled);
      case (previous)
        TEST_LOGIC_RESET: ir = IR_IDCODE;
        CAPTURE_IR: ir_shift = IR_CAPTURE;
        SHIFT_IR: begin
          sb.check(sampled == ir_shift[0], edge_count,
                   $sformatf("walk step %0d: tdo %b in Shift-IR, expected %b", n, sampled,
                             ir_shift[0]));
          ir_shift = {1'b1, ir_shift[3:1]};
        end
        UPDATE_IR: ir = ir_shift;
        CAPTURE_DR: begin
          if (ir == IR_IDCODE) begin
            dr = 64'(CFG.idcode);
            dr_length = 32;
          end else if (ir != IR_REGACC && ir != IR_STATUS) begin
            dr = '0;
            dr_length = 1;
          end else begin
            sb.error(edge_count, $sformatf("walk reached instruction %b", ir));
          end
        end
        SHIFT_DR: begin
          sb.check(sampled == dr[0], edge_count,
                   $sformatf("walk step %0d: tdo %b in Shift-DR with IR %b, expected %b", n,
                             sampled, ir, dr[0]));
          dr = dr >> 1;
          dr[dr_length-1] = 1'b1;
        end
        default: ;
      endcase
    end

    // Back to Run-Test/Idle through Test-Logic-Reset
    u_jtag.reset_by_tms();
    ir_loaded = IR_IDCODE;
  endtask

  // Tms paths from Run-Test/Idle to every state, read from the right
  function automatic logic [7:0] path_to(lb_mfg_tap_e target, output int unsigned length);
    case (target)
      TEST_LOGIC_RESET: begin length = 3; return 8'b111; end
      RUN_TEST_IDLE: begin length = 0; return 8'b0; end
      SELECT_DR: begin length = 1; return 8'b1; end
      CAPTURE_DR: begin length = 2; return 8'b01; end
      SHIFT_DR: begin length = 3; return 8'b001; end
      EXIT1_DR: begin length = 3; return 8'b101; end
      PAUSE_DR: begin length = 4; return 8'b0101; end
      EXIT2_DR: begin length = 5; return 8'b10101; end
      UPDATE_DR: begin length = 4; return 8'b1101; end
      SELECT_IR: begin length = 2; return 8'b11; end
      CAPTURE_IR: begin length = 3; return 8'b011; end
      SHIFT_IR: begin length = 4; return 8'b0011; end
      EXIT1_IR: begin length = 4; return 8'b1011; end
      PAUSE_IR: begin length = 5; return 8'b01011; end
      EXIT2_IR: begin length = 6; return 8'b101011; end
      default: begin length = 5; return 8'b11011; end
    endcase
  endfunction

  task automatic goto_state(lb_mfg_tap_e target);
    logic [7:0] path;
    int unsigned length;
    path = path_to(target, length);
    for (int i = 0; i < int'(length); i++) u_jtag.step(path[i]);
    u_jtag.expect_state(target);
  endtask

  // IDCODE must be selected: 32 bits, then the bits shifted in
  task automatic check_idcode_selected(string where);
    logic [JTAG_DR_W-1:0] captured;
    u_jtag.dr_scan(64, SCAN_PATTERN, captured);
    sb.check(captured == {SCAN_PATTERN[31:0], CFG.idcode}, edge_count,
             $sformatf("%s: IDCODE scan gave %h", where, captured));
  endtask

  // Every code: the register length from a 64-bit scan, and the value captured
  task automatic check_instruction(logic [3:0] code);
    logic [JTAG_DR_W-1:0] data;
    logic [JTAG_DR_W-1:0] captured;
    logic [JTAG_DR_W-1:0] expected;
    lb_mfg_regacc_t harmless;
    data = SCAN_PATTERN;
    jtag_ir(code);
    case (code)
      IR_IDCODE: expected = {SCAN_PATTERN[31:0], CFG.idcode};
      IR_REGACC: begin
        // The bits left in the register after 64 shifts must make a read of ID
        harmless = regacc_request(1'b0, ADDR_ID, '0);
        data = {harmless, data[18:0]};
        expected = {data[18:0], 45'(0)};
      end
      IR_STATUS: expected = {data[55:0], jtag_status_expected()};
      default: expected = {data[62:0], 1'b0};
    endcase
    u_jtag.dr_scan(64, data, captured);
    if (code == IR_REGACC) begin
      // Only RESULT is defined after a TAP reset, and no access has been made yet
      sb.check(captured[63:45] == expected[63:45] && captured[44:43] == RESULT_DONE, edge_count,
               $sformatf("REGACC scan gave %h", captured));
      u_jtag.idle(JTAG_IDLE);
    end else begin
      sb.check(captured == expected, edge_count,
               $sformatf("instruction %b: scan gave %h, expected %h", code, captured, expected));
    end
  endtask

  task automatic tap_states();
    logic [JTAG_DR_W-1:0] captured;
    logic [JTAG_DR_W-1:0] ir_bits;
    lb_mfg_regacc_t reply;
    lb_prog_t prog;
    watchdog_limit = 1_500_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();

    // After the reset: IDCODE, and the IR is four bits long
    check_idcode_selected("after trst_n");
    u_jtag.ir_scan_bits(8, 64'hF0, ir_bits);
    sb.check(ir_bits[7:0] == {4'b0000, IR_CAPTURE}, edge_count,
             $sformatf("8-bit IR scan gave %b", ir_bits[7:0]));
    ir_loaded = IR_BYPASS;
    u_jtag.dr_scan(33, SCAN_PATTERN, captured);
    sb.check(captured[32:0] == {SCAN_PATTERN[31:0], 1'b0}, edge_count,
             $sformatf("BYPASS after a long IR scan gave %h", captured[32:0]));

    // Every instruction code, REGACC first so that its capture is the one after the reset
    check_instruction(IR_REGACC);
    for (int code = 0; code < 16; code++) check_instruction(4'(code));
    jtag_read_check(ADDR_ID);

    // Random walk over the state machine, with trst_n pulses
    tap_walk(1500);

    // Five tck cycles with tms high reach Test-Logic-Reset from every state, and so does trst_n
    for (int target = 0; target < 16; target++) begin
      jtag_ir(IR_BYPASS);
      goto_state(lb_mfg_tap_e'(target));
      u_jtag.reset_by_tms();
      ir_loaded = IR_IDCODE;
      check_idcode_selected($sformatf("tms reset from %s", lb_mfg_tap_e'(target)));
      jtag_ir(IR_BYPASS);
      goto_state(lb_mfg_tap_e'(target));
      reset_tap();
      check_idcode_selected($sformatf("trst_n from %s", lb_mfg_tap_e'(target)));
    end

    // Pause-DR in the middle of a scan keeps the register
    jtag_ir(IR_IDCODE);
    u_jtag.dr_scan(64, SCAN_PATTERN, captured, 13);
    sb.check(captured == {SCAN_PATTERN[31:0], CFG.idcode}, edge_count,
             $sformatf("IDCODE scan with a pause gave %h", captured));

    // REGACC reads and writes, one of them through Pause-DR
    jtag_read_check(ADDR_ID);
    jtag_write(ADDR_HOLD_SEED + 12'h4, 32'h0000_A5C3, 20);
    jtag_read_check(ADDR_HOLD_SEED + 12'h4);
    apb_read_check(ADDR_HOLD_SEED + 12'h4);
    jtag_write(ADDR_XMASK + 12'h8, 32'h8130_0421);
    apb_read_check(ADDR_XMASK + 12'h8);
    jtag_read_check(ADDR_XMASK + 12'h8);

    // STATUS: idle, busy during a run, and its result after a failing and a passing run
    jtag_status_check();
    prog = random_program(2, 2);
    write_program(prog);
    start_apb();
    wait_cycles(300);
    jtag_status_check();
    wait_run();
    jtag_status_check();
    for (int k = 0; k < int'(prog.intervals); k++) prog.golden[k] = sb.signatures[k];
    run_program(prog);
    jtag_status_check();
    apb_write(ADDR_STATUS, 32'h0000_0002);
    jtag_status_check();
  endtask
