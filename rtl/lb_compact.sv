// XOR compactor of the 32 chain outputs into the four tester channels.
// lb_cmp registers the chain outputs and masks them, and we fold chain c into
// channel c mod 4 and register the result as chan_out. The register is cleared
// in the cycle after the strobe of period 0, so the fill periods show zero.
module lb_compact
  import lb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    compressed,
    input  logic                    prep,
    input  logic                    sample_valid,
    input  logic [  NUM_CHAINS-1:0] sample_kept,
    output logic [NUM_CHANNELS-1:0] chan_out
);

  localparam int unsigned CHAINS_PER_CHANNEL = NUM_CHAINS / NUM_CHANNELS;

  logic                    prep_q;
  logic [NUM_CHANNELS-1:0] folded;

  // XOR tree
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      folded[channel] = 1'b0;
      for (int index = 0; index < CHAINS_PER_CHANNEL; index++) begin
        folded[channel] ^= sample_kept[NUM_CHANNELS*index+channel];
      end
    end
  end

  // The prep of a load is three cycles before its first period, so the
  // delayed prep falls on the strobe of period 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= 1'b0;
    end else begin
      prep_q <= prep;
    end
  end

  // Channel register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_out <= '0;
    end else if (prep_q) begin
      chan_out <= '0;
    end else if (compressed && sample_valid) begin
      chan_out <= folded;
    end
  end

  // Invariants
`ifndef SYNTHESIS
  property p_clear_apart_from_sample;
    @(posedge clk) disable iff (!rst_n) !(prep_q && sample_valid);
  endproperty
  a_clear_apart_from_sample :
  assert property (p_clear_apart_from_sample);

  property p_known_output;
    @(posedge clk) disable iff (!rst_n) (compressed && sample_valid) |-> !$isunknown(
        sample_kept
    );
  endproperty
  a_known_output :
  assert property (p_known_output);
`endif

endmodule
