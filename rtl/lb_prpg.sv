// Weighted pseudo-random pattern generator for the 32 scan chains.
// A 64-bit Galois LFSR feeds a phase shifter with three outputs per chain, and
// each chain combines its three outputs with AND or OR as its weight code in the
// current weight set asks. The weighted bits are registered at every advance
// while the LFSR steps, and the LFSR stands still through the final load.
module lb_prpg
  import lb_pkg::*;
  import lb_const_pkg::PRPG_POLY;
  import lb_const_pkg::PRPG_TAPS;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  prep,
    // The unload fields of the descriptor belong to lb_cmp
    /* verilator lint_off UNUSEDSIGNAL */
    input  lb_pat_t                                               pat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [    PRPG_W-1:0]                              seed,
    input  logic                                                  advance,
    input  logic    [ NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane,
    output logic    [NUM_CHAINS-1:0]                              weighted
);

  localparam int unsigned BITS_PER_CHAIN = 3;

  typedef logic [BITS_PER_CHAIN-1:0] chain_bits_t;

  logic        [    PRPG_W-1:0] state;
  logic        [    PRPG_W-1:0] state_next;
  logic        [    WSET_W-1:0] wset;
  logic                         frozen;
  logic                         step;
  chain_bits_t [NUM_CHAINS-1:0] shifter;
  logic        [NUM_CHAINS-1:0] weighted_next;
  logic        [   WCODE_W-1:0] code          [NUM_CHAINS];

  // Weight table, unused codes give one half
  function automatic logic weigh(input chain_bits_t bits, input logic [WCODE_W-1:0] weight_code);
    case (weight_code)
      WEIGHT_1_8: weigh = bits[0] & bits[1] & bits[2];
      WEIGHT_1_4: weigh = bits[0] & bits[1];
      WEIGHT_3_4: weigh = bits[0] | bits[1];
      WEIGHT_7_8: weigh = bits[0] | bits[1] | bits[2];
      default:    weigh = bits[0];
    endcase
  endfunction

  // Galois step
  assign state_next = {state[PRPG_W-2:0], 1'b0} ^ (state[PRPG_W-1] ? PRPG_POLY : '0);
  // final_load is a level that holds through the final load
  assign frozen = pat.final_load;
  assign step = advance && !frozen;

  // Phase shifter
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int bit_index = 0; bit_index < BITS_PER_CHAIN; bit_index++) begin
        shifter[chain][bit_index] = state[PRPG_TAPS[BITS_PER_CHAIN*chain+bit_index][0]]
            ^ state[PRPG_TAPS[BITS_PER_CHAIN*chain+bit_index][1]]
            ^ state[PRPG_TAPS[BITS_PER_CHAIN*chain+bit_index][2]];
      end
    end
  end

  // Weighting
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int code_bit = 0; code_bit < WCODE_W; code_bit++) begin
        code[chain][code_bit] = weight_plane[wset][code_bit][chain];
      end
      weighted_next[chain] = weigh(shifter[chain], code[chain]);
    end
  end

  // Pattern setup and LFSR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
      wset  <= '0;
    end else if (prep) begin
      if (pat.reseed) begin
        state <= seed;
      end
      wset <= pat.wset;
    end else if (step) begin
      state <= state_next;
    end
  end

  // Weighting register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weighted <= '0;
    end else if (step) begin
      weighted <= weighted_next;
    end
  end

  // Invariants
`ifndef SYNTHESIS
  // The gated clock may stop across a reset, so checks that look back one
  // edge wait for the first edge after it.
  logic checks_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_armed <= 1'b0;
    end else begin
      checks_armed <= 1'b1;
    end
  end

  property p_prep_alone;
    @(posedge clk) disable iff (!rst_n) prep |-> !advance;
  endproperty
  a_prep_alone :
  assert property (p_prep_alone);

  // A zero state would give constant stimulus for the rest of the interval
  property p_state_live;
    @(posedge clk) disable iff (!rst_n) step |-> (state != '0);
  endproperty
  a_state_live :
  assert property (p_state_live);

  property p_frozen_state;
    @(posedge clk) disable iff (!rst_n || !checks_armed) (frozen && !prep) |=> $stable(
        state
    );
  endproperty
  a_frozen_state :
  assert property (p_frozen_state);

  property p_weighted_on_step;
    @(posedge clk) disable iff (!rst_n || !checks_armed) !step |=> $stable(
        weighted
    );
  endproperty
  a_weighted_on_step :
  assert property (p_weighted_on_step);

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {state, wset, frozen, weighted}
    );
  endproperty
  a_known :
  assert property (p_known);
`endif

endmodule
