// Posture classifier and the core side of the decimated sample stream.
// Low-pass filtered accelerometer axes select one of four postures, whose
// gain scales the stimulation amplitude. The stream sums each channel over a
// programmed number of samples and publishes a snapshot with a toggle for the
// half-rate telemetry.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_monitor
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input  lb_tb_core_in_t    core_in,
    input  lb_tb_cfg_system_t system_q,
    input  lb_tb_cfg_match_t  match_q,
    input  logic [AMP_W-1:0]  ramp_amp,

    input  lb_tb_posture_t posture_q,
    input  lb_tb_stream_t  stream_q,
    output lb_tb_posture_t posture_d,
    output lb_tb_stream_t  stream_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned LOWPASS_SHIFT = 4;
  localparam logic [POSTURE_W-1:0] POSTURE_UPRIGHT = 2'd0;
  localparam logic [POSTURE_W-1:0] POSTURE_LEFT = 2'd1;
  localparam logic [POSTURE_W-1:0] POSTURE_RIGHT = 2'd2;
  localparam logic [POSTURE_W-1:0] POSTURE_SUPINE = 2'd3;

  logic [    NUM_AXES-1:0][ COUNT_W-1:0] lowpass;
  logic [    NUM_AXES-1:0][SAMPLE_W-1:0] level;
  logic [    NUM_AXES-1:0][SAMPLE_W-1:0] limit;
  logic [NUM_POSTURES-1:0][         7:0] gain;
  logic [   POSTURE_W-1:0]               posture;
  logic [    SAMPLE_W-1:0]               motion;
  logic [       AMP_W+7:0]               scaled;
  logic [    NUM_AXES-1:0][SAMPLE_W-1:0] accel;
  logic [   NUM_SENSE-1:0]               adc_valid;
  logic [   NUM_SENSE-1:0][SAMPLE_W-1:0] adc_data;
  logic [   NUM_SENSE-1:0]               stream_mask;
  logic                                  accel_new;
  logic                                  decimate;

  assign lowpass = posture_q.lowpass;
  assign limit = match_q.posture_limit;
  assign gain = match_q.posture_gain;
  assign accel = core_in.accel;
  assign stream_mask = match_q.stream_mask;
  assign adc_valid = core_in.adc_valid;
  assign adc_data = core_in.adc_data;
  assign accel_new = core_in.accel_valid && system_q.ctrl.posture_enable;

  for (genvar a = 0; a < NUM_AXES; a++) begin : gen_axis
    assign level[a] = lowpass[a][COUNT_W-1-:SAMPLE_W];
  end

  // Classification
  always_comb begin
    if (level[2] > limit[2]) begin
      posture = POSTURE_UPRIGHT;
    end else if (level[0] > limit[0]) begin
      posture = POSTURE_LEFT;
    end else if (level[1] > limit[1]) begin
      posture = POSTURE_RIGHT;
    end else begin
      posture = POSTURE_SUPINE;
    end
  end

  assign motion = (accel[0] > level[0]) ? accel[0] - level[0] : level[0] - accel[0];
  assign scaled = ramp_amp * gain[posture_q.posture];

  always_comb begin
    logic        [NUM_AXES-1:0][ COUNT_W-1:0] filtered;
    logic        [NUM_AXES-1:0][SAMPLE_W-1:0] swing;
    logic        [SAMPLE_W-1:0]               deviation;
    logic signed [   COUNT_W:0]               delta;

    posture_d = posture_q;
    filtered = lowpass;
    swing = posture_q.swing;
    deviation = '0;
    delta = '0;
    if (accel_new) begin
      for (int a = 0; a < NUM_AXES; a++) begin
        delta = $signed({1'b0, accel[a], 4'b0000}) - $signed({1'b0, lowpass[a]});
        filtered[a] = lowpass[a] + COUNT_W'(delta >>> LOWPASS_SHIFT);
        deviation = (accel[a] > level[a]) ? accel[a] - level[a] : level[a] - accel[a];
        if (deviation > swing[a]) swing[a] = deviation;
      end
      posture_d.activity = posture_q.activity + TIMER_W'(motion);
      posture_d.activity_window = posture_q.activity_window + 1'b1;
      if (posture_q.activity_window == '1) begin
        posture_d.activity = '0;
        swing = '0;
      end
    end
    posture_d.lowpass = filtered;
    posture_d.swing   = swing;

    // Posture and its dwell time
    posture_d.posture = posture;
    if (posture != posture_q.posture) begin
      posture_d.change_count = posture_q.change_count + 1'b1;
      posture_d.dwell = '0;
    end else if (posture_q.dwell != '1) begin
      posture_d.dwell = posture_q.dwell + 1'b1;
    end

    // Gain is 1.7 fixed point, saturated to the amplitude range
    posture_d.scaled_amp = (scaled[AMP_W+7] != 1'b0) ? '1 : scaled[AMP_W+6:7];
  end

  // Sample stream
  assign decimate = adc_valid[0] && system_q.ctrl.stream_enable
      && (stream_q.decim_count == system_q.decimation);

  always_comb begin
    logic [NUM_SENSE-1:0][ COUNT_W-1:0] acc;
    logic [NUM_SENSE-1:0][SAMPLE_W-1:0] snapshot;

    stream_d = stream_q;
    acc = stream_q.acc;
    snapshot = stream_q.snapshot;
    if (system_q.ctrl.stream_enable) begin
      for (int c = 0; c < NUM_SENSE; c++) begin
        if (adc_valid[c] && stream_mask[c]) acc[c] = acc[c] + COUNT_W'(adc_data[c]);
      end
      if (adc_valid[0]) stream_d.decim_count = stream_q.decim_count + 1'b1;
    end
    if (decimate) begin
      for (int c = 0; c < NUM_SENSE; c++) begin
        snapshot[c] = SAMPLE_W'(acc[c] >> (COUNT_W - SAMPLE_W));
        acc[c] = '0;
      end
      stream_d.decim_count = '0;
      stream_d.snap_toggle = !stream_q.snap_toggle;
      stream_d.frame_count = stream_q.frame_count + 1'b1;
    end
    stream_d.acc = acc;
    stream_d.snapshot = snapshot;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_decimation :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      decimate |=> stream_q.decim_count == '0);
`endif
`endif

endmodule
