// Power window control: PMU request and grant, the kill path and the CUT
// control output flops. A start waits for the synchronized grant and abort to
// be low, requests power, and on the grant turns isolation on and starts the
// run on the next half-rate phase. The exit, an abort and the release after
// reset share one re-reset and isolation-hold sequence. While armed, a
// synchronized abort or a lost grant drives the output flops to the safe
// state directly, so the kill does not wait for the state machine.
module lb_pwr
  import lb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    pmu_req,
    input  logic                    pmu_gnt,
    input  logic                    pmu_abort,
    input  logic                    half_phase,
    input  logic    [   EXIT_W-1:0] rereset,
    input  logic    [   EXIT_W-1:0] iso_hold,
    input  logic    [TIMEOUT_W-1:0] grant_timeout,
    input  logic                    run_go,
    input  logic                    hold_reset,
    input  logic                    keep_isolation,
    input  logic                    se_next,
    input  logic                    clk_en_core_next,
    input  logic                    clk_en_half_next,
    input  logic                    unload_done,
    output logic                    run_start,
    output logic                    kill,
    output logic                    granted,
    output logic                    pwr_end,
    output lb_end_e                 pwr_end_code,
    output logic                    cut_test_mode,
    output logic                    cut_se,
    output logic                    cut_clk_en_core,
    output logic                    cut_clk_en_half,
    output logic                    cut_rst_n,
    output logic                    iso_active
);

  localparam int unsigned STATE_W = 3;

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE,
    ST_SETTLE,
    ST_REQUEST,
    ST_GRANTED,
    ST_RUN,
    ST_RERESET,
    ST_ISO_HOLD,
    ST_END
  } lb_pwr_state_e;

  // PMU synchronizers
  logic gnt_sync;
  logic abort_sync;

  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_gnt (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (pmu_gnt),
      .data_out(gnt_sync)
  );

  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_abort (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (pmu_abort),
      .data_out(abort_sync)
  );

  // State
  lb_pwr_state_e                 state_q;
  lb_pwr_state_e                 state_d;
  logic          [TIMEOUT_W-1:0] count_q;
  logic          [TIMEOUT_W-1:0] count_d;
  logic                          quiet_q;
  logic                          quiet_d;
  logic                          kill_q;
  logic                          kill_d;
  logic                          armed_q;
  logic                          armed_d;
  logic                          pmu_req_d;
  logic                          run_start_d;
  logic                          pwr_end_d;
  lb_end_e                       end_code_d;
  logic                          test_mode_d;
  logic                          cut_rst_n_d;
  logic                          iso_d;
  logic                          run_continue;

  // Phase counter
  logic          [TIMEOUT_W-1:0] count_limit;
  logic          [  TIMEOUT_W:0] count_plus;
  logic                          count_expired;
  logic                          counting;
  logic                          timeout_enabled;

  always_comb begin
    case (state_q)
      ST_RERESET:  count_limit = TIMEOUT_W'(rereset);
      ST_ISO_HOLD: count_limit = TIMEOUT_W'(iso_hold);
      default:     count_limit = grant_timeout;
    endcase
  end

  assign count_plus = {1'b0, count_q} + 1'b1;
  assign count_expired = count_plus >= {1'b0, count_limit};
  assign timeout_enabled = grant_timeout != '0;

  // Count only in the timed phases, to keep the counter quiet when idle
  assign counting = (state_q == ST_REQUEST) || (state_q == ST_RERESET) || (state_q == ST_ISO_HOLD);

  // Kill condition, straight into the output flops
  logic kill_now;
  logic kill_first;

  assign kill_now   = armed_q & (abort_sync | ~gnt_sync);
  assign kill_first = kill_now & ~kill_q;

  // Sequence
  always_comb begin
    state_d     = state_q;
    count_d     = counting ? count_plus[TIMEOUT_W-1:0] : count_q;
    quiet_d     = quiet_q;
    kill_d      = kill_q;
    armed_d     = armed_q;
    pmu_req_d   = pmu_req;
    run_start_d = 1'b0;
    pwr_end_d   = 1'b0;
    end_code_d  = pwr_end_code;
    test_mode_d = 1'b0;
    cut_rst_n_d = cut_rst_n;
    iso_d       = iso_active;

    case (state_q)
      ST_IDLE: begin
        if (run_go) begin
          state_d = ST_SETTLE;
        end else if (hold_reset) begin
          cut_rst_n_d = 1'b0;
          iso_d       = 1'b1;
        end else if (!cut_rst_n) begin
          state_d = ST_RERESET;
          quiet_d = 1'b1;
          count_d = '0;
        end else if (keep_isolation) begin
          iso_d = 1'b1;
        end else if (iso_active) begin
          state_d = ST_ISO_HOLD;
          quiet_d = 1'b1;
          count_d = '0;
        end
      end

      // A grant or abort left over from an earlier window must clear first
      ST_SETTLE: begin
        if (!gnt_sync && !abort_sync) begin
          state_d   = ST_REQUEST;
          pmu_req_d = 1'b1;
          count_d   = '0;
        end
      end

      ST_REQUEST: begin
        if (abort_sync) begin
          state_d    = ST_END;
          pwr_end_d  = 1'b1;
          end_code_d = END_ABORT;
        end else if (gnt_sync) begin
          state_d     = ST_GRANTED;
          armed_d     = 1'b1;
          iso_d       = 1'b1;
          run_start_d = half_phase;
        end else if (timeout_enabled && count_expired) begin
          state_d    = ST_END;
          pwr_end_d  = 1'b1;
          end_code_d = END_TIMEOUT;
        end
      end

      // run_start falls in a cycle with half_phase low, so test mode rises on a high one
      ST_GRANTED: begin
        if (run_start) begin
          state_d     = ST_RUN;
          test_mode_d = 1'b1;
          cut_rst_n_d = 1'b1;
        end else begin
          run_start_d = half_phase;
        end
      end

      ST_RUN: begin
        if (unload_done) begin
          state_d     = ST_RERESET;
          quiet_d     = 1'b0;
          count_d     = '0;
          cut_rst_n_d = 1'b0;
        end else begin
          test_mode_d = 1'b1;
        end
      end

      // After a kill the count restarts while the PMU still holds abort
      ST_RERESET: begin
        if (quiet_q && run_go) begin
          state_d = ST_SETTLE;
          kill_d  = 1'b0;
        end else if (quiet_q && hold_reset) begin
          state_d     = ST_IDLE;
          kill_d      = 1'b0;
          cut_rst_n_d = 1'b0;
          iso_d       = 1'b1;
        end else if (kill_q && abort_sync) begin
          count_d = '0;
        end else if (count_expired) begin
          state_d     = ST_ISO_HOLD;
          count_d     = '0;
          cut_rst_n_d = !(kill_q && hold_reset);
        end
      end

      // Isolation stays on while the CUT is still held in reset
      ST_ISO_HOLD: begin
        if (quiet_q && run_go) begin
          state_d = ST_SETTLE;
          kill_d  = 1'b0;
        end else if (quiet_q && hold_reset) begin
          state_d     = ST_IDLE;
          kill_d      = 1'b0;
          cut_rst_n_d = 1'b0;
          iso_d       = 1'b1;
        end else if (count_expired) begin
          iso_d = keep_isolation || !cut_rst_n;
          if (quiet_q) begin
            state_d = ST_IDLE;
            kill_d  = 1'b0;
          end else begin
            state_d    = ST_END;
            pwr_end_d  = 1'b1;
            end_code_d = kill_q ? END_ABORT : END_NORMAL;
          end
        end
      end

      ST_END: begin
        state_d   = ST_IDLE;
        pmu_req_d = 1'b0;
        armed_d   = 1'b0;
        kill_d    = 1'b0;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    // A kill in the end cycle has already been reported as a normal end, so
    // the re-reset that follows runs quietly and gives no second pwr_end.
    if (kill_first) begin
      state_d     = ST_RERESET;
      quiet_d     = state_q == ST_END;
      kill_d      = 1'b1;
      count_d     = '0;
      run_start_d = 1'b0;
      pwr_end_d   = 1'b0;
      end_code_d  = pwr_end_code;
      cut_rst_n_d = 1'b0;
      iso_d       = 1'b1;
    end

    // The request falls in the cycle after the kill reaches the outputs
    if (kill_q) begin
      pmu_req_d = 1'b0;
      armed_d   = 1'b0;
    end
  end

  assign run_continue = (state_q == ST_RUN) && !unload_done && !kill_now;

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_RERESET;
      count_q      <= '0;
      quiet_q      <= 1'b1;
      kill_q       <= 1'b0;
      armed_q      <= 1'b0;
      pmu_req      <= 1'b0;
      run_start    <= 1'b0;
      pwr_end      <= 1'b0;
      pwr_end_code <= END_NORMAL;
    end else begin
      state_q      <= state_d;
      count_q      <= count_d;
      quiet_q      <= quiet_d;
      kill_q       <= kill_d;
      armed_q      <= armed_d;
      pmu_req      <= pmu_req_d;
      run_start    <= run_start_d;
      pwr_end      <= pwr_end_d;
      pwr_end_code <= end_code_d;
    end
  end

  // CUT control outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_test_mode   <= 1'b0;
      cut_se          <= 1'b0;
      cut_clk_en_core <= 1'b0;
      cut_clk_en_half <= 1'b0;
      cut_rst_n       <= 1'b0;
      iso_active      <= 1'b1;
    end else begin
      cut_test_mode   <= test_mode_d && !kill_now;
      cut_se          <= run_continue && se_next;
      cut_clk_en_core <= run_continue && clk_en_core_next;
      cut_clk_en_half <= run_continue && clk_en_half_next;
      cut_rst_n       <= cut_rst_n_d;
      iso_active      <= iso_d;
    end
  end

  assign kill    = kill_q;
  assign granted = armed_q;

  // Handshake and kill bound
`ifndef SYNTHESIS
  logic outputs_safe;

  assign outputs_safe = !cut_test_mode && !cut_se && !cut_clk_en_core && !cut_clk_en_half &&
      !cut_rst_n && iso_active;

  property p_request_after_low;
    @(posedge clk) disable iff (!rst_n) $rose(
        pmu_req
    ) |-> $past(
        !gnt_sync && !abort_sync
    );
  endproperty
  a_request_after_low :
  assert property (p_request_after_low);

  property p_kill_to_outputs;
    @(posedge clk) disable iff (!rst_n) kill_first |=> outputs_safe;
  endproperty
  a_kill_to_outputs :
  assert property (p_kill_to_outputs);

  // Ideal synchronizer: abort sampled at edge E is safe at the outputs from edge E + 2.
  // The metastability model of lb_sync may add the missed-setup edge that ABORT_BOUND
  // allows, so there we check the bound itself, safe from edge E + 3.
  bit sync_random;

  initial sync_random = $test$plusargs("lb_sync_random");

  property p_abort_bound;
    @(posedge clk) disable iff (!rst_n || sync_random) pmu_abort ##2 armed_q |=> outputs_safe;
  endproperty
  a_abort_bound :
  assert property (p_abort_bound);

  property p_abort_bound_late;
    @(posedge clk) disable iff (!rst_n)
        pmu_abort ##1 pmu_abort ##1 armed_q ##1 armed_q |=> outputs_safe;
  endproperty
  a_abort_bound_late :
  assert property (p_abort_bound_late);

  property p_request_falls_after_kill;
    @(posedge clk) disable iff (!rst_n) $rose(
        kill_q
    ) |=> !pmu_req;
  endproperty
  a_request_falls_after_kill :
  assert property (p_request_falls_after_kill);

  property p_armed_needs_request;
    @(posedge clk) disable iff (!rst_n) armed_q |-> pmu_req;
  endproperty
  a_armed_needs_request :
  assert property (p_armed_needs_request);

  property p_test_mode_safe;
    @(posedge clk) disable iff (!rst_n) cut_test_mode |-> iso_active && cut_rst_n && armed_q;
  endproperty
  a_test_mode_safe :
  assert property (p_test_mode_safe);

  property p_enables_need_test_mode;
    @(posedge clk) disable iff (!rst_n)
        (cut_se || cut_clk_en_core || cut_clk_en_half) |-> cut_test_mode;
  endproperty
  a_enables_need_test_mode :
  assert property (p_enables_need_test_mode);

  property p_reset_isolated;
    @(posedge clk) disable iff (!rst_n) !cut_rst_n |-> iso_active;
  endproperty
  a_reset_isolated :
  assert property (p_reset_isolated);

  property p_end_strobe;
    @(posedge clk) disable iff (!rst_n) pwr_end |=> !pwr_end;
  endproperty
  a_end_strobe :
  assert property (p_end_strobe);

  // Formal twins: the kill path from each cause, and isolation from the grant
  // to the end of the isolation hold
  property p_kill_on_abort;
    @(posedge clk) disable iff (!rst_n) armed_q && !kill_q && abort_sync |=> outputs_safe;
  endproperty
  a_kill_on_abort :
  assert property (p_kill_on_abort);

  property p_kill_on_grant_loss;
    @(posedge clk) disable iff (!rst_n) armed_q && !kill_q && !gnt_sync |=> outputs_safe;
  endproperty
  a_kill_on_grant_loss :
  assert property (p_kill_on_grant_loss);

  logic              run_isolated_q;
  logic              run_seen_q;
  logic [EXIT_W-1:0] released_cycles_q;
  logic [EXIT_W-1:0] released_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_isolated_q    <= 1'b0;
      run_seen_q        <= 1'b0;
      released_cycles_q <= '0;
      released_hold_q   <= '0;
    end else begin
      if (armed_d && !armed_q) begin
        run_isolated_q <= 1'b1;
        run_seen_q     <= 1'b0;
      end else if (run_isolated_q && run_seen_q && !cut_rst_n && !cut_test_mode) begin
        run_isolated_q <= 1'b0;
      end else if (run_isolated_q && (cut_test_mode || kill_first)) begin
        run_seen_q <= 1'b1;
      end
      if (!cut_rst_n) begin
        released_cycles_q <= '0;
        released_hold_q   <= iso_hold;
      end else if (released_cycles_q != '1) begin
        released_cycles_q <= released_cycles_q + 1'b1;
      end
    end
  end

  property p_isolated_from_grant;
    @(posedge clk) disable iff (!rst_n) run_isolated_q |-> iso_active;
  endproperty
  a_isolated_from_grant :
  assert property (p_isolated_from_grant);

  // A program write during a quiet release after reset moves the release, so
  // the check is dropped when ISO_HOLD changes after the CUT reset rose.
  property p_isolation_hold;
    @(posedge clk) disable iff (!rst_n)
        cut_rst_n && (released_cycles_q < iso_hold) && (released_hold_q == iso_hold) |-> iso_active;
  endproperty
  a_isolation_hold :
  assert property (p_isolation_hold);
`endif

endmodule
