// Pattern descriptor for the datapath. On each prep the pattern counters and
// the weight schedule move on to the next load, and the registered compares
// that steer the following prep settle in the cycle after. final_load is the
// exception: it describes the load in progress, because lb_occ, lb_prpg and
// lb_hold read it as a level during that load, after its prep.
module lb_seq_sched
  import lb_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        run_accept,
    input  logic                                        run_start,
    input  logic                                        prep,
    input  logic    [    PATTERN_W-1:0]                 patterns,
    input  logic    [     INTERVAL_W:0]                 intervals,
    input  logic    [    NUM_WSETS-1:0][ RUN_LEN_W-1:0] run_length,
    input  logic    [NUM_INTERVALS-1:0][    PRPG_W-1:0] seed,
    input  logic    [NUM_INTERVALS-1:0][    HOLD_W-1:0] hold_seed,
    input  logic    [NUM_INTERVALS-1:0][NUM_CHAINS-1:0] x_mask,
    output lb_pat_t                                     pat,
    output logic    [       PRPG_W-1:0]                 pat_seed,
    output logic    [       HOLD_W-1:0]                 pat_hold_seed,
    output logic    [   NUM_CHAINS-1:0]                 pat_unload_mask
);

  // First set in use after 'from', in cyclic order, 'from' itself last
  function automatic logic [WSET_W-1:0] next_used_set(input logic [NUM_WSETS-1:0] used,
                                                      input logic [WSET_W-1:0] from);
    logic [WSET_W-1:0] candidate;
    logic [WSET_W-1:0] found;
    found = from;
    for (int step = NUM_WSETS; step >= 1; step--) begin
      candidate = from + WSET_W'(step);
      if (used[candidate]) found = candidate;
    end
    return found;
  endfunction

  // Next load
  logic [ PATTERN_W-1:0] pattern_q;  // position in the interval, from 1
  logic [INTERVAL_W-1:0] interval_q;
  logic [ RUN_LEN_W-1:0] run_count_q;  // position in the weight-set run, from 1
  logic [    WSET_W-1:0] wset_q;
  logic                  reseed_q;
  logic                  next_final_q;
  logic                  unload_valid_q;
  logic                  unload_first_q;
  logic                  unload_last_q;
  logic [INTERVAL_W-1:0] unload_interval_q;

  // Load in progress
  logic                  final_load_q;

  // Registered compares
  logic                  interval_end_q;
  logic                  last_interval_q;
  logic                  set_end_q;
  logic [ NUM_WSETS-1:0] set_used_q;
  logic [    WSET_W-1:0] first_set_q;
  logic [    WSET_W-1:0] following_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_end_q  <= 1'b0;
      last_interval_q <= 1'b0;
      set_end_q       <= 1'b0;
      set_used_q      <= '0;
      first_set_q     <= '0;
      following_set_q <= '0;
    end else begin
      interval_end_q  <= (pattern_q == patterns);
      last_interval_q <= ((INTERVAL_W + 1)'(interval_q) + 1'b1 == intervals);
      set_end_q       <= (run_count_q == run_length[wset_q]);
      for (int set = 0; set < NUM_WSETS; set++) begin
        set_used_q[set] <= (run_length[set] != '0);
      end
      first_set_q     <= next_used_set(set_used_q, WSET_W'(NUM_WSETS - 1));
      following_set_q <= next_used_set(set_used_q, wset_q);
    end
  end

  // Counters and schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q         <= '0;
      interval_q        <= '0;
      run_count_q       <= '0;
      wset_q            <= '0;
      reseed_q          <= 1'b0;
      next_final_q      <= 1'b0;
      final_load_q      <= 1'b0;
      unload_valid_q    <= 1'b0;
      unload_first_q    <= 1'b0;
      unload_last_q     <= 1'b0;
      unload_interval_q <= '0;
    end else if (run_accept) begin
      final_load_q <= 1'b0;
    end else if (run_start) begin
      pattern_q         <= PATTERN_W'(1);
      interval_q        <= '0;
      run_count_q       <= RUN_LEN_W'(1);
      wset_q            <= first_set_q;
      reseed_q          <= 1'b1;
      next_final_q      <= 1'b0;
      final_load_q      <= 1'b0;
      unload_valid_q    <= 1'b0;
      unload_first_q    <= 1'b0;
      unload_last_q     <= 1'b0;
      unload_interval_q <= '0;
    end else if (prep) begin
      if (next_final_q) begin
        final_load_q <= 1'b1;
      end else begin
        // Unload side names the pattern now being loaded
        unload_valid_q    <= 1'b1;
        unload_first_q    <= reseed_q;
        unload_last_q     <= interval_end_q;
        unload_interval_q <= interval_q;

        // Interval boundary, or the final unload after the last one
        reseed_q          <= interval_end_q && !last_interval_q;
        next_final_q      <= interval_end_q && last_interval_q;
        if (interval_end_q) begin
          pattern_q <= PATTERN_W'(1);
        end else begin
          pattern_q <= pattern_q + PATTERN_W'(1);
        end
        if (interval_end_q && !last_interval_q) begin
          interval_q <= interval_q + INTERVAL_W'(1);
        end

        // Weight schedule runs across intervals
        if (set_end_q) begin
          wset_q      <= following_set_q;
          run_count_q <= RUN_LEN_W'(1);
        end else begin
          run_count_q <= run_count_q + RUN_LEN_W'(1);
        end
      end
    end
  end

  // Table selects
  logic [    PRPG_W-1:0] seed_q;
  logic [    HOLD_W-1:0] hold_seed_q;
  logic [NUM_CHAINS-1:0] unload_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q        <= '0;
      hold_seed_q   <= '0;
      unload_mask_q <= '0;
    end else begin
      seed_q        <= seed[interval_q];
      hold_seed_q   <= hold_seed[interval_q];
      unload_mask_q <= x_mask[unload_interval_q];
    end
  end

  assign pat.final_load      = final_load_q;
  assign pat.reseed          = reseed_q;
  assign pat.interval        = interval_q;
  assign pat.wset            = wset_q;
  assign pat.unload_valid    = unload_valid_q;
  assign pat.unload_first    = unload_first_q;
  assign pat.unload_last     = unload_last_q;
  assign pat.unload_interval = unload_interval_q;
  assign pat_seed            = seed_q;
  assign pat_hold_seed       = hold_seed_q;
  assign pat_unload_mask     = unload_mask_q;

`ifndef SYNTHESIS
  // The registered compares need one cycle after a counter update
  property p_prep_gap;
    @(posedge clk) disable iff (!rst_n) (prep || run_start) |=> !prep;
  endproperty
  a_prep_gap :
  assert property (p_prep_gap);

  property p_no_prep_after_final;
    @(posedge clk) disable iff (!rst_n) prep |-> !final_load_q;
  endproperty
  a_no_prep_after_final :
  assert property (p_no_prep_after_final);

  property p_not_both;
    @(posedge clk) disable iff (!rst_n) !(prep && run_start);
  endproperty
  a_not_both :
  assert property (p_not_both);

  property p_set_in_use;
    @(posedge clk) disable iff (!rst_n) prep |-> set_used_q[wset_q];
  endproperty
  a_set_in_use :
  assert property (p_set_in_use);

  property p_reseed_first;
    @(posedge clk) disable iff (!rst_n) prep && reseed_q |-> (pattern_q == PATTERN_W'(1));
  endproperty
  a_reseed_first :
  assert property (p_reseed_first);
`endif

endmodule
