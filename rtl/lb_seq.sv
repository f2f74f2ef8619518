// Sequencer. It arbitrates the start sources, runs the configuration check and
// then holds run_go while lb_pwr owns the power window, feeding the pattern
// descriptor to the datapath. Each interval signature is compared with its
// golden value as it arrives, and the end code from lb_pwr sets the status,
// the fail lock and, for a POST that did not finish, the retry. A compressed
// run has no signatures, so it ends with neither PASS nor FAIL.
module lb_seq
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  lb_prog_t                    prog,
    input  logic                        apb_start,
    output logic                        apb_start_ok,
    input  logic                        jtag_start,
    output logic                        jtag_start_ok,
    input  logic                        clear_done,
    input  logic                        clear_missed,
    output lb_status_t                  status,
    output logic                        busy,
    output logic                        run_active,
    input  logic                        prep,
    output lb_pat_t                     pat,
    output logic       [    PRPG_W-1:0] pat_seed,
    output logic       [    HOLD_W-1:0] pat_hold_seed,
    output logic       [NUM_CHAINS-1:0] pat_unload_mask,
    input  logic                        sig_valid,
    input  logic       [INTERVAL_W-1:0] sig_interval,
    input  logic       [    MISR_W-1:0] sig_value,
    output logic                        run_go,
    output logic                        hold_reset,
    output logic                        keep_isolation,
    input  logic                        run_start,
    input  logic                        kill,
    // Read only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        granted,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        pwr_end,
    input  lb_end_e                     pwr_end_code
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_POST_WAIT,
    SEQ_CHECK,
    SEQ_RUN
  } seq_state_e;

  localparam seq_state_e RESET_STATE = CFG.post_enable ? SEQ_POST_WAIT : SEQ_IDLE;
  localparam int unsigned CHECK_COUNT_W = $clog2(CHECK_CYCLES);
  localparam int unsigned COMPARE_COUNT_W = INTERVAL_W + 1;
  localparam int unsigned RETRY_W = TIMEOUT_W;

  seq_state_e                       state_q;
  seq_state_e                       state_d;
  logic       [  CHECK_COUNT_W-1:0] check_count_q;
  logic       [        RETRY_W-1:0] retry_count_q;
  logic                             retry_zero_q;
  logic       [COMPARE_COUNT_W-1:0] compare_count_q;
  logic       [         MISR_W-1:0] golden_q;
  logic                             run_active_q;
  logic                             run_go_q;
  logic                             killed_q;

  // Status
  logic                             done_q;
  logic                             pass_q;
  logic                             fail_q;
  logic                             aborted_q;
  logic                             timeout_q;
  logic                             lock_q;
  logic                             missed_q;
  logic                             post_pending_q;
  lb_src_e                          source_q;
  lb_err_e                          err_q;
  logic       [  NUM_INTERVALS-1:0] fail_map_q;

  // Start arbitration
  logic                             idle;
  logic                             timer_start;
  logic                             post_start;
  logic                             take_jtag;
  logic                             take_apb;
  logic                             take_timer;
  logic                             accept;
  logic                             tick_missed;
  lb_src_e                          accept_source;

  // The accepts are decoded from flops (jtag_start comes straight from a flop
  // in the JTAG bridge), so the APB slave can answer in the access phase.
  // POST pending keeps the block busy, which locks out every other source.
  assign idle          = (state_q == SEQ_IDLE);
  assign post_start    = (state_q == SEQ_POST_WAIT) && retry_zero_q;
  assign jtag_start_ok = idle;
  assign apb_start_ok  = idle && !jtag_start;
  assign take_jtag     = jtag_start && idle;
  assign take_apb      = apb_start && apb_start_ok;
  assign take_timer    = timer_start && apb_start_ok && !apb_start;
  assign accept        = post_start || take_jtag || take_apb || take_timer;
  assign tick_missed   = timer_start && !take_timer;

  always_comb begin
    if (post_start) begin
      accept_source = SRC_POST;
    end else if (take_jtag) begin
      accept_source = SRC_JTAG;
    end else if (take_apb) begin
      accept_source = SRC_APB;
    end else begin
      accept_source = SRC_TIMER;
    end
  end

  lb_seq_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (prog.period_enable),
      .prescale(prog.timer_prescale),
      .period  (prog.timer_period),
      .start   (timer_start)
  );

  // Configuration check
  lb_err_e check_err;
  logic    check_last;
  logic    check_fail;
  logic    check_pass;

  lb_seq_check #(
      .CFG(CFG)
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .prog (prog),
      .err  (check_err)
  );

  assign check_last = (state_q == SEQ_CHECK) && (check_count_q == CHECK_COUNT_W'(CHECK_CYCLES - 1));
  assign check_fail = check_last && (check_err != ERR_NONE);
  assign check_pass = check_last && (check_err == ERR_NONE);

  // Golden compare
  logic                       mismatch;
  logic [  NUM_INTERVALS-1:0] fail_map_d;
  logic [COMPARE_COUNT_W-1:0] compare_count_d;
  logic                       all_compared;

  assign mismatch = sig_valid && (sig_value != golden_q);
  assign fail_map_d = fail_map_q
      | ({NUM_INTERVALS{mismatch}} & (NUM_INTERVALS'(1) << sig_interval));
  assign compare_count_d = compare_count_q + COMPARE_COUNT_W'(sig_valid);
  assign all_compared = (compare_count_q == prog.intervals);

  // End of the power window
  logic compressed;
  logic run_end;
  logic end_normal;
  logic run_pass;
  logic post_retry;
  logic run_clean;

  // The program is locked while busy, and only the manufacturing build has compressed mode
  assign compressed = CFG.mfg && prog.compressed;
  assign run_end = (state_q == SEQ_RUN) && pwr_end;
  assign end_normal = (pwr_end_code == END_NORMAL);
  assign run_pass = end_normal && !killed_q && !compressed && (fail_map_d == '0)
      && (compare_count_d == prog.intervals);
  assign post_retry = run_end && !end_normal && (source_q == SRC_POST);

  // A run that has compared every interval clean, and is not killed, will
  // clear the lock at its DONE. Letting go of keep_isolation early is what
  // releases isolation at the end of that run.
  assign run_clean = (state_q == SEQ_RUN) && all_compared && (fail_map_q == '0)
      && !killed_q && !kill && !compressed;

  // State
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SEQ_IDLE, SEQ_POST_WAIT: begin
        if (accept) state_d = SEQ_CHECK;
      end
      SEQ_CHECK: begin
        if (check_pass) begin
          state_d = SEQ_RUN;
        end else if (check_fail) begin
          state_d = SEQ_IDLE;
        end
      end
      SEQ_RUN: begin
        if (post_retry) begin
          state_d = SEQ_POST_WAIT;
        end else if (pwr_end) begin
          state_d = SEQ_IDLE;
        end
      end
      default: state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RESET_STATE;
    end else begin
      state_q <= state_d;
    end
  end

  // Check and retry counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_count_q <= '0;
      retry_count_q <= '0;
      retry_zero_q  <= 1'b1;
    end else begin
      if (accept) begin
        check_count_q <= '0;
      end else if (state_q == SEQ_CHECK) begin
        check_count_q <= check_count_q + CHECK_COUNT_W'(1);
      end

      // The zero flag is registered so that the POST start is a flop
      if (post_retry) begin
        retry_count_q <= prog.retry_delay;
        retry_zero_q  <= (prog.retry_delay == '0);
      end else if ((state_q == SEQ_POST_WAIT) && !retry_zero_q) begin
        retry_count_q <= retry_count_q - RETRY_W'(1);
        retry_zero_q  <= (retry_count_q == RETRY_W'(1));
      end
    end
  end

  // Run levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active_q <= 1'b0;
      run_go_q     <= 1'b0;
      killed_q     <= 1'b0;
    end else begin
      if (accept) begin
        run_active_q <= 1'b1;
      end else if (check_fail || run_end) begin
        run_active_q <= 1'b0;
      end

      if (check_pass) begin
        run_go_q <= 1'b1;
      end else if (run_end) begin
        run_go_q <= 1'b0;
      end

      if (accept) begin
        killed_q <= 1'b0;
      end else if ((state_q == SEQ_RUN) && kill) begin
        killed_q <= 1'b1;
      end
    end
  end

  // Compare pipeline, the golden value of the next interval is selected ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_count_q <= '0;
      golden_q        <= '0;
    end else begin
      if (accept) begin
        compare_count_q <= '0;
      end else begin
        compare_count_q <= compare_count_d;
      end
      golden_q <= prog.golden[compare_count_q[INTERVAL_W-1:0]];
    end
  end

  // Run result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      pass_q     <= 1'b0;
      fail_q     <= 1'b0;
      aborted_q  <= 1'b0;
      timeout_q  <= 1'b0;
      source_q   <= SRC_POST;
      err_q      <= ERR_NONE;
      fail_map_q <= '0;
    end else if (accept) begin
      done_q     <= 1'b0;
      pass_q     <= 1'b0;
      fail_q     <= 1'b0;
      aborted_q  <= 1'b0;
      timeout_q  <= 1'b0;
      source_q   <= accept_source;
      err_q      <= ERR_NONE;
      fail_map_q <= '0;
    end else begin
      fail_map_q <= fail_map_d;
      if (check_fail) begin
        done_q <= 1'b1;
        err_q  <= check_err;
      end else if (run_end) begin
        done_q    <= 1'b1;
        pass_q    <= run_pass;
        fail_q    <= (fail_map_d != '0);
        aborted_q <= (pwr_end_code == END_ABORT);
        timeout_q <= (pwr_end_code == END_TIMEOUT);
      end else if (clear_done) begin
        done_q <= 1'b0;
      end
    end
  end

  // Lock, missed tick and POST pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q         <= 1'b0;
      missed_q       <= 1'b0;
      post_pending_q <= CFG.post_enable;
    end else begin
      // A POST refused by the check leaves the chip untested, so it locks too
      if (mismatch || (check_fail && (source_q == SRC_POST))) begin
        lock_q <= 1'b1;
      end else if (run_end && run_pass) begin
        lock_q <= 1'b0;
      end

      if (tick_missed) begin
        missed_q <= 1'b1;
      end else if (clear_missed) begin
        missed_q <= 1'b0;
      end

      // A POST refused by the check is not retried, because the program
      // cannot change while it is pending.
      if ((source_q == SRC_POST) && (check_fail || (run_end && end_normal))) begin
        post_pending_q <= 1'b0;
      end
    end
  end

  // Pattern descriptor
  lb_seq_sched u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_accept     (accept),
      .run_start      (run_start),
      .prep           (prep),
      .patterns       (prog.patterns),
      .intervals      (prog.intervals),
      .run_length     (prog.run_length),
      .seed           (prog.seed),
      .hold_seed      (prog.hold_seed),
      .x_mask         (prog.x_mask),
      .pat            (pat),
      .pat_seed       (pat_seed),
      .pat_hold_seed  (pat_hold_seed),
      .pat_unload_mask(pat_unload_mask)
  );

  // Outputs
  assign busy                = (state_q != SEQ_IDLE);
  assign run_active          = run_active_q;
  assign run_go              = run_go_q;
  assign hold_reset          = post_pending_q;
  assign keep_isolation      = (lock_q || mismatch) && !run_clean;

  assign status.fail_map     = fail_map_q;
  assign status.err          = err_q;
  assign status.source       = source_q;
  assign status.post_pending = post_pending_q;
  assign status.missed_tick  = missed_q;
  assign status.lock         = lock_q;
  assign status.timeout      = timeout_q;
  assign status.aborted      = aborted_q;
  assign status.fail         = fail_q;
  assign status.pass         = pass_q;
  assign status.done         = done_q;
  assign status.busy         = busy;

`ifndef SYNTHESIS
  property p_apb_start_allowed;
    @(posedge clk) disable iff (!rst_n) apb_start |-> apb_start_ok;
  endproperty
  a_apb_start_allowed :
  assert property (p_apb_start_allowed);

  property p_one_source;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {post_start, take_jtag, take_apb, take_timer}
    );
  endproperty
  a_one_source :
  assert property (p_one_source);

  property p_check_length;
    @(posedge clk) disable iff (!rst_n)
        accept |=> (state_q == SEQ_CHECK) [* CHECK_CYCLES] ##1 (state_q != SEQ_CHECK);
  endproperty
  a_check_length :
  assert property (p_check_length);

  property p_run_start_in_run;
    @(posedge clk) disable iff (!rst_n) run_start |-> run_go_q;
  endproperty
  a_run_start_in_run :
  assert property (p_run_start_in_run);

  property p_prep_in_run;
    @(posedge clk) disable iff (!rst_n) prep |-> (state_q == SEQ_RUN) && run_active_q;
  endproperty
  a_prep_in_run :
  assert property (p_prep_in_run);

  property p_grant_in_run;
    @(posedge clk) disable iff (!rst_n) $rose(
        granted
    ) |-> run_go_q;
  endproperty
  a_grant_in_run :
  assert property (p_grant_in_run);

  property p_end_in_run;
    @(posedge clk) disable iff (!rst_n) pwr_end |-> (state_q == SEQ_RUN);
  endproperty
  a_end_in_run :
  assert property (p_end_in_run);

  property p_end_code_known;
    @(posedge clk) disable iff (!rst_n)
        pwr_end |-> (pwr_end_code == END_NORMAL) || (pwr_end_code == END_ABORT)
        || (pwr_end_code == END_TIMEOUT);
  endproperty
  a_end_code_known :
  assert property (p_end_code_known);

  property p_normal_end_complete;
    @(posedge clk) disable iff (!rst_n)
        pwr_end && end_normal && !compressed |-> !killed_q && (compare_count_d == prog.intervals);
  endproperty
  a_normal_end_complete :
  assert property (p_normal_end_complete);

  property p_no_signature_compressed;
    @(posedge clk) disable iff (!rst_n) compressed |-> !sig_valid;
  endproperty
  a_no_signature_compressed :
  assert property (p_no_signature_compressed);

  property p_signature_order;
    @(posedge clk) disable iff (!rst_n)
        sig_valid |-> (state_q == SEQ_RUN)
        && (COMPARE_COUNT_W'(sig_interval) == compare_count_q);
  endproperty
  a_signature_order :
  assert property (p_signature_order);

  // The golden select needs one cycle after each compare
  property p_signature_gap;
    @(posedge clk) disable iff (!rst_n) sig_valid |=> !sig_valid;
  endproperty
  a_signature_gap :
  assert property (p_signature_gap);

  property p_active_busy;
    @(posedge clk) disable iff (!rst_n) (run_active_q || run_go_q) |-> busy;
  endproperty
  a_active_busy :
  assert property (p_active_busy);

  property p_keep_needs_lock;
    @(posedge clk) disable iff (!rst_n) keep_isolation |-> lock_q || mismatch;
  endproperty
  a_keep_needs_lock :
  assert property (p_keep_needs_lock);

  property p_post_busy;
    @(posedge clk) disable iff (!rst_n) post_pending_q |-> busy;
  endproperty
  a_post_busy :
  assert property (p_post_busy);

  // Formal twins: start arbitration
  property p_apb_start_rule;
    @(posedge clk) disable iff (!rst_n) apb_start_ok == (!busy && !jtag_start);
  endproperty
  a_apb_start_rule :
  assert property (p_apb_start_rule);

  property p_jtag_start_rule;
    @(posedge clk) disable iff (!rst_n) jtag_start_ok == !busy;
  endproperty
  a_jtag_start_rule :
  assert property (p_jtag_start_rule);

  property p_post_start_rule;
    @(posedge clk) disable iff (!rst_n) post_start |-> post_pending_q && busy;
  endproperty
  a_post_start_rule :
  assert property (p_post_start_rule);

  property p_accepted_source;
    @(posedge clk) disable iff (!rst_n) accept |=> busy && !done_q && (source_q == $past(
        accept_source
    ));
  endproperty
  a_accepted_source :
  assert property (p_accepted_source);

  property p_tick_lost;
    @(posedge clk) disable iff (!rst_n) timer_start && !take_timer |=> missed_q;
  endproperty
  a_tick_lost :
  assert property (p_tick_lost);

  property p_post_kept;
    @(posedge clk) disable iff (!rst_n) $fell(
        post_pending_q
    ) |-> done_q && (source_q == SRC_POST) && !aborted_q && !timeout_q;
  endproperty
  a_post_kept :
  assert property (p_post_kept);
`endif

endmodule
