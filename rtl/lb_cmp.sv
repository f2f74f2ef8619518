// Response compaction. Chain outputs are registered on each shift_load of an
// unload and folded into the MISR in the next cycle. The X mask and the chain
// length mask are ANDed in ahead of the XOR tree, so an X on a masked chain never
// reaches the MISR. The signature is valid after the last sample of an interval.
// In compressed mode every load is sampled, the compactor mask takes the place
// of the X mask, and the masked samples go to lb_compact instead of the MISR.
module lb_cmp
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CHAINS-1:0] cut_so,
    input logic                  shift_load,

    input logic                     prep,
    // The load fields of pat belong to lb_prpg and lb_hold
    /* verilator lint_off UNUSEDSIGNAL */
    input lb_pat_t                  pat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [NUM_CHAINS-1:0] unload_mask,
    input logic    [     LEN_W-1:0] shift_len,
    input logic                     compressed,
    input logic    [NUM_CHAINS-1:0] comp_mask,

    output logic                  sig_valid,
    output logic [INTERVAL_W-1:0] sig_interval,
    output logic [    MISR_W-1:0] sig_value,

    // Masked samples for the compactor
    output logic                  sample_valid,
    output logic [NUM_CHAINS-1:0] sample_kept
);

  // Unload state
  logic                  unloading;
  logic                  unload_last;
  logic [INTERVAL_W-1:0] unload_interval;
  logic [NUM_CHAINS-1:0] x_mask;
  logic [     LEN_W-1:0] sample_index;
  logic                  last_sample;
  logic                  sample_take;

  // Sample register
  logic [NUM_CHAINS-1:0] so_sample;
  logic [NUM_CHAINS-1:0] in_length;
  logic [NUM_CHAINS-1:0] keep;
  logic                  sampled;
  logic                  absorb;
  logic                  absorb_final;

  // MISR
  logic [    MISR_W-1:0] misr;
  logic [    MISR_W-1:0] misr_input;
  logic [    MISR_W-1:0] misr_next;
  logic                  misr_clear;

  assign last_sample = sample_index == shift_len - LEN_W'(1);
  assign sample_take = shift_load && unloading;
  assign misr_clear  = prep && pat.unload_valid && pat.unload_first && !compressed;

  // Unload fields and sample count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unloading       <= 1'b0;
      unload_last     <= 1'b0;
      unload_interval <= '0;
      x_mask          <= '0;
      sample_index    <= '0;
    end else if (prep) begin
      unloading       <= pat.unload_valid || compressed;
      unload_last     <= pat.unload_last;
      unload_interval <= pat.unload_interval;
      x_mask          <= compressed ? comp_mask : unload_mask;
      sample_index    <= '0;
    end else if (sample_take) begin
      sample_index <= sample_index + LEN_W'(1);
      if (last_sample) begin
        unloading <= 1'b0;
      end
    end
  end

  // Length mask
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_length
    assign in_length[chain] = sample_index < CFG.chain_length[chain];
  end

  // Chain-output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      so_sample <= '0;
      keep      <= '0;
    end else if (sample_take) begin
      so_sample <= cut_so;
      keep      <= ~x_mask & in_length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled      <= 1'b0;
      absorb_final <= 1'b0;
    end else begin
      sampled      <= sample_take;
      absorb_final <= sample_take && last_sample && unload_last && !compressed;
    end
  end

  assign absorb       = sampled && !compressed;
  assign sample_valid = sampled;

  // Masked samples, chain c on bit 2c
  assign sample_kept  = so_sample & keep;

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_fold
    assign misr_input[2*chain]   = sample_kept[chain];
    assign misr_input[2*chain+1] = 1'b0;
  end

  assign misr_next = {misr[MISR_W-2:0], 1'b0}
                   ^ (lb_const_pkg::MISR_POLY & {MISR_W{misr[MISR_W-1]}})
                   ^ misr_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr <= '0;
    end else if (misr_clear) begin
      misr <= '0;
    end else if (absorb) begin
      misr <= misr_next;
    end
  end

  // Signature
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_valid <= 1'b0;
    end else begin
      sig_valid <= absorb_final;
    end
  end

  assign sig_interval = unload_interval;
  assign sig_value    = misr;

`ifndef SYNTHESIS
  logic misr_input_known;
  assign misr_input_known = !$isunknown(misr_input);

  property p_no_x_into_misr;
    @(posedge clk) disable iff (!rst_n) absorb |-> misr_input_known;
  endproperty
  a_no_x_into_misr :
  assert property (p_no_x_into_misr);

  property p_prep_apart_from_shift;
    @(posedge clk) disable iff (!rst_n) prep |-> !shift_load && !absorb;
  endproperty
  a_prep_apart_from_shift :
  assert property (p_prep_apart_from_shift);

  property p_sample_in_range;
    @(posedge clk) disable iff (!rst_n) sample_take |-> sample_index < shift_len;
  endproperty
  a_sample_in_range :
  assert property (p_sample_in_range);

  property p_sig_valid_pulse;
    @(posedge clk) disable iff (!rst_n) sig_valid |=> !sig_valid;
  endproperty
  a_sig_valid_pulse :
  assert property (p_sig_valid_pulse);

  property p_no_signature_compressed;
    @(posedge clk) disable iff (!rst_n) compressed |-> !sig_valid;
  endproperty
  a_no_signature_compressed :
  assert property (p_no_signature_compressed);
`endif

endmodule
