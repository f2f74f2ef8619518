// Cover points of the test plan, bound into lb_seq and lb_occ of either build

`define LB_COVER(name, expr) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (expr));

// Run ends, configuration errors, weight switches and hold densities, from the STATUS word,
// the pattern descriptor and the run program at lb_seq's ports
module lb_tb_cover_seq
  import lb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input lb_prog_t   prog,
    input lb_status_t status,
    input logic       prep,
    input lb_pat_t    pat,
    input logic       run_start
);

  // Run end: DONE rising, with the source of the run and its outcome
  logic done_last;
  logic run_end;
  logic end_error;
  logic end_timeout;
  logic end_abort;
  logic end_fail;
  logic end_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_last <= 1'b0;
    else done_last <= status.done;
  end

  assign run_end = status.done && !done_last;
  assign end_error = run_end && status.err != ERR_NONE;
  assign end_timeout = run_end && status.err == ERR_NONE && status.timeout;
  assign end_abort = run_end && status.err == ERR_NONE && !status.timeout && status.aborted;
  assign end_fail = run_end && status.err == ERR_NONE && !status.timeout && !status.aborted &&
                    status.fail;
  assign end_pass = run_end && status.err == ERR_NONE && !status.timeout && !status.aborted &&
                    status.pass;

  `LB_COVER(cp_post_pass, end_pass && status.source == SRC_POST)
  `LB_COVER(cp_post_fail, end_fail && status.source == SRC_POST)
  `LB_COVER(cp_post_abort, end_abort && status.source == SRC_POST)
  `LB_COVER(cp_post_timeout, end_timeout && status.source == SRC_POST)
  `LB_COVER(cp_post_error, end_error && status.source == SRC_POST)
  `LB_COVER(cp_jtag_pass, end_pass && status.source == SRC_JTAG)
  `LB_COVER(cp_jtag_fail, end_fail && status.source == SRC_JTAG)
  `LB_COVER(cp_jtag_abort, end_abort && status.source == SRC_JTAG)
  `LB_COVER(cp_jtag_timeout, end_timeout && status.source == SRC_JTAG)
  `LB_COVER(cp_jtag_error, end_error && status.source == SRC_JTAG)
  `LB_COVER(cp_apb_pass, end_pass && status.source == SRC_APB)
  `LB_COVER(cp_apb_fail, end_fail && status.source == SRC_APB)
  `LB_COVER(cp_apb_abort, end_abort && status.source == SRC_APB)
  `LB_COVER(cp_apb_timeout, end_timeout && status.source == SRC_APB)
  `LB_COVER(cp_apb_error, end_error && status.source == SRC_APB)
  `LB_COVER(cp_timer_pass, end_pass && status.source == SRC_TIMER)
  `LB_COVER(cp_timer_fail, end_fail && status.source == SRC_TIMER)
  `LB_COVER(cp_timer_abort, end_abort && status.source == SRC_TIMER)
  `LB_COVER(cp_timer_timeout, end_timeout && status.source == SRC_TIMER)
  `LB_COVER(cp_timer_error, end_error && status.source == SRC_TIMER)

  // Configuration check codes
  `LB_COVER(cp_err_shift_div, end_error && status.err == ERR_SHIFT_DIV)
  `LB_COVER(cp_err_shift_len, end_error && status.err == ERR_SHIFT_LEN)
  `LB_COVER(cp_err_short_shift, end_error && status.err == ERR_SHORT_SHIFT)
  `LB_COVER(cp_err_count, end_error && status.err == ERR_COUNT)
  `LB_COVER(cp_err_schedule, end_error && status.err == ERR_SCHEDULE)
  `LB_COVER(cp_err_field, end_error && status.err == ERR_FIELD)
  `LB_COVER(cp_err_window, end_error && status.err == ERR_WINDOW)
  `LB_COVER(cp_err_odd_window, end_error && status.err == ERR_ODD_WINDOW)
  `LB_COVER(cp_err_zero_seed, end_error && status.err == ERR_ZERO_SEED)
  `LB_COVER(cp_err_unmasked_x, end_error && status.err == ERR_UNMASKED_X)
  `LB_COVER(cp_err_mode, end_error && status.err == ERR_MODE)

  // Loads of the run so far, and the weight set of the last one. The final unload is no
  // pattern, so its descriptor is not counted.
  logic [31:0]       loads;
  logic [WSET_W-1:0] last_wset;
  logic              pattern_prep;

  assign pattern_prep = prep && loads < 32'(prog.patterns) * 32'(prog.intervals);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads <= '0;
      last_wset <= '0;
    end else if (run_start) begin
      loads <= '0;
    end else if (pattern_prep) begin
      loads <= loads + 1;
      last_wset <= pat.wset;
    end
  end

  `LB_COVER(cp_wset_switch_on_reseed,
            pattern_prep && !prog.compressed && loads != 0 && pat.reseed && pat.wset != last_wset)

  // Hold density at its ends, on a weighted run with holding enabled on some chain
  `LB_COVER(cp_hold_density_0, run_start && !prog.compressed && prog.hold_density == '0)
  `LB_COVER(cp_hold_density_15,
            run_start && !prog.compressed && prog.hold_density == '1 && prog.hold_enable != '0)

endmodule

// Abort in each phase of a run, classified from lb_occ's strobes. The strobes describe the
// next cycle, so the phase of a cycle is registered from the strobes of the cycle before, and
// the phase of the first cycle with kill high is the phase that the kill cut short.
module lb_tb_cover_occ
  import lb_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [PULSE_W-1:0] half_pulses,
    input logic               run_start,
    input logic               kill,
    input logic               final_load,
    input logic               se_next,
    input logic               clk_en_core_next,
    input logic               clk_en_half_next,
    input logic               unload_done
);

  typedef enum logic [3:0] {
    PHASE_ENTRY,
    PHASE_SHIFT,
    PHASE_LEAD,
    PHASE_CORE,
    PHASE_STAGGER,
    PHASE_HALF,
    PHASE_HALF_GAP,
    PHASE_TRAIL,
    PHASE_SETTLE,
    PHASE_FINAL,
    PHASE_EXIT
  } phase_e;

  logic                 shifted;
  logic                 in_window;
  logic                 after_window;
  logic                 exiting;
  logic [PULSE_W:0]     core_count;
  logic [PULSE_W:0]     half_count;
  phase_e               phase_next;
  logic [PULSE_W:0]     pulse_next;
  phase_e               phase;
  logic [PULSE_W:0]     pulse;
  logic                 kill_last;
  logic                 kill_rise;

  // Phase of the next cycle
  always_comb begin
    pulse_next = '0;
    if (exiting) begin
      phase_next = PHASE_EXIT;
    end else if (!shifted && !(se_next && clk_en_core_next)) begin
      phase_next = PHASE_ENTRY;
    end else if (se_next && after_window) begin
      phase_next = PHASE_SETTLE;
    end else if (se_next && final_load) begin
      phase_next = PHASE_FINAL;
    end else if (se_next) begin
      phase_next = PHASE_SHIFT;
    end else if (clk_en_core_next) begin
      phase_next = PHASE_CORE;
      pulse_next = core_count + 1'b1;
    end else if (clk_en_half_next) begin
      phase_next = PHASE_HALF;
      pulse_next = half_count + 1'b1;
    end else if (core_count == '0) begin
      phase_next = PHASE_LEAD;
    end else if (half_count == '0) begin
      phase_next = PHASE_STAGGER;
    end else if (half_count > (PULSE_W + 1)'(half_pulses)) begin
      phase_next = PHASE_TRAIL;
    end else begin
      phase_next = PHASE_HALF_GAP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifted <= 1'b0;
      in_window <= 1'b0;
      after_window <= 1'b0;
      exiting <= 1'b0;
      core_count <= '0;
      half_count <= '0;
      phase <= PHASE_ENTRY;
      pulse <= '0;
      kill_last <= 1'b0;
    end else begin
      kill_last <= kill;
      phase <= phase_next;
      pulse <= pulse_next;
      if (run_start) begin
        shifted <= 1'b0;
        in_window <= 1'b0;
        after_window <= 1'b0;
        exiting <= 1'b0;
        core_count <= '0;
        half_count <= '0;
      end else begin
        if (unload_done) exiting <= 1'b1;
        if (se_next && clk_en_core_next) begin
          shifted <= 1'b1;
          after_window <= 1'b0;
        end
        if (shifted && !se_next) begin
          in_window <= 1'b1;
          if (clk_en_core_next) core_count <= core_count + 1'b1;
          if (clk_en_half_next) half_count <= half_count + 1'b1;
        end
        if (se_next && in_window) begin
          in_window <= 1'b0;
          after_window <= 1'b1;
          core_count <= '0;
          half_count <= '0;
        end
      end
    end
  end

  assign kill_rise = kill && !kill_last;

  `LB_COVER(cp_abort_entry, kill_rise && phase == PHASE_ENTRY)
  `LB_COVER(cp_abort_shift, kill_rise && phase == PHASE_SHIFT)
  `LB_COVER(cp_abort_se_lead, kill_rise && phase == PHASE_LEAD)
  `LB_COVER(cp_abort_core_pulse_1, kill_rise && phase == PHASE_CORE && pulse == 1)
  `LB_COVER(cp_abort_core_pulse_2, kill_rise && phase == PHASE_CORE && pulse == 2)
  `LB_COVER(cp_abort_core_pulse_3, kill_rise && phase == PHASE_CORE && pulse == 3)
  `LB_COVER(cp_abort_core_pulse_4, kill_rise && phase == PHASE_CORE && pulse == 4)
  `LB_COVER(cp_abort_stagger, kill_rise && phase == PHASE_STAGGER)
  `LB_COVER(cp_abort_half_pulse_1, kill_rise && phase == PHASE_HALF && pulse == 1)
  `LB_COVER(cp_abort_half_pulse_2, kill_rise && phase == PHASE_HALF && pulse == 2)
  `LB_COVER(cp_abort_half_pulse_3, kill_rise && phase == PHASE_HALF && pulse == 3)
  `LB_COVER(cp_abort_half_pulse_4, kill_rise && phase == PHASE_HALF && pulse == 4)
  `LB_COVER(cp_abort_se_trail, kill_rise && phase == PHASE_TRAIL)
  `LB_COVER(cp_abort_se_settle, kill_rise && phase == PHASE_SETTLE)
  `LB_COVER(cp_abort_final_unload, kill_rise && phase == PHASE_FINAL)
  `LB_COVER(cp_abort_exit, kill_rise && phase == PHASE_EXIT)

endmodule

bind lb_seq lb_tb_cover_seq u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .prog     (prog),
    .status   (status),
    .prep     (prep),
    .pat      (pat),
    .run_start(run_start)
);

bind lb_occ lb_tb_cover_occ u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .half_pulses     (half_pulses),
    .run_start       (run_start),
    .kill            (kill),
    .final_load      (final_load),
    .se_next         (se_next),
    .clk_en_core_next(clk_en_core_next),
    .clk_en_half_next(clk_en_half_next),
    .unload_done     (unload_done)
);

`undef LB_COVER
