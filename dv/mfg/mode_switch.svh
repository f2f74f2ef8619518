// Weighted, compressed and weighted runs back to back, with SIG[k] read over both buses

  function automatic lb_prog_t mode_switch_comp_program();
    lb_prog_t prog;
    prog = comp_default_program(2, 2);
    prog.shift_div = 5'd5;
    prog.core_pulses = 2'd2;
    prog.half_pulses = 2'd1;
    prog.window = 8'd30;
    return prog;
  endfunction

  function automatic void mode_switch_requests(ref lb_mfg_request_t requests[$]);
    requests.push_back(request(0, mode_switch_comp_program(), 301));
  endfunction

  task automatic weighted_with_signatures(lb_prog_t prog, lb_src_e source);
    $display("%0d: %s", edge_count, describe(prog));
    run_program(prog, source);
    read_signatures(1'b0);
    read_signatures(1'b1);
  endtask

  task automatic mode_switch();
    lb_prog_t first;
    lb_prog_t second;
    watchdog_limit = 1_500_000;
    reset_block(5);
    reset_tap();
    settle_after_reset();
    read_signatures(1'b0);

    // The first weighted run with random goldens, so it fails and raises the lock
    first = random_program(3, 8);
    first.intervals = 4'd8;
    weighted_with_signatures(first, SRC_APB);

    // A compressed run clears every SIG and keeps the lock
    run_compressed(mode_switch_comp_program(), 0, SRC_JTAG);
    read_signatures(1'b0);
    jtag_read_check(ADDR_SIG);
    jtag_read_check(ADDR_SIG + 12'h03C);
    apb_read_check(ADDR_MODE);

    // Back to weighted mode, with the model's signatures as goldens so the run passes
    second = random_program(2, 3);
    second.compactor_mask = CFG.x_source_chains;
    weighted_with_signatures(second, SRC_JTAG);
    for (int k = 0; k < int'(second.intervals); k++) second.golden[k] = regs.sig[k];
    second.seed[0] = ~second.seed[0];
    weighted_with_signatures(second, SRC_APB);
    sb.check(sb.result.fail_map[0], edge_count,
             $sformatf("fail map %b with only interval 0 reseeded", sb.result.fail_map));
    second.seed[0] = ~second.seed[0];
    run_program(second, SRC_APB);
    sb.check(sb.result.pass && !fail_lock, edge_count, "run with the model's signatures failed");
    read_signatures(1'b0);
  endtask

  function automatic void pattern_requests(string name, ref lb_mfg_request_t requests[$]);
    requests.delete();
    case (name)
      "comp_default": comp_default_requests(requests);
      "comp_mixed": comp_mixed_requests(requests);
      "mode_switch": mode_switch_requests(requests);
      default: ;
    endcase
  endfunction
