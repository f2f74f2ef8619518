// Housekeeping in the half-rate domain: real-time clock with an alarm, the
// hour of day and its therapy schedule, the daily dose limit, battery and
// temperature supervision, the magnet switch, the sleep timer and an hourly
// histogram of detection events. The schedule and the histogram bins are
// selected by a 5-to-32 hour decoder.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_house
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_half_in_t  half_in,
    input lb_tb_cfg_half_t cfg_q,
    input logic            pulse_toggle,
    input logic            event_toggle,
    input logic            link_busy,

    input  lb_tb_house_t house_q,
    input  lb_tb_bins_t  bins_q,
    output lb_tb_house_t house_d,
    output lb_tb_bins_t  bins_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned FILTER_SHIFT = 3;

  logic                                 second_tick;
  logic                                 hour_tick;
  logic                                 day_tick;
  logic                 [NUM_SLOTS-1:0] hour_select;
  logic                                 dose_pulse;
  logic                                 event_new;
  logic                                 activity;
  logic                 [  LEVEL_W-1:0] battery_level;
  lb_tb_battery_state_e                 battery_target;
  lb_tb_bins_t                          hour_bins;

  assign second_tick = (house_q.subsecond == SUBSECOND_LAST);
  assign hour_tick = second_tick && (house_q.hour_second == HOUR_LAST_SECOND);
  assign day_tick = hour_tick && (house_q.hour == DAY_LAST_HOUR);
  assign hour_select = NUM_SLOTS'(1) << house_q.hour;
  assign dose_pulse = house_q.dose_sync[2] ^ house_q.dose_sync[1];
  assign event_new = house_q.event_sync[2] ^ house_q.event_sync[1];
  assign activity = link_busy || dose_pulse || event_new;
  assign battery_level = house_q.battery_filter[13:14-LEVEL_W];
  assign hour_bins = bins_q;

  // Battery level class
  always_comb begin
    if (battery_level < cfg_q.battery_eol) begin
      battery_target = BATTERY_EOL;
    end else if (battery_level < cfg_q.battery_critical) begin
      battery_target = BATTERY_CRITICAL;
    end else if (battery_level < cfg_q.battery_low) begin
      battery_target = BATTERY_LOW;
    end else begin
      battery_target = BATTERY_OK;
    end
  end

  always_comb begin
    logic signed [14:0] delta;

    house_d = house_q;
    delta = '0;

    // Real-time clock
    house_d.subsecond = second_tick ? '0 : house_q.subsecond + 1'b1;
    if (second_tick) begin
      house_d.seconds = house_q.seconds + 1'b1;
      house_d.hour_second = (house_q.hour_second == HOUR_LAST_SECOND) ?
          '0 : house_q.hour_second + 1'b1;
    end
    if (hour_tick) begin
      house_d.hour = day_tick ? '0 : house_q.hour + 1'b1;
      house_d.uptime_hours = house_q.uptime_hours + 1'b1;
    end
    house_d.alarm_flag = (house_q.seconds == cfg_q.rtc_alarm);
    if (house_q.alarm_flag && !house_d.alarm_flag && (house_q.alarm_count != '1)) begin
      house_d.alarm_count = house_q.alarm_count + 1'b1;
    end

    // Dose and schedule
    house_d.dose_sync = {house_q.dose_sync[1:0], pulse_toggle};
    if (day_tick) begin
      house_d.daily_dose = '0;
    end else if (dose_pulse) begin
      house_d.daily_dose = house_q.daily_dose + 1'b1;
    end
    house_d.dose_exceeded = (cfg_q.dose_limit != '0) && (house_q.daily_dose >= cfg_q.dose_limit);
    house_d.therapy_allowed = |(hour_select & cfg_q.schedule) && !house_q.dose_exceeded
        && (house_q.battery_state != BATTERY_EOL) && !house_q.temp_flag;

    // Battery
    if (half_in.battery_valid) begin
      delta = $signed({1'b0, half_in.battery, 4'b0000}) - $signed({1'b0, house_q.battery_filter});
      house_d.battery_filter = house_q.battery_filter + 14'(delta >>> FILTER_SHIFT);
    end
    if (half_in.battery_valid && (half_in.battery < house_q.battery_min))
      house_d.battery_min = half_in.battery;
    if (battery_target == house_q.battery_state) begin
      house_d.battery_debounce = '0;
    end else if (house_q.battery_debounce == '1) begin
      house_d.battery_debounce = '0;
      house_d.battery_state = battery_target;
    end else begin
      house_d.battery_debounce = house_q.battery_debounce + 1'b1;
    end

    // Temperature
    if (half_in.temperature > cfg_q.temp_warn) begin
      if (house_q.temp_count != '1) house_d.temp_count = house_q.temp_count + 1'b1;
    end else begin
      house_d.temp_count = '0;
    end
    house_d.temp_flag = (house_q.temp_count == '1) || (half_in.temperature > cfg_q.temp_shutdown);
    if (half_in.temperature > house_q.temp_max) house_d.temp_max = half_in.temperature;

    // Magnet switch
    if (half_in.magnet) begin
      if (house_q.magnet_debounce != '1) house_d.magnet_debounce = house_q.magnet_debounce + 1'b1;
    end else begin
      house_d.magnet_debounce = '0;
    end
    house_d.magnet_flag = (house_q.magnet_debounce == '1);

    // Sleep timer
    if (activity) begin
      house_d.sleep_timer = cfg_q.sleep_delay;
      house_d.sleep_state = SLEEP_AWAKE;
    end else if (house_q.sleep_timer != '0) begin
      house_d.sleep_timer = house_q.sleep_timer - 1'b1;
    end else begin
      case (house_q.sleep_state)
        SLEEP_AWAKE: begin
          house_d.sleep_timer = cfg_q.sleep_delay;
          house_d.sleep_state = SLEEP_DROWSY;
        end
        SLEEP_DROWSY: house_d.sleep_state = SLEEP_ASLEEP;
        SLEEP_ASLEEP: house_d.sleep_state = SLEEP_ASLEEP;
        default: house_d.sleep_state = SLEEP_AWAKE;
      endcase
    end

    house_d.event_sync = {house_q.event_sync[1:0], event_toggle};
  end

  // Hourly histogram, saturating
  always_comb begin
    bins_d = hour_bins;
    for (int h = 0; h < NUM_HOURS; h++) begin
      if (event_new && hour_select[h] && (hour_bins[h] != '1)) bins_d[h] = hour_bins[h] + 1'b1;
    end
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_hour_range :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) house_q.hour <= DAY_LAST_HOUR);
  a_second_range :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      house_q.hour_second <= HOUR_LAST_SECOND);
  a_subsecond_range :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      house_q.subsecond <= SUBSECOND_LAST);
`endif
`endif

endmodule
