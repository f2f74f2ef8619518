// Runs whose pattern log the netlist flow checks (+pattern_log=FILE)

  // Unequal chains, long capture, holding, and a set switch on the reseed of interval 1
  function automatic lb_prog_t netlist_mixed_program(lb_prog_t base);
    lb_prog_t prog;
    prog = base;
    prog.shift_div = 5'd3;
    prog.core_pulses = 2'd3;
    prog.half_pulses = 2'd3;
    prog.stagger = 4'd5;
    prog.se_lead = 4'd6;
    prog.so_release = 4'd3;
    prog.se_trail = 4'd2;
    prog.se_settle = 4'd3;
    prog.window = 8'd31;
    prog.patterns = 16'd16;
    prog.intervals = 4'd3;
    prog.hold_density = 4'd9;
    prog.hold_enable = 32'hF0F0_3C3D;
    prog.run_length[0] = 16'd5;
    prog.run_length[1] = 16'd11;
    prog.run_length[2] = 16'd0;
    prog.run_length[3] = 16'd7;
    prog.x_mask[0] = CFG.x_source_chains;
    prog.x_mask[1] = CFG.x_source_chains | 32'h0000_0080;
    prog.x_mask[2] = CFG.x_source_chains | 32'h8000_0001;
    return prog;
  endfunction

  // +netlist=default|mixed, +patterns=P and +intervals=I override the counts, +density=D and
  // +hold_enable=H (hex) the holding, +hold=off|on sets the hold density to zero or to that
  // of the POST program, and +weights=uniform puts every chain on weight 1/2
  task automatic netlist_run();
    lb_prog_t prog;
    string kind;
    string hold;
    string weights;
    int unsigned count;
    logic [NUM_CHAINS-1:0] enable;
    if (!$value$plusargs("netlist=%s", kind)) kind = "default";
    prog = CFG.post;
    if (kind == "mixed") prog = netlist_mixed_program(prog);
    else sb.check(kind == "default", 0, $sformatf("unknown netlist run %s", kind));
    if ($value$plusargs("patterns=%d", count)) prog.patterns = PATTERN_W'(count);
    if ($value$plusargs("intervals=%d", count)) prog.intervals = 4'(count);
    if ($value$plusargs("density=%d", count)) prog.hold_density = DENSITY_W'(count);
    if ($value$plusargs("hold_enable=%h", enable)) prog.hold_enable = enable;
    if ($value$plusargs("hold=%s", hold)) begin
      sb.check(hold == "off" || hold == "on", 0, $sformatf("unknown hold switch %s", hold));
      if (hold == "off") prog.hold_density = DENSITY_W'(0);
      else if (!$value$plusargs("density=%d", count)) prog.hold_density = CFG.post.hold_density;
    end
    if ($value$plusargs("weights=%s", weights)) begin
      sb.check(weights == "uniform" || weights == "post", 0,
               $sformatf("unknown weights %s", weights));
      if (weights == "uniform") begin
        prog.weight_plane = LB_PROG_DEFAULT.weight_plane;
        prog.run_length = LB_PROG_DEFAULT.run_length;
      end
    end
    sb.check(config_error(prog, CFG) == ERR_NONE, 0, "netlist run program is refused");
    sb.check(!CFG.post_enable, 0, "netlist_run needs the build without POST");
    watchdog_limit = run_cycles(prog) + 100_000;
    $display("netlist run %s: %s", kind, describe(prog));

    reset_block(5);
    wait_cycles(int'(CFG.post.rereset) + int'(CFG.post.iso_hold) + 16);
    run_program(prog);
  endtask
