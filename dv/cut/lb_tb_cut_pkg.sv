// Testbench CUT: sizes, register groups, scan chain plan and toggle counters
package lb_tb_cut_pkg;

  // Outputs
  localparam int unsigned STIM_W = 16;
  localparam int unsigned ELECTRODE_FIELD_W = 8;
  localparam int unsigned AMP_W = 8;

  // Sensing
  localparam int unsigned NUM_SENSE = 8;
  localparam int unsigned SENSE_IDX_W = 3;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned DIFF_W = 13;
  localparam int unsigned NUM_TAPS = 4;
  localparam int unsigned TAP_IDX_W = 2;
  localparam int unsigned COEFF_W = 10;
  localparam int unsigned PRODUCT_W = DIFF_W + COEFF_W;
  localparam int unsigned ACC_W = PRODUCT_W + 2;
  localparam int unsigned FIR_W = 24;
  localparam int unsigned RECT_W = 16;
  localparam int unsigned ENV_W = 20;
  localparam int unsigned ENV_SHIFT_W = 4;
  localparam int unsigned HYST_W = 6;
  localparam int unsigned LINE_W = 20;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned BLANK_W = 12;
  localparam int unsigned CLIP_W = 4;

  // Detection and closed loop
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned WEIGHTED_W = 20;
  localparam int unsigned FEATURE_W = 23;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned ERROR_W = 17;
  localparam int unsigned NUM_RECORD = 10;
  localparam int unsigned RECORD_IDX_W = 4;
  localparam int unsigned EVENT_CODE_W = 8;

  // Stimulation
  localparam int unsigned NUM_ELECTRODES = 8;
  localparam int unsigned NUM_PROGRAMS = 4;
  localparam int unsigned PROGRAM_IDX_W = 2;
  localparam int unsigned PULSE_WIDTH_W = 12;
  localparam int unsigned SWITCH_ADDR_W = 6;
  localparam int unsigned NUM_SWITCHES = 64;
  localparam int unsigned CHARGE_W = 24;
  localparam int unsigned FAULT_COUNT_W = 6;
  localparam int unsigned IMPEDANCE_W = 10;
  localparam int unsigned NUM_AXES = 3;
  localparam int unsigned NUM_POSTURES = 4;
  localparam int unsigned POSTURE_W = 2;

  // Waveform table (the X source)
  localparam int unsigned WAVE_DEPTH = 16;
  localparam int unsigned WAVE_ADDR_W = 4;
  localparam int unsigned WAVE_DATA_W = 8;

  // Host link and housekeeping
  localparam int unsigned WORD_W = 16;
  localparam int unsigned CORE_ADDR_W = 8;
  localparam int unsigned STATUS_IDX_W = 4;
  localparam int unsigned NUM_STATUS = 16;
  localparam int unsigned HALF_ADDR_W = 5;
  localparam int unsigned NUM_HALF_WORDS = 32;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned OPCODE_W = 8;
  localparam int unsigned KEY_W = 24;
  localparam int unsigned NUM_COMMANDS = 8;
  localparam int unsigned COMMAND_PTR_W = 4;
  localparam int unsigned NUM_EVENTS = 16;
  localparam int unsigned EVENT_PTR_W = 5;
  localparam int unsigned TX_W = 48;
  localparam int unsigned NUM_STREAM = 2;
  localparam int unsigned SUBSECOND_W = 29;
  localparam int unsigned HOUR_W = 5;
  localparam int unsigned NUM_HOURS = 24;
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned LEVEL_W = 10;

  // Link constants
  localparam logic [31:0] SYNC_WORD = 32'h1ACF_FC1D;
  localparam logic [23:0] DEVICE_ID = 24'h5AC3_71;
  localparam logic [SUBSECOND_W-1:0] SUBSECOND_LAST = 29'd299_999_999;
  localparam logic [11:0] HOUR_LAST_SECOND = 12'd3599;
  localparam logic [HOUR_W-1:0] DAY_LAST_HOUR = 5'd23;

  // Host opcodes
  localparam logic [OPCODE_W-1:0] OP_WRITE = 8'h01;
  localparam logic [OPCODE_W-1:0] OP_READ = 8'h02;
  localparam logic [OPCODE_W-1:0] OP_HALF_WRITE = 8'h03;
  localparam logic [OPCODE_W-1:0] OP_UNLOCK = 8'h04;
  localparam logic [OPCODE_W-1:0] OP_LOCK = 8'h05;

  // Event codes
  localparam logic [EVENT_CODE_W-1:0] EVENT_DETECT = 8'h10;
  localparam logic [EVENT_CODE_W-1:0] EVENT_PATTERN = 8'h20;
  localparam logic [EVENT_CODE_W-1:0] EVENT_ALARM = 8'h30;

  // Core write pages
  localparam logic [1:0] PAGE_SYSTEM = 2'd0;
  localparam logic [1:0] PAGE_TABLES = 2'd1;
  localparam logic [1:0] PAGE_WAVE = 2'd2;

  // States
  typedef enum logic [1:0] {
    MAC_IDLE = 2'd0,
    MAC_RUN  = 2'd1
  } lb_tb_mac_state_e;

  typedef enum logic [2:0] {
    DETECT_IDLE       = 3'd0,
    DETECT_ARMED      = 3'd1,
    DETECT_CONFIRM    = 3'd2,
    DETECT_TRIGGER    = 3'd3,
    DETECT_REFRACTORY = 3'd4
  } lb_tb_detect_state_e;

  typedef enum logic [2:0] {
    PULSE_IDLE       = 3'd0,
    PULSE_SETUP      = 3'd1,
    PULSE_CATHODIC   = 3'd2,
    PULSE_INTERPHASE = 3'd3,
    PULSE_ANODIC     = 3'd4,
    PULSE_RECOVERY   = 3'd5
  } lb_tb_pulse_state_e;

  typedef enum logic [1:0] {
    RAMP_IDLE = 2'd0,
    RAMP_UP   = 2'd1,
    RAMP_HOLD = 2'd2,
    RAMP_DOWN = 2'd3
  } lb_tb_ramp_state_e;

  typedef enum logic [1:0] {
    SAFE_OK      = 2'd0,
    SAFE_WARN    = 2'd1,
    SAFE_FAULT   = 2'd2,
    SAFE_LOCKOUT = 2'd3
  } lb_tb_safe_state_e;

  typedef enum logic [1:0] {
    IMP_IDLE    = 2'd0,
    IMP_SETTLE  = 2'd1,
    IMP_MEASURE = 2'd2
  } lb_tb_imp_state_e;

  typedef enum logic [2:0] {
    RX_HUNT    = 3'd0,
    RX_HEADER  = 3'd1,
    RX_PAYLOAD = 3'd2,
    RX_CRC     = 3'd3,
    RX_CHECK   = 3'd4
  } lb_tb_rx_state_e;

  typedef enum logic [1:0] {
    EXEC_IDLE   = 2'd0,
    EXEC_DECODE = 2'd1,
    EXEC_READ   = 2'd2
  } lb_tb_exec_state_e;

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,
    TX_DATA = 2'd1,
    TX_CRC  = 2'd2,
    TX_GAP  = 2'd3
  } lb_tb_tx_state_e;

  typedef enum logic [1:0] {
    BATTERY_OK       = 2'd0,
    BATTERY_LOW      = 2'd1,
    BATTERY_CRITICAL = 2'd2,
    BATTERY_EOL      = 2'd3
  } lb_tb_battery_state_e;

  typedef enum logic [1:0] {
    SLEEP_AWAKE  = 2'd0,
    SLEEP_DROWSY = 2'd1,
    SLEEP_ASLEEP = 2'd2
  } lb_tb_sleep_state_e;

  // Core input registers, sampled from the analog front end
  typedef struct packed {
    logic [NUM_SENSE-1:0][SAMPLE_W-1:0] adc_data;
    logic [NUM_SENSE-1:0]               adc_valid;
    logic [NUM_SENSE-1:0]               adc_overrange;
    logic [NUM_ELECTRODES-1:0]          compliance;
    logic [IMPEDANCE_W-1:0]             impedance;
    logic                               impedance_valid;
    logic [NUM_AXES-1:0][SAMPLE_W-1:0]  accel;
    logic                               accel_valid;
    logic [NUM_ELECTRODES-1:0]          lead_open;
    logic                               charger;
    logic [NUM_ELECTRODES-1:0][3:0]     lead_level;
  } lb_tb_core_in_t;

  // Half-domain input registers
  typedef struct packed {
    logic               rx_bit;
    logic               rx_valid;
    logic [LEVEL_W-1:0] battery;
    logic               battery_valid;
    logic [LEVEL_W-1:0] temperature;
    logic               magnet;
  } lb_tb_half_in_t;

  // Core register port: write and read requests from the host link
  typedef struct packed {
    logic [2:0]        write_sync;
    logic              write_strobe;
    logic [1:0]        write_page;
    logic [5:0]        write_word;
    logic [WORD_W-1:0] write_data;
    logic [2:0]        read_sync;
    logic              read_ack;
    logic [WORD_W-1:0] read_data;
  } lb_tb_core_port_t;

  typedef struct packed {
    logic       wave_enable;
    logic       stream_enable;
    logic       impedance_enable;
    logic       posture_enable;
    logic       alternate;
    logic       biphasic;
    logic       ramp_enable;
    logic       closed_loop;
    logic [3:0] program_enable;
    logic       stim_enable;
    logic       sense_enable;
  } lb_tb_ctrl_t;

  // Core configuration, page 0
  typedef struct packed {
    lb_tb_ctrl_t              ctrl;
    logic [AMP_W-1:0]         amp_target;
    logic [AMP_W-1:0]         amp_step;
    logic [11:0]              ramp_interval;
    logic [COUNT_W-1:0]       train_length;
    logic [HYST_W-1:0]        confirm_count;
    logic [HYST_W-1:0]        hysteresis;
    logic [ENV_SHIFT_W-1:0]   env_shift;
    logic [TIMER_W-1:0]       refractory;
    logic [COUNT_W-1:0]       detect_window;
    logic [COUNT_W-1:0]       charge_limit;
    logic [TIMER_W-1:0]       watchdog_period;
    logic [SWITCH_ADDR_W-1:0] switch_addr;
    logic [7:0]               decimation;
    logic [BLANK_W-1:0]       blank_length;
    logic [AMP_W-1:0]         amp_limit;
    logic [COUNT_W-1:0]       lockout_length;
  } lb_tb_cfg_system_t;

  // Core configuration, page 0 compare values and monitor limits
  typedef struct packed {
    logic [TIME_W-1:0]                 time_alarm;
    logic [31:0]                       pattern;
    logic [31:0]                       pattern_mask;
    logic [NUM_AXES-1:0][SAMPLE_W-1:0] posture_limit;
    logic [NUM_POSTURES-1:0][7:0]      posture_gain;
    logic [IMPEDANCE_W-1:0]            impedance_low;
    logic [IMPEDANCE_W-1:0]            impedance_high;
    logic [FEATURE_W-1:0]              feature_threshold;
    logic [COUNT_W-1:0]                setpoint;
    logic [7:0]                        gain_p;
    logic [7:0]                        gain_i;
    logic [CLIP_W-1:0]                 clip_limit;
    logic [NUM_SENSE-1:0]              stream_mask;
  } lb_tb_cfg_match_t;

  // Core configuration, one per sensing channel
  typedef struct packed {
    logic [THRESH_W-1:0]              threshold;
    logic [WEIGHT_W-1:0]              weight;
    logic [NUM_TAPS-1:0][COEFF_W-1:0] coeff;
  } lb_tb_cfg_channel_t;

  // Stimulation program table entry
  typedef struct packed {
    logic [AMP_W-1:0]          amplitude;
    logic [NUM_ELECTRODES-1:0] anode;
    logic [NUM_ELECTRODES-1:0] cathode;
    logic [5:0]                interphase;
    logic [PULSE_WIDTH_W-1:0]  pulse_width;
    logic [COUNT_W-1:0]        period;
  } lb_tb_program_t;

  // Sensing channel
  typedef struct packed {
    logic [SAMPLE_W-1:0] sample;
    logic [SAMPLE_W-1:0]             previous;
    logic [DIFF_W-1:0]               diff;
    logic [NUM_TAPS-2:0][DIFF_W-1:0] taps;
    logic                            pending;
    logic [FIR_W-1:0]                fir;
    logic [RECT_W-1:0]               rect;
    logic [ENV_W-1:0]                envelope;
    logic                            above;
    logic [HYST_W-1:0]               hyst_count;
    logic                            detect;
    logic [LINE_W-1:0]               line_length;
    logic [SAMPLE_W-1:0]             peak;
    logic                            zc_sign;
    logic [7:0]                      zc_count;
  } lb_tb_sense_channel_t;

  // Shared multiply-accumulate unit of the FIR filters
  typedef struct packed {
    lb_tb_mac_state_e                  state;
    logic [SENSE_IDX_W-1:0]            channel;
    logic [TAP_IDX_W-1:0]              tap;
    logic [DIFF_W-1:0]                 op_sample;
    logic [COEFF_W-1:0]                op_coeff;
    logic                              op_valid;
    logic                              op_first;
    logic                              op_last;
    logic [SENSE_IDX_W-1:0]            op_channel;
    logic [PRODUCT_W-1:0]              product;
    logic                              prod_valid;
    logic                              prod_first;
    logic                              prod_last;
    logic [SENSE_IDX_W-1:0]            prod_channel;
    logic [ACC_W-1:0]                  acc;
    logic [COUNT_W-1:0]                window_count;
    logic                              window_end;
    logic [NUM_SENSE-1:0][BLANK_W-1:0] blank_count;
    logic [NUM_SENSE-1:0][CLIP_W-1:0]  clip_count;
    logic [NUM_SENSE-1:0]              clipped;
  } lb_tb_mac_t;

  // Weighted channel envelopes and the first adder stage
  typedef struct packed {
    logic [NUM_SENSE-1:0][WEIGHTED_W-1:0] weighted;
    logic [NUM_SENSE/2-1:0][WEIGHTED_W:0] sum4;
    logic [1:0]                           valid;
  } lb_tb_product_t;

  // Feature, PI control and the detection state machine
  typedef struct packed {
    logic [NUM_SENSE/4-1:0][WEIGHTED_W+1:0] sum2;
    logic                                   sum2_valid;
    logic [FEATURE_W-1:0]                   feature;
    logic                                   feature_valid;
    logic [ERROR_W-1:0]                     error;
    logic [TIMER_W-1:0]                     integral;
    logic [TIMER_W-1:0]                     control;
    logic [AMP_W-1:0]                       amp_request;
    logic [31:0]                            history;
    logic                                   pattern_hit;
    logic                                   alarm_hit;
    lb_tb_detect_state_e                    state;
    logic [HYST_W-1:0]                      confirm;
    logic [COUNT_W-1:0]                     window_timer;
    logic [TIMER_W-1:0]                     refractory_timer;
    logic [COUNT_W-1:0]                     event_count;
  } lb_tb_detect_t;

  // Timestamps, the event record and the detection snapshot
  typedef struct packed {
    logic [7:0]                        prescale;
    logic [TIME_W-1:0]                 timestamp;
    logic [TIME_W-1:0]                 last_event;
    logic [EVENT_CODE_W-1:0]           event_code;
    logic [NUM_SENSE-1:0]              event_channels;
    logic                              event_toggle;
    logic                              trigger;
    logic [FEATURE_W-1:0]              feature_peak;
    logic [NUM_SENSE-1:0][COUNT_W-1:0] snapshot;
    logic [SENSE_IDX_W-1:0]            snapshot_ptr;
    logic [7:0]                        snapshot_count;
  } lb_tb_event_log_t;

  // Loop recorder of recent feature values
  typedef struct packed {
    logic [NUM_RECORD-1:0][FEATURE_W-1:0] entry;
    logic [RECORD_IDX_W-1:0]              write_ptr;
    logic [RECORD_IDX_W-1:0]              read_ptr;
    logic                                 freeze;
    logic [2:0]                           post_count;
  } lb_tb_recorder_t;

  // Per-program stimulation timers
  typedef struct packed {
    logic [COUNT_W-1:0] period_count;
    logic               request;
    logic [COUNT_W-1:0] pulse_count;
  } lb_tb_stim_program_t;

  // Pulse sequencer, ramp and switch matrix
  typedef struct packed {
    lb_tb_pulse_state_e        state;
    logic [PROGRAM_IDX_W-1:0]  active_program;
    logic [COUNT_W-1:0]        phase_count;
    logic [AMP_W-1:0]          amplitude;
    logic [NUM_ELECTRODES-1:0] anode;
    logic [NUM_ELECTRODES-1:0] cathode;
    logic [PROGRAM_IDX_W-1:0]  last_program;
    logic [3:0]                tick_prescale;
    logic [7:0]                period_prescale;
    lb_tb_ramp_state_e         ramp_state;
    logic [AMP_W-1:0]          ramp_amp;
    logic [11:0]               ramp_timer;
    logic [NUM_SWITCHES-1:0]   switch_enable;
    logic [COUNT_W-1:0]        burst_count;
    logic [TIMER_W-1:0]        pulse_total;
    logic                      pulse_toggle;
    logic [1:0]                allow_sync;
    logic [1:0]                magnet_sync;
  } lb_tb_stim_t;

  // Delivered pulses per program
  typedef struct packed {logic [NUM_PROGRAMS-1:0][9:0] delivered;} lb_tb_stim_log_t;

  // Per-electrode charge balance and monitors
  typedef struct packed {
    logic [CHARGE_W-1:0]      charge;
    logic                     over_limit;
    logic [FAULT_COUNT_W-1:0] fault_count;
    logic [FAULT_COUNT_W-1:0] compliance_count;
    logic [IMPEDANCE_W-1:0]   impedance;
    logic                     impedance_fault;
  } lb_tb_electrode_t;

  // Watchdog, fault state machine and impedance scan
  typedef struct packed {
    logic [TIMER_W-1:0]      watchdog_count;
    logic                    watchdog_expired;
    lb_tb_safe_state_e       state;
    logic [EVENT_CODE_W-1:0] fault_code;
    logic [COUNT_W-1:0]      lockout_timer;
    lb_tb_imp_state_e        imp_state;
    logic [SENSE_IDX_W-1:0]  imp_index;
    logic [11:0]             imp_settle;
    logic [COUNT_W-1:0]      fault_total;
  } lb_tb_safety_t;

  // Posture classifier
  typedef struct packed {
    logic [NUM_AXES-1:0][COUNT_W-1:0]  lowpass;
    logic [NUM_AXES-1:0][SAMPLE_W-1:0] swing;
    logic [POSTURE_W-1:0]              posture;
    logic [7:0]                        change_count;
    logic [TIMER_W-1:0]                dwell;
    logic [TIMER_W-1:0]                activity;
    logic [COUNT_W-1:0]                activity_window;
    logic [AMP_W-1:0]                  scaled_amp;
  } lb_tb_posture_t;

  // Decimated sample stream, core side
  typedef struct packed {
    logic [7:0]                         decim_count;
    logic [NUM_SENSE-1:0][COUNT_W-1:0]  acc;
    logic [NUM_SENSE-1:0][SAMPLE_W-1:0] snapshot;
    logic                               snap_toggle;
    logic [COUNT_W-1:0]                 frame_count;
  } lb_tb_stream_t;

  // Waveform table read and scaling
  typedef struct packed {
    logic [WAVE_ADDR_W-1:0]         index;
    logic                           table_valid;
    logic                           sample_valid;
    logic [WAVE_DATA_W-1:0] sample;
    logic [WORD_W-1:0]              scaled;
  } lb_tb_wave_read_t;

  // Amplitude code and the stimulation output register
  typedef struct packed {
    logic [AMP_W-1:0]  code;
    logic [STIM_W-1:0] stim_out;
  } lb_tb_wave_out_t;

  // Link receiver
  typedef struct packed {
    lb_tb_rx_state_e    state;
    logic [31:0]        shift;
    logic               sync_hit;
    logic [5:0]         bit_count;
    logic [31:0]        header;
    logic [31:0]        payload;
    logic [CRC_W-1:0]   crc;
    logic [CRC_W-1:0]   crc_rx;
    logic [COUNT_W-1:0] crc_errors;
    logic [COUNT_W-1:0] id_errors;
    logic [COUNT_W-1:0] frames_ok;
    logic [COUNT_W-1:0] drops;
    logic [COUNT_W-1:0] silence;
    logic               link_active;
    logic [6:0]         quality;
  } lb_tb_rx_t;

  // Queued host command
  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [KEY_W-1:0]    payload;
  } lb_tb_command_t;

  // Command executor and the half side of the core register port
  typedef struct packed {
    lb_tb_exec_state_e        state;
    logic [COMMAND_PTR_W-1:0] write_ptr;
    logic [COMMAND_PTR_W-1:0] read_ptr;
    lb_tb_command_t           current;
    logic                     unlocked;
    logic [COUNT_W-1:0]       key_failures;
    logic                     write_toggle;
    logic [CORE_ADDR_W-1:0]   write_addr;
    logic [WORD_W-1:0]        write_data;
    logic                     read_toggle;
    logic [STATUS_IDX_W-1:0]  read_addr;
    logic [2:0]               ack_sync;
    logic [WORD_W-1:0]        reply;
    logic                     reply_valid;
    logic [COUNT_W-1:0]       command_count;
    logic [7:0]               read_timer;
    logic [6:0]               read_timeouts;
  } lb_tb_exec_t;

  // Half-domain configuration
  typedef struct packed {
    logic [KEY_W-1:0]     session_key;
    logic [TIME_W-1:0]    rtc_alarm;
    logic [NUM_SLOTS-1:0] schedule;
    logic [TIMER_W-1:0]   dose_limit;
    logic [LEVEL_W-1:0]   battery_low;
    logic [LEVEL_W-1:0]   battery_critical;
    logic [LEVEL_W-1:0]   battery_eol;
    logic [LEVEL_W-1:0]   temp_warn;
    logic [LEVEL_W-1:0]   temp_shutdown;
    logic [TIMER_W-1:0]   beacon_period;
    logic [7:0]           telemetry_ctrl;
    logic [TIMER_W-1:0]   sleep_delay;
    logic [COUNT_W-1:0]   link_timeout;
  } lb_tb_cfg_half_t;

  // Telemetry event queue control
  typedef struct packed {
    logic [2:0]             event_sync;
    logic [EVENT_PTR_W-1:0] write_ptr;
    logic [EVENT_PTR_W-1:0] read_ptr;
    logic [7:0]             overflow;
    logic [TIME_W-1:0]      overflow_stamp;
  } lb_tb_event_queue_t;

  // Telemetry transmitter
  typedef struct packed {
    lb_tb_tx_state_e    state;
    logic [TX_W-1:0]    shift;
    logic [5:0]         bit_count;
    logic [CRC_W-1:0]   crc;
    logic [COUNT_W-1:0] packet_count;
    logic [TIMER_W-1:0] beacon_timer;
    logic               beacon;
    logic [1:0]         source;
    logic               tx_bit;
  } lb_tb_tx_t;

  // Decimated sample stream, half side
  typedef struct packed {
    logic [2:0]                                         snap_sync;
    logic [NUM_STREAM-1:0][NUM_SENSE-1:0][SAMPLE_W-1:0] buffer;
    logic [NUM_STREAM-1:0]                              valid;
    logic                                               write_sel;
    logic                                               read_sel;
    logic [1:0]                                         word_sel;
    logic [COUNT_W-1:0]                                 frame_seq;
    logic [7:0]                                         overruns;
    logic [COUNT_W-1:0]                                 age;
  } lb_tb_stream_half_t;

  // Real-time clock, battery, temperature, magnet, schedule and dose
  typedef struct packed {
    logic [SUBSECOND_W-1:0] subsecond;
    logic [TIME_W-1:0]      seconds;
    logic                   alarm_flag;
    logic [11:0]            hour_second;
    logic [HOUR_W-1:0]      hour;
    logic [TIMER_W-1:0]     sleep_timer;
    lb_tb_sleep_state_e     sleep_state;
    logic [13:0]            battery_filter;
    lb_tb_battery_state_e   battery_state;
    logic [7:0]             battery_debounce;
    logic [7:0]             temp_count;
    logic                   temp_flag;
    logic [COUNT_W-1:0]     magnet_debounce;
    logic                   magnet_flag;
    logic                   therapy_allowed;
    logic [2:0]             dose_sync;
    logic [TIMER_W-1:0]     daily_dose;
    logic                   dose_exceeded;
    logic [2:0]             event_sync;
    logic [19:0]            uptime_hours;
    logic [7:0]             alarm_count;
    logic [LEVEL_W-1:0]     battery_min;
    logic [LEVEL_W-1:0]     temp_max;
  } lb_tb_house_t;

  // Telemetry event entry
  typedef struct packed {
    logic [EVENT_CODE_W-1:0] code;
    logic [TIME_W-1:0]       stamp;
  } lb_tb_event_t;

  // Detection histogram, one bin per hour
  typedef logic [NUM_HOURS-1:0][BIN_W-1:0] lb_tb_bins_t;

  // Scan chain plan. The plan package lists the state bit of every cell, with the core
  // chains first. State bits number the register groups in the order of lb_tb_cut.
  // The chain facts are exported for the testbenches
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NUM_CORE_CHAINS = lb_tb_cut_plan_pkg::NUM_CORE_CHAINS;
  localparam logic [lb_pkg::NUM_CHAINS-1:0] CHAIN_DOMAIN = lb_tb_cut_plan_pkg::CHAIN_DOMAIN;
  localparam logic [lb_pkg::NUM_CHAINS-1:0] X_SOURCE_CHAINS = lb_tb_cut_plan_pkg::X_SOURCE_CHAINS;

  // Core register groups, the bottom of the state vector
  localparam int unsigned NUM_CORE_CELLS =
      $bits(lb_tb_cfg_system_t) + $bits(lb_tb_core_port_t) + $bits(lb_tb_cfg_match_t) +
      NUM_SENSE * ($bits(lb_tb_sense_channel_t) + $bits(lb_tb_cfg_channel_t)) +
      $bits(lb_tb_mac_t) + $bits(lb_tb_product_t) + $bits(lb_tb_detect_t) +
      $bits(lb_tb_event_log_t) + $bits(lb_tb_recorder_t) +
      NUM_PROGRAMS * ($bits(lb_tb_stim_program_t) + $bits(lb_tb_program_t)) +
      $bits(lb_tb_stim_t) + $bits(lb_tb_stim_log_t) + NUM_ELECTRODES * $bits(lb_tb_electrode_t) +
      $bits(lb_tb_posture_t) + $bits(lb_tb_safety_t) + $bits(lb_tb_stream_t) +
      $bits(lb_tb_wave_read_t) + $bits(lb_tb_wave_out_t) + $bits(lb_tb_core_in_t);

  // The plan is flat, because Icarus has no packed array parameters. A run places
  // consecutive state bits on consecutive cells of one chain.
  localparam int unsigned RUN_W = lb_tb_cut_plan_pkg::RUN_W;

  function automatic int unsigned chain_length(int unsigned chain);
    if (chain >= lb_pkg::NUM_CHAINS) return 0;
    return int'(lb_tb_cut_plan_pkg::CHAIN_LENGTHS[chain*lb_pkg::LEN_W+:lb_pkg::LEN_W]);
  endfunction

  function automatic int unsigned chain_num_runs(int unsigned chain);
    return int'(lb_tb_cut_plan_pkg::CHAIN_NUM_RUNS[chain*lb_pkg::LEN_W+:lb_pkg::LEN_W]);
  endfunction

  // Run fields: first cell, first state bit, length. Each function reads one field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned run_cell(logic [RUN_W-1:0] run);
    return int'(run[RUN_W-1-:8]);
  endfunction

  function automatic int unsigned run_state(logic [RUN_W-1:0] run);
    return int'(run[lb_pkg::LEN_W+:13]);
  endfunction

  function automatic int unsigned run_length(logic [RUN_W-1:0] run);
    return int'(run[lb_pkg::LEN_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // State bit of one cell, by a search of its chain's runs
  function automatic int unsigned plan_cell(int unsigned chain, int unsigned index);
    logic [lb_tb_cut_plan_pkg::CHAIN_RUNS_W-1:0] runs;
    logic [RUN_W-1:0] run;
    int unsigned state_bit;
    runs = lb_tb_cut_plan_pkg::chain_runs(chain);
    state_bit = 0;
    for (int unsigned r = 0; r < chain_num_runs(chain); r++) begin
      run = runs[r*RUN_W+:RUN_W];
      if (index >= run_cell(run)) begin
        state_bit = run_state(run) + index - run_cell(run);
      end
    end
    return state_bit;
  endfunction

  function automatic int unsigned cell_total();
    int unsigned total = 0;
    for (int unsigned c = 0; c < lb_pkg::NUM_CHAINS; c++) total += chain_length(c);
    return total;
  endfunction

  localparam int unsigned NUM_CELLS = cell_total();

  // Icarus has no array parameters, so the array form is left to the other simulators
