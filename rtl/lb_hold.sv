// Shift-toggle suppression and the scan-input and scan-output gate flops.
// A 16-bit Galois LFSR steps with the PRPG, and each enabled chain is held on a
// shift when its four phase-shifter outputs read below the hold density. A held
// chain repeats its previous scan-in bit, and the final unload shifts in zeros.
// In compressed mode the chain inputs come from the decompressor on every
// shift instead. The chain-input register and the so_gate flop drive the CUT
// directly.
module lb_hold
  import lb_pkg::*;
  import lb_const_pkg::HOLD_POLY;
  import lb_const_pkg::HOLD_TAPS;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run_start,
    input  logic                     kill,
    input  logic                     prep,
    // The unload fields of the descriptor belong to lb_cmp
    /* verilator lint_off UNUSEDSIGNAL */
    input  lb_pat_t                  pat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [    HOLD_W-1:0] hold_seed,
    input  logic                     advance,
    input  logic                     shift_load,
    input  logic                     so_release,
    input  logic                     so_engage,
    input  logic                     unload_done,
    input  logic    [ DENSITY_W-1:0] density,
    input  logic    [NUM_CHAINS-1:0] hold_enable,
    input  logic    [NUM_CHAINS-1:0] weighted,
    input  logic                     compressed,
    input  logic    [NUM_CHAINS-1:0] decompressed,
    output logic    [NUM_CHAINS-1:0] cut_si,
    output logic                     cut_so_gate
);

  localparam int unsigned BITS_PER_CHAIN = DENSITY_W;

  typedef logic [BITS_PER_CHAIN-1:0] chain_bits_t;

  logic        [    HOLD_W-1:0] state;
  logic        [    HOLD_W-1:0] state_next;
  logic                         frozen;
  logic                         step;
  logic                         clear;
  chain_bits_t [NUM_CHAINS-1:0] shifter;
  logic        [NUM_CHAINS-1:0] hold_next;
  logic        [NUM_CHAINS-1:0] hold;
  logic        [NUM_CHAINS-1:0] si_weighted;
  logic        [NUM_CHAINS-1:0] si_next;

  // Galois step
  assign state_next = {state[HOLD_W-2:0], 1'b0} ^ (state[HOLD_W-1] ? HOLD_POLY : '0);
  // final_load is a level that holds through the final load
  assign frozen = pat.final_load;
  assign step = advance && !frozen;

  // Phase shifter
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int bit_index = 0; bit_index < BITS_PER_CHAIN; bit_index++) begin
        shifter[chain][bit_index] = state[HOLD_TAPS[BITS_PER_CHAIN*chain+bit_index][0]]
            ^ state[HOLD_TAPS[BITS_PER_CHAIN*chain+bit_index][1]]
            ^ state[HOLD_TAPS[BITS_PER_CHAIN*chain+bit_index][2]];
      end
    end
  end

  // Hold decisions
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      hold_next[chain] = hold_enable[chain] && (shifter[chain] < density);
    end
  end

  // Pattern setup and LFSR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else if (prep) begin
      if (pat.reseed) begin
        state <= hold_seed;
      end
    end else if (step) begin
      state <= state_next;
    end
  end

  // Hold decision register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (step) begin
      hold <= hold_next;
    end
  end

  // Chain inputs
  assign clear = kill || unload_done || run_start;
  assign si_weighted = frozen ? '0 : (hold & cut_si) | (~hold & weighted);
  assign si_next = compressed ? decompressed : si_weighted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_si <= '0;
    end else if (clear) begin
      cut_si <= '0;
    end else if (shift_load) begin
      cut_si <= si_next;
    end
  end

  // Scan-output gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_so_gate <= 1'b0;
    end else if (kill || unload_done) begin
      cut_so_gate <= 1'b0;
    end else if (run_start || so_engage) begin
      cut_so_gate <= 1'b1;
    end else if (so_release) begin
      cut_so_gate <= 1'b0;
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

  property p_advance_before_load;
    @(posedge clk) disable iff (!rst_n) advance |-> !shift_load;
  endproperty
  a_advance_before_load :
  assert property (p_advance_before_load);

  property p_gate_strobes_exclusive;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {run_start, so_release, so_engage, unload_done}
    );
  endproperty
  a_gate_strobes_exclusive :
  assert property (p_gate_strobes_exclusive);

  property p_shift_gated;
    @(posedge clk) disable iff (!rst_n) (shift_load && !kill) |-> cut_so_gate;
  endproperty
  a_shift_gated :
  assert property (p_shift_gated);

  property p_state_live;
    @(posedge clk) disable iff (!rst_n) step |-> (state != '0);
  endproperty
  a_state_live :
  assert property (p_state_live);

  property p_hold_enabled_only;
    @(posedge clk) disable iff (!rst_n || !checks_armed) step |=> ((hold & ~$past(
        hold_enable
    )) == '0);
  endproperty
  a_hold_enabled_only :
  assert property (p_hold_enabled_only);

  property p_density_zero;
    @(posedge clk) disable iff (!rst_n || !checks_armed) (step && density == '0) |=> (hold == '0);
  endproperty
  a_density_zero :
  assert property (p_density_zero);

  property p_held_chain_repeats;
    @(posedge clk) disable iff (!rst_n || !checks_armed)
      (shift_load && !clear && !frozen && !compressed) |=> (((cut_si ^ $past(
        cut_si
    )) & $past(
        hold
    )) == '0);
  endproperty
  a_held_chain_repeats :
  assert property (p_held_chain_repeats);

  property p_final_zero;
    @(posedge clk) disable iff (!rst_n || !checks_armed) (shift_load && frozen && !compressed) |=> (cut_si == '0);
  endproperty
  a_final_zero :
  assert property (p_final_zero);

  property p_decompressed;
    @(posedge clk) disable iff (!rst_n || !checks_armed) (shift_load && !clear && compressed) |=> (cut_si == $past(
        decompressed
    ));
  endproperty
  a_decompressed :
  assert property (p_decompressed);

  property p_si_steady;
    @(posedge clk) disable iff (!rst_n || !checks_armed) !(shift_load || clear) |=> $stable(
        cut_si
    );
  endproperty
  a_si_steady :
  assert property (p_si_steady);

  property p_cleared;
    @(posedge clk) disable iff (!rst_n || !checks_armed) (kill || unload_done) |=> (cut_si == '0) && !cut_so_gate;
  endproperty
  a_cleared :
  assert property (p_cleared);

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {state, frozen, hold, cut_si, cut_so_gate}
    );
  endproperty
  a_known :
  assert property (p_known);
`endif

endmodule
