// Closed-loop detection. At each feature window the channel envelopes are
// weighted and summed through a registered adder tree, and the feature drives
// a detection state machine with confirmation, a refractory timer and an
// event log, a PI amplitude controller and a loop recorder. The timestamp
// alarm and the detection-history pattern are wide equality compares.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_detect
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_cfg_system_t                    system_q,
    input lb_tb_cfg_match_t                     match_q,
    input lb_tb_cfg_channel_t   [NUM_SENSE-1:0] channel_cfg,
    input lb_tb_sense_channel_t [NUM_SENSE-1:0] channel_q,
    input logic                                 window_end,
    input logic                                 record_read,
    input logic                                 snapshot_read,

    input  lb_tb_product_t   product_q,
    input  lb_tb_detect_t    detect_q,
    input  lb_tb_event_log_t log_q,
    input  lb_tb_recorder_t  recorder_q,
    output lb_tb_product_t   product_d,
    output lb_tb_detect_t    detect_d,
    output lb_tb_event_log_t log_d,
    output lb_tb_recorder_t  recorder_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [2:0] POST_TRIGGER = 3'd4;
  localparam logic [RECORD_IDX_W-1:0] LAST_RECORD = RECORD_IDX_W'(NUM_RECORD - 1);

  logic        [  NUM_SENSE-1:0][WEIGHTED_W-1:0] weighted;
  logic        [NUM_SENSE/2-1:0][  WEIGHTED_W:0] sum4;
  logic        [NUM_SENSE/4-1:0][WEIGHTED_W+1:0] sum2;
  logic        [  NUM_SENSE-1:0][   COUNT_W-1:0] envelope;
  logic        [  NUM_SENSE-1:0]                 channel_detect;
  logic                                          feature_ready;
  logic                                          feature_above;
  logic                                          tick;
  logic                                          closed_loop;
  logic                                          trigger_now;
  logic signed [    ERROR_W-1:0]                 error;
  logic signed [      TIMER_W:0]                 integral_sum;
  logic signed [    TIMER_W-1:0]                 integral_next;
  // The low byte of the control sum is a fraction and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    TIMER_W+7:0]                 control_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feature_ready = detect_q.feature_valid;
  assign feature_above = detect_q.feature > match_q.feature_threshold;
  assign closed_loop = system_q.ctrl.closed_loop;
  assign tick = (log_q.prescale == '1);
  assign trigger_now = (detect_q.state == DETECT_TRIGGER);

  // Weighting
  for (genvar g = 0; g < NUM_SENSE; g++) begin : gen_weight
    assign envelope[g] = channel_q[g].envelope[ENV_W-1:ENV_W-COUNT_W];
    assign weighted[g] = envelope[g][COUNT_W-1-:SAMPLE_W] * channel_cfg[g].weight;
    assign channel_detect[g] = channel_q[g].detect;
  end

  // Adder tree
  always_comb begin
    logic [  NUM_SENSE-1:0][WEIGHTED_W-1:0] term;
    logic [NUM_SENSE/2-1:0][  WEIGHTED_W:0] partial;

    term = product_q.weighted;
    partial = product_q.sum4;
    for (int i = 0; i < NUM_SENSE / 2; i++) begin
      sum4[i] = {1'b0, term[2*i]} + {1'b0, term[2*i+1]};
    end
    for (int i = 0; i < NUM_SENSE / 4; i++) begin
      sum2[i] = {1'b0, partial[2*i]} + {1'b0, partial[2*i+1]};
    end
  end

  always_comb begin
    product_d = product_q;
    product_d.valid = {product_q.valid[0], window_end};
    if (window_end) product_d.weighted = weighted;
    if (product_q.valid[0]) product_d.sum4 = sum4;
  end

  // PI controller
  assign error = $signed(
      {1'b0, match_q.setpoint}
  ) - $signed(
      {1'b0, detect_q.feature[FEATURE_W-1:FEATURE_W-COUNT_W]}
  );
  assign integral_sum = $signed(
      {detect_q.integral[TIMER_W-1], detect_q.integral}
  ) + (TIMER_W + 1)'(error);
  assign integral_next = (integral_sum[TIMER_W] != integral_sum[TIMER_W-1]) ?
      {integral_sum[TIMER_W], {(TIMER_W - 1) {!integral_sum[TIMER_W]}}} : integral_sum[TIMER_W-1:0];
  assign control_sum = $signed(
      detect_q.error
  ) * $signed(
      {1'b0, match_q.gain_p}
  ) + $signed(
      detect_q.integral[TIMER_W-1:TIMER_W-COUNT_W]
  ) * $signed(
      {1'b0, match_q.gain_i}
  );

  always_comb begin
    detect_d = detect_q;

    // Final adder stages
    detect_d.sum2_valid = product_q.valid[1];
    if (product_q.valid[1]) detect_d.sum2 = sum2;
    detect_d.feature_valid = detect_q.sum2_valid;
    if (detect_q.sum2_valid) begin
      detect_d.feature = {1'b0, detect_q.sum2[0]} + {1'b0, detect_q.sum2[1]};
    end

    // Alarm, detection history and pattern
    detect_d.alarm_hit = (log_q.timestamp == match_q.time_alarm);
    if (feature_ready) detect_d.history = {detect_q.history[30:0], feature_above};
    detect_d.pattern_hit = ((detect_q.history ^ match_q.pattern) & match_q.pattern_mask) == '0;

    // Detection state machine
    case (detect_q.state)
      DETECT_IDLE: begin
        if (closed_loop) detect_d.state = DETECT_ARMED;
      end
      DETECT_ARMED: begin
        if (feature_ready && feature_above) begin
          detect_d.confirm = 6'd1;
          detect_d.window_timer = system_q.detect_window;
          detect_d.state = DETECT_CONFIRM;
        end else if (detect_q.pattern_hit && (match_q.pattern_mask != '0)) begin
          detect_d.state = DETECT_TRIGGER;
        end else if (detect_q.alarm_hit) begin
          detect_d.state = DETECT_TRIGGER;
        end
      end
      DETECT_CONFIRM: begin
        if (detect_q.confirm >= system_q.confirm_count) begin
          detect_d.state = DETECT_TRIGGER;
        end else if (detect_q.window_timer == '0) begin
          detect_d.state = DETECT_ARMED;
        end else begin
          detect_d.window_timer = detect_q.window_timer - 1'b1;
          if (feature_ready && feature_above) detect_d.confirm = detect_q.confirm + 1'b1;
        end
      end
      DETECT_TRIGGER: begin
        detect_d.event_count = detect_q.event_count + 1'b1;
        detect_d.refractory_timer = system_q.refractory;
        detect_d.state = DETECT_REFRACTORY;
      end
      DETECT_REFRACTORY: begin
        if (detect_q.refractory_timer == '0) begin
          detect_d.state = DETECT_ARMED;
        end else begin
          detect_d.refractory_timer = detect_q.refractory_timer - 1'b1;
        end
      end
      default: detect_d.state = DETECT_IDLE;
    endcase
    if (!closed_loop) detect_d.state = DETECT_IDLE;

    // Amplitude control
    if (feature_ready) begin
      detect_d.error = error;
      detect_d.integral = closed_loop ? integral_next : '0;
    end
    detect_d.control = control_sum[TIMER_W+7-:TIMER_W];
    if (detect_q.control[TIMER_W-1]) begin
      detect_d.amp_request = '0;
    end else if (detect_q.control[TIMER_W-2:AMP_W+8] != '0) begin
      detect_d.amp_request = '1;
    end else begin
      detect_d.amp_request = detect_q.control[AMP_W+7:8];
    end
  end

  // Event log and snapshot
  always_comb begin
    log_d = log_q;
    log_d.prescale = log_q.prescale + 1'b1;
    if (tick) log_d.timestamp = log_q.timestamp + 1'b1;
    log_d.trigger = trigger_now;
    if (feature_ready && (detect_q.feature > log_q.feature_peak))
      log_d.feature_peak = detect_q.feature;
    if (detect_q.state == DETECT_ARMED) begin
      if (feature_ready && feature_above) begin
        log_d.event_code = EVENT_DETECT;
      end else if (detect_q.pattern_hit && (match_q.pattern_mask != '0)) begin
        log_d.event_code = EVENT_PATTERN;
      end else if (detect_q.alarm_hit) begin
        log_d.event_code = EVENT_ALARM;
      end
    end
    if (trigger_now) begin
      log_d.last_event = log_q.timestamp;
      log_d.event_channels = channel_detect;
      log_d.event_toggle = !log_q.event_toggle;
      log_d.snapshot = envelope;
      log_d.snapshot_count = log_q.snapshot_count + 1'b1;
    end
    if (snapshot_read) begin
      log_d.snapshot_ptr = log_q.snapshot_ptr + 1'b1;
      if (log_q.snapshot_ptr == SENSE_IDX_W'(NUM_SENSE - 1)) log_d.feature_peak = '0;
    end
  end

  // Loop recorder
  always_comb begin
    logic [NUM_RECORD-1:0][FEATURE_W-1:0] entries;

    recorder_d = recorder_q;
    entries = recorder_q.entry;
    if (feature_ready && !recorder_q.freeze) begin
      // A scan load can leave the pointer past the last entry. Guard the write
      // because Verilator does not ignore an out-of-range packed index.
      if (recorder_q.write_ptr <= LAST_RECORD) entries[recorder_q.write_ptr] = detect_q.feature;
      recorder_d.write_ptr = (recorder_q.write_ptr == LAST_RECORD) ?
          '0 : recorder_q.write_ptr + 1'b1;
      if (recorder_q.post_count == 3'd1) recorder_d.freeze = 1'b1;
      if (recorder_q.post_count != '0) recorder_d.post_count = recorder_q.post_count - 1'b1;
    end
    if (log_q.trigger && (recorder_q.post_count == '0)) recorder_d.post_count = POST_TRIGGER;
    if (record_read) begin
      recorder_d.read_ptr = (recorder_q.read_ptr == LAST_RECORD) ? '0 : recorder_q.read_ptr + 1'b1;
    end
    if (!closed_loop) recorder_d.freeze = 1'b0;
    recorder_d.entry = entries;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      detect_q.state inside {DETECT_IDLE, DETECT_ARMED, DETECT_CONFIRM, DETECT_TRIGGER,
                             DETECT_REFRACTORY});
  a_trigger_single :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      log_q.trigger |=> !log_q.trigger);
  a_recorder_range :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      recorder_q.write_ptr <= LAST_RECORD && recorder_q.read_ptr <= LAST_RECORD);
`endif
`endif

endmodule
