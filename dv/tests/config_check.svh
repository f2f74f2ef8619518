// Refused programs: each error code, the lowest code first, and the check timing

  // A legal program with one fault of the given code
  function automatic lb_prog_t faulty_program(lb_err_e code);
    lb_prog_t prog;
    int unsigned k;
    prog = random_program(2, 4);
    k = $urandom_range(0, int'(prog.intervals) - 1);
    case (code)
      ERR_SHIFT_DIV: prog.shift_div = $urandom_range(0, 1) ? DIV_W'($urandom_range(0, 1)) :
                                                                DIV_W'($urandom_range(17, 31));
      ERR_SHIFT_LEN: prog.shift_len = $urandom_range(0, 1) ? '0 : LEN_W'($urandom_range(257, 511));
      ERR_SHORT_SHIFT: prog.shift_len = prog.shift_len - 1;
      ERR_COUNT: begin
        case ($urandom_range(0, 2))
          0: prog.patterns = '0;
          1: prog.intervals = '0;
          default: prog.intervals = 4'($urandom_range(9, 15));
        endcase
      end
      ERR_SCHEDULE: prog.run_length = '0;
      ERR_FIELD: begin
        case ($urandom_range(0, 7))
          0: prog.stagger = DEAD_W'($urandom_range(0, MIN_STAGGER - 1));
          1: prog.se_lead = '0;
          2: prog.se_trail = '0;
          3: prog.se_settle = '0;
          4: prog.so_release = '0;
          5: begin
            prog.se_lead = DEAD_W'($urandom_range(1, 14));
            prog.so_release = prog.se_lead + 1;
          end
          6: prog.rereset = '0;
          default: prog.iso_hold = '0;
        endcase
        prog.window = 8'd255;
      end
      ERR_WINDOW: prog.window = WINDOW_W'(window_min(prog) - 1);
      ERR_ODD_WINDOW: begin
        prog.shift_div = 5'd2;
        prog.window = WINDOW_W'(window_min(prog) | 1);
      end
      ERR_ZERO_SEED: begin
        if ($urandom_range(0, 1)) prog.seed[k] = '0;
        else prog.hold_seed[k] = '0;
      end
      // Unmask every X-source chain, or only the lowest one
      ERR_UNMASKED_X: begin
        if ($urandom_range(0, 1)) prog.x_mask[k] = prog.x_mask[k] & ~CFG.x_source_chains;
        else prog.x_mask[k] = prog.x_mask[k] & ~(CFG.x_source_chains & -CFG.x_source_chains);
      end
      default: ;
    endcase
    return prog;
  endfunction

  // Start a refused program: DONE in the cycle after the 16-cycle check, no power request
  task automatic start_refused(lb_prog_t prog, lb_err_e code);
    longint unsigned done_cycle;
    write_program(prog);
    sb.check(config_error(prog, CFG) == code, edge_count,
             $sformatf("the model gives code %0d for a program with fault %0d",
                       config_error(prog, CFG), code));
    start_apb();
    sb.state = SB_IDLE;
    done_cycle = 0;
    for (int i = 0; i < CHECK_CYCLES + 8; i++) begin
      @(negedge clk);
      sb.check(!pmu_req, edge_count, "power requested for a refused program");
      if (irq && done_cycle == 0) done_cycle = edge_count;
    end
    sb.check(done_cycle == start_cycle + CHECK_CYCLES + 1, edge_count,
             $sformatf("refused start at %0d ended in cycle %0d", start_cycle, done_cycle));
    busy_expected = 1'b0;
    done_expected = 1'b1;
    err_expected = code;
    sb.result.done = 1'b1;
    apb_read_check(ADDR_STATUS);
  endtask

  task automatic config_check();
    lb_prog_t prog;
    lb_prog_t worse;
    watchdog_limit = 1_000_000;
    sb.check(!CFG.post_enable, 0, "config_check needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));
    for (int code = ERR_SHIFT_DIV; code <= ERR_UNMASKED_X; code++) begin
      prog = faulty_program(lb_err_e'(code));
      $display("%0d: fault %0d: %s", edge_count, code, describe(prog));
      start_refused(prog, lb_err_e'(code));

      // The same fault with a higher one added still reports the lower code
      if (code < ERR_UNMASKED_X) begin
        worse = prog;
        worse.x_mask[0] = '0;
        start_refused(worse, lb_err_e'(code));
      end
    end

    // A legal program still runs afterwards
    prog = random_program(2, 2);
    run_program(prog);
  endtask
