// CUT flop toggles per shift edge, holding off and on, at the default shift and window

  // One run: toggles of the shift edges of loads 1 to N-1, which both unload a response and
  // load a pattern, the rate at which neighbouring unload samples differ, and per chain the
  // rates at which neighbouring load and unload bits differ
  task automatic measure_toggles(lb_prog_t prog, output real per_shift, output real differ_rate,
                                 output real load_rate[NUM_CHAINS],
                                 output real unload_rate[NUM_CHAINS]);
    longint unsigned cycle0;
    longint unsigned cycle;
    longint unsigned period;
    longint unsigned load_cycles;
    longint unsigned offset;
    longint unsigned last_count;
    longint unsigned shift_toggles;
    longint unsigned shift_edges;
    longint unsigned differ;
    longint unsigned pairs;
    int unsigned load;
    int unsigned loads;
    int unsigned sample;
    bit flag_now;
    bit flag_last;
    bit first;
    chains_t so_last;
    chains_t si_last;
    chains_t valid;
    chains_t observed;
    chains_t loaded;
    longint unsigned load_changes[NUM_CHAINS];
    longint unsigned unload_changes[NUM_CHAINS];
    longint unsigned chain_pairs[NUM_CHAINS];
    period = longint'(prog.shift_len) * prog.shift_div + prog.window;
    load_cycles = longint'(prog.shift_len) * prog.shift_div;
    loads = int'(prog.patterns) * int'(prog.intervals);
    shift_toggles = 0;
    shift_edges = 0;
    differ = 0;
    pairs = 0;
    flag_now = 1'b0;
    flag_last = 1'b0;
    first = 1'b1;
    so_last = '0;
    si_last = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      load_changes[c] = 0;
      unload_changes[c] = 0;
      chain_pairs[c] = 0;
    end
    @(negedge clk iff cut_req.test_mode);
    cycle0 = edge_count;
    forever begin
      // The counter moves at the falling edge after each CUT edge, so the count read at edge e
      // holds the toggles of edge e-1, which the enables of cycle e-2 gave
      @(posedge clk);
      if (!first && flag_last) begin
        shift_toggles += longint'(lb_tb_cut_pkg::toggle_count) - last_count;
        shift_edges++;
      end
      last_count = longint'(lb_tb_cut_pkg::toggle_count);
      first = 1'b0;
      flag_last = flag_now;

      @(negedge clk);
      cycle = edge_count - cycle0;
      if (cycle >= T_ENTRY + longint'(loads) * period + load_cycles + 2) break;
      flag_now = 1'b0;
      if (cycle < T_ENTRY || !cut_req.test_mode) continue;
      load = int'((cycle - T_ENTRY) / period);
      offset = (cycle - T_ENTRY) % period;
      if (offset >= load_cycles) continue;
      flag_now = load >= 1 && load < loads && cut_req.se && cut_req.clk_en_core;

      // No CUT edge comes at the start of a shift period, so so still holds the sample here
      if (load >= 1 && offset % prog.shift_div == 0) begin
        sample = int'(offset / prog.shift_div);
        observed = cut_so;
        loaded = cut_req.si;
        for (int c = 0; c < NUM_CHAINS; c++) valid[c] = sample < int'(CFG.chain_length[c]);
        valid &= ~prog.x_mask[(load-1)/int'(prog.patterns)];
        if (sample > 0) begin
          differ += $countones((observed ^ so_last) & valid);
          pairs += $countones(valid);
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (sample < int'(CFG.chain_length[c])) begin
              load_changes[c] += longint'(loaded[c] ^ si_last[c]);
              unload_changes[c] += longint'(observed[c] ^ so_last[c]);
              chain_pairs[c]++;
            end
          end
        end
        so_last = observed;
        si_last = loaded;
      end
    end
    per_shift = real'(shift_toggles) / real'(shift_edges);
    differ_rate = real'(differ) / real'(pairs);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      load_rate[c] = real'(load_changes[c]) / real'(chain_pairs[c]);
      unload_rate[c] = real'(unload_changes[c]) / real'(chain_pairs[c]);
    end
  endtask

  // +density=D and +hold_enable=H (hex) measure the POST program with other holding
  task automatic toggles();
    lb_prog_t prog;
    int unsigned densities[$] = '{0, 4, 8, 12, 15};
    real per_shift[2][16];
    real differ[2][16];
    real load_rate[2][16][NUM_CHAINS];
    real unload_rate[2][16][NUM_CHAINS];
    int unsigned post_index;
    real ratio;
    int unsigned patterns;
    int unsigned density;
    logic [NUM_CHAINS-1:0] enable;
    bit listed;
    watchdog_limit = 64'd20_000_000;
    if (!$value$plusargs("patterns=%d", patterns)) patterns = 256;
    if (!$value$plusargs("density=%d", density)) density = int'(CFG.post.hold_density);
    if (!$value$plusargs("hold_enable=%h", enable)) enable = CFG.post.hold_enable;
    listed = 1'b0;
    foreach (densities[i]) listed |= densities[i] == density;
    if (!listed) begin
      densities.push_back(density);
      densities.sort();
    end
    sb.check(!CFG.post_enable, 0, "toggles needs the build without POST");
    reset_block(5);
    check_release_without_post();
    apb_write(ADDR_CTRL, 32'(1 << CTRL_IRQ_EN));

    // Uniform weights, then the weights and schedule of the POST program
    for (int weights = 0; weights < 2; weights++) begin
      foreach (densities[i]) begin
        prog = CFG.post;
        prog.patterns = PATTERN_W'(patterns);
        prog.intervals = 4'd1;
        prog.hold_density = DENSITY_W'(densities[i]);
        prog.hold_enable = enable;
        if (weights == 0) begin
          prog.weight_plane = LB_PROG_DEFAULT.weight_plane;
          prog.run_length = LB_PROG_DEFAULT.run_length;
        end
        $display("%0d: %s weights: %s", edge_count, weights == 0 ? "uniform" : "POST",
                 describe(prog));
        fork
          measure_toggles(prog, per_shift[weights][i], differ[weights][i], load_rate[weights][i],
                          unload_rate[weights][i]);
          run_program(prog);
        join
      end
    end

    $display("");
    $display("CUT flop toggles per shift edge, L 256, D 4, W 24, %0d patterns, %0d cells", patterns,
             lb_tb_cut_pkg::NUM_CELLS);
    $display("weights  density  toggles/shift  of hold off  response differ rate");
    for (int weights = 0; weights < 2; weights++) begin
      foreach (densities[i]) begin
        ratio = per_shift[weights][i] / per_shift[weights][0];
        $display("%-7s  %7s  %13.1f  %10.1f%%  %20.3f", weights == 0 ? "uniform" : "POST",
                 densities[i] == 0 ? "off" : $sformatf("%0d", densities[i]), per_shift[weights][i],
                 100.0 * ratio, differ[weights][i]);
      end
    end
    $display("");

    // The target applies at the density of the POST program
    ratio = -1.0;
    post_index = 0;
    foreach (densities[i]) begin
      if (densities[i] == density) begin
        ratio = per_shift[1][i] / per_shift[1][0];
        post_index = i;
      end
    end

    // Chains whose load and unload bits rarely differ gain little from holding
    $display("POST weights, neighbouring bits that differ per chain, hold off and at density %0d",
             density);
    $display("chain  held  load off  unload off  load on  unload on");
    for (int c = 0; c < NUM_CHAINS; c++) begin
      $display("%5d  %4s  %8.3f  %10.3f  %7.3f  %9.3f", c, enable[c] ? "yes" : "no",
               load_rate[1][0][c], unload_rate[1][0][c], load_rate[1][post_index][c],
               unload_rate[1][post_index][c]);
    end
    $display("");
    sb.check(ratio >= 0.0, edge_count, "the POST density was not measured");
    $display("POST density %0d, hold enable %h: %.1f%% of the hold-off figure, target at most 30%%",
             density, enable, 100.0 * ratio);
    sb.check(ratio <= 0.30, edge_count, "toggle target missed at the POST density");
  endtask
