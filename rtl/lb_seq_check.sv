// Configuration check of the run program. It is a free-running three-stage
// pipeline on the program registers, which are locked while a run is busy, so
// the code is settled long before the sequencer reads it in the last check
// cycle. The lowest failing code wins.
module lb_seq_check
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input  logic     clk,
    input  logic     rst_n,
    // Only the fields under check are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lb_prog_t prog,
    /* verilator lint_on UNUSEDSIGNAL */
    output lb_err_e  err
);

  localparam int unsigned MIN_DIV = 2;
  localparam int unsigned MAX_DIV = 16;
  localparam int unsigned MIN_COMPRESSED_DIV = 3;
  localparam int unsigned SUM_W = 7;
  localparam int unsigned COUNT_W = 4;

  // Longest chain, a constant of the chip
  function automatic logic [LEN_W-1:0] longest_chain(
      input logic [NUM_CHAINS-1:0][LEN_W-1:0] length);
    logic [LEN_W-1:0] longest;
    longest = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (length[chain] > longest) longest = length[chain];
    end
    return longest;
  endfunction

  localparam logic [LEN_W-1:0] LONGEST_CHAIN = longest_chain(CFG.chain_length);

  // Stage 1: field flags and window partial sums
  logic                     div_bad_q;
  logic                     len_bad_q;
  logic                     short_bad_q;
  logic                     count_bad_q;
  logic                     schedule_bad_q;
  logic                     field_bad_q;
  logic                     odd_bad_q;
  logic                     mode_bad_q;
  logic [        SUM_W-1:0] lead_sum_q;
  logic [        SUM_W-1:0] trail_sum_q;
  logic [     WINDOW_W-1:0] window_q;
  logic [NUM_INTERVALS-1:0] interval_used_q;
  logic [NUM_INTERVALS-1:0] seed_zero_q;
  logic [NUM_INTERVALS-1:0] x_open_q;
  logic                     compressed_q;
  logic                     compactor_open_q;

  logic                     compressed;
  logic                     field_bad;
  logic [NUM_INTERVALS-1:0] interval_used;
  logic [NUM_INTERVALS-1:0] seed_zero;
  logic [NUM_INTERVALS-1:0] x_open;

  // Only the manufacturing build has compressed mode
  assign compressed = CFG.mfg && prog.compressed;

  assign field_bad = (prog.stagger < DEAD_W'(MIN_STAGGER))
      || (prog.se_lead == '0)
      || (prog.se_trail == '0)
      || (prog.se_settle == '0)
      || (prog.so_release == '0)
      || (prog.so_release > prog.se_lead)
      || (prog.rereset == '0)
      || (prog.iso_hold == '0);

  always_comb begin
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      interval_used[k] = (COUNT_W'(k) < prog.intervals);
      seed_zero[k] = (prog.seed[k] == '0) || (prog.hold_seed[k] == '0);
      x_open[k] = |(CFG.x_source_chains & ~prog.x_mask[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_bad_q        <= 1'b0;
      len_bad_q        <= 1'b0;
      short_bad_q      <= 1'b0;
      count_bad_q      <= 1'b0;
      schedule_bad_q   <= 1'b0;
      field_bad_q      <= 1'b0;
      odd_bad_q        <= 1'b0;
      mode_bad_q       <= 1'b0;
      lead_sum_q       <= '0;
      trail_sum_q      <= '0;
      window_q         <= '0;
      interval_used_q  <= '0;
      seed_zero_q      <= '0;
      x_open_q         <= '0;
      compressed_q     <= 1'b0;
      compactor_open_q <= 1'b0;
    end else begin
      div_bad_q <= (prog.shift_div < DIV_W'(MIN_DIV)) || (prog.shift_div > DIV_W'(MAX_DIV));
      len_bad_q <= (prog.shift_len == '0) || (prog.shift_len > LEN_W'(MAX_CHAIN_LEN));
      short_bad_q <= (prog.shift_len < LONGEST_CHAIN);
      count_bad_q <= (prog.patterns == '0)
          || (prog.intervals == '0)
          || (prog.intervals > COUNT_W'(NUM_INTERVALS));
      schedule_bad_q <= (prog.run_length == '0);
      field_bad_q <= field_bad;
      odd_bad_q <= (prog.shift_div == DIV_W'(MIN_DIV)) && prog.window[0];
      mode_bad_q <= prog.compressed && (!CFG.mfg || (prog.shift_div < DIV_W'(MIN_COMPRESSED_DIV)));
      // The pulse fields hold the count minus one
      lead_sum_q <= SUM_W'(prog.se_lead) + SUM_W'(prog.core_pulses) + SUM_W'(prog.stagger)
          + SUM_W'(1);
      trail_sum_q <= (SUM_W'(prog.half_pulses) << 1) + SUM_W'(prog.se_trail)
          + SUM_W'(prog.se_settle) + SUM_W'(1);
      window_q <= prog.window;
      interval_used_q <= interval_used;
      seed_zero_q <= seed_zero;
      x_open_q <= x_open;
      compressed_q <= compressed;
      compactor_open_q <= |(CFG.x_source_chains & ~prog.compactor_mask);
    end
  end

  // Stage 2: window and per-interval checks
  logic [ERR_MODE:ERR_SHIFT_DIV] fail_q;
  logic [WINDOW_W-1:0] window_min;

  assign window_min = WINDOW_W'(lead_sum_q) + WINDOW_W'(trail_sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else begin
      fail_q[ERR_SHIFT_DIV]   <= div_bad_q;
      fail_q[ERR_SHIFT_LEN]   <= len_bad_q;
      fail_q[ERR_SHORT_SHIFT] <= short_bad_q;
      fail_q[ERR_COUNT]       <= count_bad_q;
      fail_q[ERR_SCHEDULE]    <= schedule_bad_q;
      fail_q[ERR_FIELD]       <= field_bad_q;
      fail_q[ERR_WINDOW]      <= (window_q < window_min);
      fail_q[ERR_ODD_WINDOW]  <= odd_bad_q;
      fail_q[ERR_ZERO_SEED]   <= |(seed_zero_q & interval_used_q);
      fail_q[ERR_UNMASKED_X]  <= compressed_q ? compactor_open_q : |(x_open_q & interval_used_q);
      fail_q[ERR_MODE]        <= mode_bad_q;
    end
  end

  // Stage 3: lowest failing code
  lb_err_e err_d;
  lb_err_e err_q;

  always_comb begin
    err_d = ERR_NONE;
    for (int code = int'(ERR_MODE); code >= int'(ERR_SHIFT_DIV); code--) begin
      if (fail_q[code]) err_d = lb_err_e'(code);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= ERR_NONE;
    end else begin
      err_q <= err_d;
    end
  end

  assign err = err_q;

`ifndef SYNTHESIS
  property p_code_known;
    @(posedge clk) disable iff (!rst_n) err_q <= ERR_MODE;
  endproperty
  a_code_known :
  assert property (p_code_known);

  property p_code_follows_flags;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> ((err_q == ERR_NONE) == ($past(
        fail_q
    ) == '0));
  endproperty
  a_code_follows_flags :
  assert property (p_code_follows_flags);
`endif

endmodule
