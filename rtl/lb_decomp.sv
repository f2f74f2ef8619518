// Linear decompressor of the tester channels for compressed scan. A 32-bit
// Galois ring is cleared at each prep and steps at every channel strobe, taking
// the four channel inputs at evenly spaced bits. Each chain input is the XOR of
// three ring bits, and lb_hold registers it at the next shift_load.
module lb_decomp
  import lb_pkg::*;
  import lb_const_pkg::RING_POLY;
  import lb_const_pkg::DECOMP_TAPS;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    prep,
    input  logic                    strobe,
    input  logic [NUM_CHANNELS-1:0] chan_in,
    output logic [  NUM_CHAINS-1:0] chain_in
);

  localparam int unsigned RING_W = $bits(RING_POLY);
  localparam int unsigned CHANNEL_SPACING = RING_W / NUM_CHANNELS;
  localparam int unsigned TAPS_PER_CHAIN = 3;

  logic [RING_W-1:0] ring;
  logic [RING_W-1:0] ring_next;
  logic [RING_W-1:0] inject;

  // Channel injection
  always_comb begin
    inject = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      inject[CHANNEL_SPACING*channel] = chan_in[channel];
    end
  end

  // Galois step
  assign ring_next = {ring[RING_W-2:0], 1'b0} ^ (ring[RING_W-1] ? RING_POLY : '0) ^ inject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring <= '0;
    end else if (prep) begin
      ring <= '0;
    end else if (strobe) begin
      ring <= ring_next;
    end
  end

  // Phase shifter
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      chain_in[chain] = 1'b0;
      for (int tap = 0; tap < TAPS_PER_CHAIN; tap++) begin
        chain_in[chain] ^= ring[DECOMP_TAPS[chain][tap]];
      end
    end
  end

  // Invariants
`ifndef SYNTHESIS
  property p_prep_apart_from_strobe;
    @(posedge clk) disable iff (!rst_n) !(prep && strobe);
  endproperty
  a_prep_apart_from_strobe :
  assert property (p_prep_apart_from_strobe);
`endif

endmodule
