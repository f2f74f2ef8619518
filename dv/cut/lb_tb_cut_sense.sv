// Sensing front end: eight channels and one multiply-accumulate unit that
// serves their 4-tap FIR filters in turn. A channel with a new sample raises
// pending, and the MAC takes the lowest pending channel and issues its four
// taps on four cycles through an operand register, a product register and
// the accumulator, then writes the sum back to the channel. Samples are
// ignored while a channel is blanked after a stimulation pulse or clipped.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_sense
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_core_in_t                     core_in,
    input lb_tb_cfg_system_t                  system_q,
    input lb_tb_cfg_match_t                   match_q,
    input lb_tb_cfg_channel_t [NUM_SENSE-1:0] channel_cfg,
    input logic                               pulse_start,

    input  lb_tb_sense_channel_t [NUM_SENSE-1:0] channel_q,
    input  lb_tb_mac_t                           mac_q,
    output lb_tb_sense_channel_t [NUM_SENSE-1:0] channel_d,
    output lb_tb_mac_t                           mac_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [NUM_SENSE*NUM_TAPS-1:0][ DIFF_W-1:0] tap_data;
  logic        [NUM_SENSE*NUM_TAPS-1:0][COEFF_W-1:0] coeff;
  logic        [         NUM_SENSE-1:0]              pending;
  logic        [       SENSE_IDX_W-1:0]              next_channel;
  logic                                              any_pending;
  logic        [         NUM_SENSE-1:0]              mac_start;
  logic signed [             ACC_W-1:0]              product_ext;
  logic        [             ACC_W-1:0]              sum;
  logic                                              result_valid;
  logic        [             FIR_W-1:0]              result;
  logic        [         NUM_SENSE-1:0]              fir_write;
  logic        [       SENSE_IDX_W-1:0]              mac_channel;
  logic        [         TAP_IDX_W-1:0]              mac_tap;
  logic        [         NUM_SENSE-1:0]              overrange;
  logic        [         NUM_SENSE-1:0]              adc_valid;
  logic        [         NUM_SENSE-1:0][BLANK_W-1:0] blank_count;
  logic        [         NUM_SENSE-1:0][ CLIP_W-1:0] clip_count;
  logic        [         NUM_SENSE-1:0]              clipped;
  logic        [         NUM_SENSE-1:0]              channel_enable;

  // Operand tables
  for (genvar g = 0; g < NUM_SENSE; g++) begin : gen_operand
    assign tap_data[g*NUM_TAPS+:NUM_TAPS] = {channel_q[g].taps, channel_q[g].diff};
    assign coeff[g*NUM_TAPS+:NUM_TAPS] = channel_cfg[g].coeff;
    assign pending[g] = channel_q[g].pending;
  end

  // Blanking and clipping
  assign overrange = core_in.adc_overrange;
  assign adc_valid = core_in.adc_valid;
  assign blank_count = mac_q.blank_count;
  assign clip_count = mac_q.clip_count;
  assign clipped = mac_q.clipped;
  assign channel_enable = system_q.ctrl.sense_enable ? ~clipped : '0;

  assign mac_channel = mac_q.channel;
  assign mac_tap = mac_q.tap;

  // Lowest pending channel
  always_comb begin
    next_channel = '0;
    for (int c = NUM_SENSE - 1; c >= 0; c--) begin
      if (pending[c]) next_channel = SENSE_IDX_W'(c);
    end
  end

  assign any_pending = |pending;
  assign mac_start = (mac_q.state == MAC_IDLE && any_pending) ?
      (NUM_SENSE'(1) << next_channel) : '0;

  // Accumulate
  assign product_ext = ACC_W'($signed(mac_q.product));
  assign sum = mac_q.prod_first ? product_ext : mac_q.acc + product_ext;
  assign result_valid = mac_q.prod_valid && mac_q.prod_last;
  assign result = sum[ACC_W-1-:FIR_W];
  assign fir_write = result_valid ? (NUM_SENSE'(1) << mac_q.prod_channel) : '0;

  always_comb begin
    logic [NUM_SENSE-1:0][BLANK_W-1:0] next_blank;
    logic [NUM_SENSE-1:0][ CLIP_W-1:0] next_clip;
    logic [NUM_SENSE-1:0]              next_clipped;

    mac_d = mac_q;

    // Tap sequencer
    case (mac_q.state)
      MAC_IDLE: begin
        if (any_pending) begin
          mac_d.channel = next_channel;
          mac_d.tap = '0;
          mac_d.state = MAC_RUN;
        end
      end
      MAC_RUN: begin
        mac_d.tap = mac_q.tap + 1'b1;
        if (mac_q.tap == TAP_IDX_W'(NUM_TAPS - 1)) mac_d.state = MAC_IDLE;
      end
      default: mac_d.state = MAC_IDLE;
    endcase

    // Operand stage
    mac_d.op_valid = (mac_q.state == MAC_RUN);
    mac_d.op_first = (mac_q.tap == '0);
    mac_d.op_last = (mac_q.tap == TAP_IDX_W'(NUM_TAPS - 1));
    mac_d.op_channel = mac_q.channel;
    if (mac_q.state == MAC_RUN) begin
      mac_d.op_sample = tap_data[{mac_channel, mac_tap}];
      mac_d.op_coeff  = coeff[{mac_channel, mac_tap}];
    end

    // Product stage
    mac_d.prod_valid = mac_q.op_valid;
    mac_d.prod_first = mac_q.op_first;
    mac_d.prod_last = mac_q.op_last;
    mac_d.prod_channel = mac_q.op_channel;
    if (mac_q.op_valid) mac_d.product = $signed(mac_q.op_sample) * $signed(mac_q.op_coeff);

    // Accumulator
    if (mac_q.prod_valid) mac_d.acc = sum;

    // Blanking after each pulse, and clip detection
    for (int c = 0; c < NUM_SENSE; c++) begin
      if (pulse_start) begin
        next_blank[c] = system_q.blank_length;
      end else if (blank_count[c] != '0) begin
        next_blank[c] = blank_count[c] - 1'b1;
      end else begin
        next_blank[c] = '0;
      end
      next_clip[c] = clip_count[c];
      if (adc_valid[c]) begin
        if (!overrange[c]) begin
          next_clip[c] = '0;
        end else if (clip_count[c] != '1) begin
          next_clip[c] = clip_count[c] + 1'b1;
        end
      end
    end
    mac_d.blank_count = next_blank;
    mac_d.clip_count  = next_clip;
    for (int c = 0; c < NUM_SENSE; c++) begin
      next_clipped[c] = (clip_count[c] >= match_q.clip_limit) && (match_q.clip_limit != '0);
    end
    mac_d.clipped = next_clipped;

    // Feature window
    mac_d.window_end = 1'b0;
    if (mac_q.window_count == system_q.detect_window) begin
      mac_d.window_count = '0;
      mac_d.window_end   = 1'b1;
    end else begin
      mac_d.window_count = mac_q.window_count + 1'b1;
    end
  end

  // Channels
  for (genvar g = 0; g < NUM_SENSE; g++) begin : gen_channel
    lb_tb_cut_sense_channel u_channel (
        .state_q   (channel_q[g]),
        .enable    (channel_enable[g] && (blank_count[g] == '0)),
        .adc_valid (adc_valid[g]),
        .adc_data  (core_in.adc_data[g]),
        .mac_start (mac_start[g]),
        .fir_write (fir_write[g]),
        .fir_value (result),
        .window_end(mac_q.window_end),
        .env_shift (system_q.env_shift),
        .hysteresis(system_q.hysteresis),
        .threshold (channel_cfg[g].threshold),
        .state_d   (channel_d[g])
    );
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_mac_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      mac_q.state inside {MAC_IDLE, MAC_RUN});
  a_mac_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $onehot0(mac_start));
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      mac_q.op_valid && mac_q.op_last |=> mac_q.prod_valid && mac_q.prod_last);
`endif
`endif

endmodule
