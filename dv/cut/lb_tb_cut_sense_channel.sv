// One sensing channel: first difference, FIR delay line, rectifier, envelope,
// threshold with hysteresis and the window features (line length, peak and
// zero crossings, cleared at each window end). The FIR sum itself comes from the shared MAC in lb_tb_cut_sense.
module lb_tb_cut_sense_channel
  import lb_tb_cut_pkg::*;
(
    input  lb_tb_sense_channel_t                   state_q,
    input  logic                                   enable,
    input  logic                                   adc_valid,
    input  logic                 [   SAMPLE_W-1:0] adc_data,
    input  logic                                   mac_start,
    input  logic                                   fir_write,
    input  logic                 [      FIR_W-1:0] fir_value,
    input  logic                                   window_end,
    input  logic                 [ENV_SHIFT_W-1:0] env_shift,
    input  logic                 [     HYST_W-1:0] hysteresis,
    input  logic                 [   THRESH_W-1:0] threshold,
    output lb_tb_sense_channel_t                   state_d
);

  logic                       new_sample;
  logic signed [     ENV_W:0] env_delta;
  // The rectifier drops the fraction bits, and the step is added modulo the envelope width
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   FIR_W-1:0] fir_magnitude;
  logic signed [     ENV_W:0] env_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  DIFF_W-1:0] diff_magnitude;
  logic        [SAMPLE_W-1:0] diff_level;

  assign new_sample = enable && adc_valid;

  // Rectifier and envelope follower
  assign fir_magnitude = state_q.fir[FIR_W-1] ? -state_q.fir : state_q.fir;
  assign env_delta = $signed({1'b0, state_q.rect, 4'b0000}) - $signed({1'b0, state_q.envelope});
  assign env_step = env_delta >>> env_shift;

  // Saturated magnitude of the first difference
  assign diff_magnitude = state_q.diff[DIFF_W-1] ? -state_q.diff : state_q.diff;
  assign diff_level = diff_magnitude[DIFF_W-1] ? '1 : diff_magnitude[SAMPLE_W-1:0];

  always_comb begin
    state_d = state_q;

    // Sample pipeline
    if (mac_start) state_d.pending = 1'b0;
    if (new_sample) begin
      state_d.sample = adc_data;
      state_d.previous = state_q.sample;
      state_d.diff = $signed({state_q.sample[SAMPLE_W-1], state_q.sample}) -
          $signed({state_q.previous[SAMPLE_W-1], state_q.previous});
      state_d.taps = {state_q.taps[NUM_TAPS-3:0], state_q.diff};
      state_d.pending = 1'b1;
    end
    if (fir_write) state_d.fir = fir_value;

    // Envelope and threshold
    state_d.rect = fir_magnitude[FIR_W-2-:RECT_W];
    state_d.envelope = state_q.envelope + ENV_W'(env_step);
    state_d.above = state_q.envelope[ENV_W-1:ENV_W-THRESH_W] > threshold;
    if (state_q.above) begin
      if (state_q.hyst_count != hysteresis) state_d.hyst_count = state_q.hyst_count + 1'b1;
    end else if (state_q.hyst_count != '0) begin
      state_d.hyst_count = state_q.hyst_count - 1'b1;
    end
    state_d.detect = state_q.above && (state_q.hyst_count >= hysteresis);

    // Window features
    if (new_sample) begin
      state_d.line_length = state_q.line_length + LINE_W'(diff_level);
      if (diff_level > state_q.peak) state_d.peak = diff_level;
      state_d.zc_sign = state_q.diff[DIFF_W-1];
      if (state_q.diff[DIFF_W-1] != state_q.zc_sign) state_d.zc_count = state_q.zc_count + 1'b1;
    end
    if (window_end) begin
      state_d.line_length = '0;
      state_d.peak = '0;
      state_d.zc_count = '0;
    end
  end

endmodule
