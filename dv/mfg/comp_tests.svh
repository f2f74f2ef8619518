// Compressed runs: encoded test cubes through the decompressor, every strobe compared

  // The default program of the specification in compressed mode
  function automatic lb_prog_t comp_default_program(int unsigned patterns, int unsigned intervals);
    lb_prog_t prog;
    prog = LB_PROG_DEFAULT;
    prog.patterns = PATTERN_W'(patterns);
    prog.intervals = 4'(intervals);
    prog.compressed = 1'b1;
    prog.compactor_mask = CFG.x_source_chains;
    return prog;
  endfunction

  // Three programs away from the defaults: the shortest divide with one core and four half
  // pulses, a mid divide with four core pulses, and the longest divide and window
  function automatic lb_prog_t comp_mixed_program(int unsigned variant);
    lb_prog_t prog;
    prog = comp_default_program(1, 1);
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = '0;
    case (variant)
      0: begin
        prog.shift_div = 5'd3;
        prog.core_pulses = 2'd0;
        prog.half_pulses = 2'd3;
        prog.stagger = 4'd5;
        prog.se_lead = 4'd3;
        prog.so_release = 4'd3;
        prog.se_trail = 4'd2;
        prog.se_settle = 4'd6;
        prog.window = 8'd25;
        prog.patterns = 16'd5;
        prog.intervals = 4'd3;
        prog.compactor_mask = CFG.x_source_chains | 32'h0842_1081;
        prog.rereset = 8'd3;
        prog.iso_hold = 8'd7;
      end
      1: begin
        prog.shift_div = 5'd7;
        prog.core_pulses = 2'd3;
        prog.half_pulses = 2'd0;
        prog.stagger = 4'd9;
        prog.se_lead = 4'd6;
        prog.so_release = 4'd1;
        prog.se_trail = 4'd7;
        prog.se_settle = 4'd2;
        prog.window = 8'd40;
        prog.patterns = 16'd2;
        prog.intervals = 4'd2;
        prog.compactor_mask = CFG.x_source_chains | 32'hF000_0003;
        prog.rereset = 8'd40;
        prog.iso_hold = 8'd1;
      end
      default: begin
        prog.shift_div = 5'd16;
        prog.core_pulses = 2'd1;
        prog.half_pulses = 2'd2;
        prog.stagger = 4'd15;
        prog.se_lead = 4'd15;
        prog.so_release = 4'd15;
        prog.se_trail = 4'd15;
        prog.se_settle = 4'd15;
        prog.window = 8'd255;
        prog.patterns = 16'd1;
        prog.intervals = 4'd2;
        prog.rereset = 8'd1;
        prog.iso_hold = 8'd2;
      end
    endcase
    return prog;
  endfunction

  function automatic void comp_default_requests(ref lb_mfg_request_t requests[$]);
    requests.push_back(request(0, comp_default_program(8, 2), 101));
    requests.push_back(request(1, comp_default_program(3, 1), 102));
  endfunction

  function automatic void comp_mixed_requests(ref lb_mfg_request_t requests[$]);
    for (int v = 0; v < 3; v++) requests.push_back(request(v, comp_mixed_program(v), 201 + v));
  endfunction

  // Start a program that the check refuses, and see DONE with the code after 16 cycles
  task automatic start_refused(lb_prog_t prog, lb_err_e code);
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    logic [31:0] ctrl;
    write_program(prog);
    sb.check(mfg_config_error(prog, CFG) == code, edge_count,
             $sformatf("the model gives code %0d, the test expects %0d",
                       mfg_config_error(prog, CFG), code));
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    apb_write(ADDR_CTRL, ctrl);
    start_cycle = u_apb.access_cycle;
    done_cycle = 0;
    for (int i = 0; i < CHECK_CYCLES + 8; i++) begin
      @(negedge clk);
      sb.check(!pmu_req && !chan_strobe, edge_count, "power or strobe for a refused program");
      if (irq && done_cycle == 0) done_cycle = edge_count;
    end
    sb.check(done_cycle == start_cycle + CHECK_CYCLES + 1, edge_count,
             $sformatf("refused start at %0d ended in cycle %0d", start_cycle, done_cycle));
    busy_expected = 1'b0;
    done_expected = 1'b1;
    err_expected = code;
    sb.result.done = 1'b1;
    sb.result.pass = 1'b0;
    sb.result.fail = 1'b0;
    sb.result.aborted = 1'b0;
    sb.result.fail_map = '0;
    sb.result.source = SRC_APB;
    regs.clear_signatures();
    apb_read_check(ADDR_STATUS);
  endtask

  task automatic run_compressed(lb_prog_t prog, int unsigned set, lb_src_e source);
    lb_mfg_pattern_set data;
    data = pattern_set(set, prog);
    if (data == null) return;
    sb.check(mfg_config_error(prog, CFG) == ERR_NONE, edge_count, "compressed program refused by the model");
    $display("%0d: %s", edge_count, describe(prog));
    run_program(prog, source, data);
    sb.check(sb.result.length == comp_run_cycles(prog), edge_count,
             $sformatf("compressed run took %0d cycles, formula %0d", sb.result.length,
                       comp_run_cycles(prog)));
    sb.check(u_tester.applied == comp_sb.run.strobes, edge_count,
             $sformatf("tester applied %0d strobes, %0d expected", u_tester.applied,
                       comp_sb.run.strobes));
    u_tester.applied = 0;
  endtask

  task automatic comp_default();
    watchdog_limit = 200_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    run_compressed(comp_default_program(8, 2), 0, SRC_APB);
    read_signatures(1'b0);
    run_compressed(comp_default_program(3, 1), 1, SRC_JTAG);
    jtag_status_check(8'h7F);
  endtask

  task automatic comp_mixed();
    lb_prog_t prog;
    watchdog_limit = 400_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();

    // Compressed mode is refused with a divide of 2, and an X source must be in COMP_MASK
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    prog = comp_mixed_program(0);
    prog.shift_div = 5'd2;
    prog.window = 8'd26;
    start_refused(prog, ERR_MODE);
    prog = comp_mixed_program(0);
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = '1;
    prog.compactor_mask = prog.compactor_mask & ~(32'(1) << 21);
    start_refused(prog, ERR_UNMASKED_X);

    run_compressed(comp_mixed_program(0), 0, SRC_APB);
    apb_write(ADDR_CTRL, 32'h0);
    run_compressed(comp_mixed_program(1), 1, SRC_JTAG);
    run_compressed(comp_mixed_program(2), 2, SRC_APB);
  endtask
