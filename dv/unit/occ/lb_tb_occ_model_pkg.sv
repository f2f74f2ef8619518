// Cycle model of the lb_occ strobes, from the pattern timing of the specification
package lb_tb_occ_model_pkg;

  localparam int ENTRY_CYCLES = 24;
  localparam int FILL_PERIODS = 8;

  // Program in plain counts (pulse fields are counts here, not count minus one)
  typedef struct {
    int len;
    int div;
    int window;
    int core_pulses;
    int half_pulses;
    int stagger;
    int se_lead;
    int se_trail;
    int se_settle;
    int so_release;
    bit compressed;
  } occ_prog_t;

  typedef struct packed {
    logic se_next;
    logic clk_en_core_next;
    logic clk_en_half_next;
    logic prep;
    logic advance;
    logic shift_load;
    logic so_release;
    logic so_engage;
    logic unload_done;
    logic chan_strobe;
  } occ_out_t;

  function automatic int window_min(occ_prog_t prog);
    return prog.se_lead + prog.core_pulses + prog.stagger + 2 * prog.half_pulses +
        prog.se_trail + prog.se_settle - 1;
  endfunction

  function automatic bit prog_legal(occ_prog_t prog);
    return prog.div >= 2 && prog.div <= 16 && prog.len >= 1 && prog.len <= 256 &&
        prog.core_pulses >= 1 && prog.core_pulses <= 4 && prog.half_pulses >= 1 &&
        prog.half_pulses <= 4 && prog.stagger >= 4 && prog.stagger <= 15 &&
        prog.se_lead >= 1 && prog.se_lead <= 15 && prog.se_trail >= 1 &&
        prog.se_trail <= 15 && prog.se_settle >= 1 && prog.se_settle <= 15 &&
        prog.so_release >= 1 && prog.so_release <= prog.se_lead &&
        prog.window >= window_min(prog) && prog.window <= 255 &&
        !(prog.div == 2 && prog.window % 2 == 1) && !(prog.compressed && prog.div < 3);
  endfunction

  // The model class lives in its package file
  /* verilator lint_off DECLFILENAME */
  class lb_tb_occ_model;
    occ_prog_t prog;
    int patterns;
    int fill;
    int shift_cycles;
    int period;
    int exit_cycle;
    int late_windows;
    int early_windows;
    int late_shifts;
    occ_out_t expect_q[];

    // Cycle 0 has half_phase high and it alternates
    function automatic bit phase_high(int t);
      return (t % 2) == 0;
    endfunction

    function automatic int load_start(int p);
      return ENTRY_CYCLES + p * period;
    endfunction

    function automatic occ_out_t expected(int t);
      if (t < -1 || t >= exit_cycle) begin
        return '0;
      end
      return expect_q[t+1];
    endfunction

    // final_load as the descriptor shows it: the load in progress, from two
    // cycles after its prep to its end; valid is clear elsewhere.
    function automatic bit final_valid(int t, output bit value);
      int p;
      value = 1'b0;
      if (t < ENTRY_CYCLES - 1) begin
        return 1'b0;
      end
      p = (t + 1 - ENTRY_CYCLES) / period;
      if (p > patterns || t > load_start(p) + shift_cycles - 1) begin
        return 1'b0;
      end
      value = (p == patterns);
      return 1'b1;
    endfunction

    function automatic void build(occ_prog_t new_prog, int new_patterns);
      bit se[];
      bit core[];
      bit half[];
      int t0;
      int shift_at;
      int edge_at;
      int window_at;
      int last_core;
      int first_half;
      int last_half;
      int period_at;

      prog          = new_prog;
      patterns      = new_patterns;
      // Every load, the final unload too, starts with the fill periods in compressed mode
      fill          = prog.compressed ? FILL_PERIODS : 0;
      shift_cycles  = (prog.len + fill) * prog.div;
      period        = shift_cycles + prog.window;
      exit_cycle    = load_start(patterns) + shift_cycles;
      late_windows  = 0;
      early_windows = 0;
      late_shifts   = 0;
      se            = new[exit_cycle + 1];
      core          = new[exit_cycle + 1];
      half          = new[exit_cycle + 1];
      expect_q      = new[exit_cycle + 1];
      foreach (expect_q[i]) expect_q[i] = '0;

      // Entry
      for (int t = ENTRY_CYCLES - prog.se_settle; t < ENTRY_CYCLES; t++) begin
        se[t] = 1'b1;
      end

      for (int p = 0; p <= patterns; p++) begin
        t0 = load_start(p);
        expect_q[t0-3+1].prep = 1'b1;

        // Every period of the load has scan enable high and a channel strobe
        for (int j = 0; j < prog.len + fill; j++) begin
          period_at = t0 + j * prog.div;
          if (prog.compressed) expect_q[period_at-2+1].chan_strobe = 1'b1;
          for (int c = 0; c < prog.div; c++) begin
            se[period_at+c] = 1'b1;
          end
        end

        // Shift periods
        for (int s = 0; s < prog.len; s++) begin
          shift_at = t0 + (fill + s) * prog.div;
          edge_at  = phase_high(shift_at) ? shift_at : shift_at + 1;
          if (edge_at != shift_at) late_shifts++;
          expect_q[shift_at-2+1].advance    = 1'b1;
          expect_q[shift_at-1+1].shift_load = 1'b1;
          core[edge_at] = 1'b1;
          half[edge_at] = 1'b1;
        end

        // Capture window
        if (p < patterns) begin
          window_at  = t0 + shift_cycles;
          last_core  = prog.se_lead + prog.core_pulses - 1;
          first_half = last_core + prog.stagger;
          if (phase_high(window_at + first_half)) begin
            early_windows++;
          end else begin
            first_half++;
            late_windows++;
          end
          last_half = first_half + 2 * (prog.half_pulses - 1);
          for (int j = 0; j < prog.core_pulses; j++) begin
            core[window_at+prog.se_lead+j] = 1'b1;
          end
          for (int j = 0; j < prog.half_pulses; j++) begin
            half[window_at+first_half+2*j] = 1'b1;
          end
          expect_q[window_at+prog.se_lead-prog.so_release-1+1].so_release = 1'b1;
          expect_q[window_at+last_half+1].so_engage = 1'b1;
          for (int w = last_half + prog.se_trail + 1; w < prog.window; w++) begin
            se[window_at+w] = 1'b1;
          end
        end
      end

      // Final unload ends at X0, with one more channel strobe before
      expect_q[exit_cycle-1+1].unload_done = 1'b1;
      if (prog.compressed) expect_q[exit_cycle-2+1].chan_strobe = 1'b1;

      // Each next value shows the port value of the following cycle
      for (int t = -1; t < exit_cycle; t++) begin
        expect_q[t+1].se_next          = se[t+1];
        expect_q[t+1].clk_en_core_next = core[t+1];
        expect_q[t+1].clk_en_half_next = half[t+1];
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