`ifndef __ICARUS__
  localparam int unsigned CHAIN_LENGTH[lb_pkg::NUM_CHAINS] = '{
      chain_length(0),
      chain_length(1),
      chain_length(2),
      chain_length(3),
      chain_length(4),
      chain_length(5),
      chain_length(6),
      chain_length(7),
      chain_length(8),
      chain_length(9),
      chain_length(10),
      chain_length(11),
      chain_length(12),
      chain_length(13),
      chain_length(14),
      chain_length(15),
      chain_length(16),
      chain_length(17),
      chain_length(18),
      chain_length(19),
      chain_length(20),
      chain_length(21),
      chain_length(22),
      chain_length(23),
      chain_length(24),
      chain_length(25),
      chain_length(26),
      chain_length(27),
      chain_length(28),
      chain_length(29),
      chain_length(30),
      chain_length(31)
  };
`endif

  /* verilator lint_on UNUSEDPARAM */

  // Reset values of the system configuration, the only non-zero register reset
  function automatic lb_tb_cfg_system_t system_reset();
    lb_tb_cfg_system_t value;
    value = '0;
    value.amp_step = 8'd4;
    value.ramp_interval = 12'd1023;
    value.confirm_count = 6'd3;
    value.hysteresis = 6'd8;
    value.env_shift = 4'd6;
    value.refractory = 24'd600_000;
    value.detect_window = 16'd4095;
    value.charge_limit = 16'h0400;
    value.blank_length = 12'd600;
    value.amp_limit = 8'd200;
    value.lockout_length = 16'hFFFF;
    return value;
  endfunction

  // The system configuration is at the bottom of the state vector
  function automatic logic [lb_pkg::MAX_CHAIN_LEN-1:0] chain_reset(int unsigned chain);
    logic [lb_tb_cut_plan_pkg::CHAIN_RUNS_W-1:0] runs;
    logic [RUN_W-1:0] run;
    lb_tb_cfg_system_t system;
    logic [lb_pkg::MAX_CHAIN_LEN-1:0] value;
    int unsigned state_bit;
    runs = lb_tb_cut_plan_pkg::chain_runs(chain);
    system = system_reset();
    value = '0;
    for (int unsigned r = 0; r < chain_num_runs(chain); r++) begin
      run = runs[r*RUN_W+:RUN_W];
      state_bit = run_state(run);
      for (int unsigned i = 0; i < run_length(run); i++) begin
        if (state_bit + i < $bits(system)) begin
          value[run_cell(run)+i] = system[state_bit+i];
        end
      end
    end
    return value;
  endfunction

`ifndef SYNTHESIS
  // Flop toggles, updated at the falling edge of clk after every CUT clock edge
  longint toggle_count;
  longint core_toggle_count;
  longint half_toggle_count;
  longint core_edge_count;
  longint half_edge_count;

  // Instantiated scan cells
  int unsigned cell_census;
`endif

endpackage
