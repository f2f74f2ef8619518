// Core configuration registers and the core end of the host register port.
// The host link in the half-rate domain flips a toggle after setting up an
// address and data word, and we synchronize the toggle and then take the word,
// which is stable by then. Writes are decoded by page and by a 6-to-64 word
// decoder. Reads return one of 16 status words and flip an acknowledge toggle.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_regs
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_exec_t                              exec_q,
    input logic        [NUM_STATUS-1:0][WORD_W-1:0] status,

    input lb_tb_core_port_t                      port_q,
    input lb_tb_cfg_system_t                     system_q,
    input lb_tb_cfg_match_t                      match_q,
    input lb_tb_cfg_channel_t [   NUM_SENSE-1:0] channel_q,
    input lb_tb_program_t     [NUM_PROGRAMS-1:0] program_q,

    output lb_tb_core_port_t                      port_d,
    output lb_tb_cfg_system_t                     system_d,
    output lb_tb_cfg_match_t                      match_d,
    output lb_tb_cfg_channel_t [   NUM_SENSE-1:0] channel_d,
    output lb_tb_program_t     [NUM_PROGRAMS-1:0] program_d,

    output logic                   wave_write,
    output logic [WAVE_ADDR_W-1:0] wave_addr,
    output logic [WAVE_DATA_W-1:0] wave_data,
    output logic [ NUM_STATUS-1:0] status_read
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NUM_WORDS = 64;
  localparam int unsigned MATCH_BASE = 20;
  localparam int unsigned THRESHOLD_BASE = 40;
  localparam int unsigned WEIGHT_BASE = 48;
  localparam int unsigned PROGRAM_BASE = 32;

  logic                 write_edge;
  logic                 read_edge;
  logic [NUM_WORDS-1:0] word_select;
  logic [NUM_WORDS-1:0] system_we;
  logic [NUM_WORDS-1:0] table_we;
  logic [   WORD_W-1:0] data;

  assign data = port_q.write_data;

  // Toggle synchronizers
  assign write_edge = port_q.write_sync[2] ^ port_q.write_sync[1];
  assign read_edge = port_q.read_sync[2] ^ port_q.read_sync[1];

  always_comb begin
    port_d = port_q;
    port_d.write_sync = {port_q.write_sync[1:0], exec_q.write_toggle};
    port_d.read_sync = {port_q.read_sync[1:0], exec_q.read_toggle};
    port_d.write_strobe = write_edge;
    if (write_edge) begin
      {port_d.write_page, port_d.write_word} = exec_q.write_addr;
      port_d.write_data = exec_q.write_data;
    end
    if (read_edge) begin
      port_d.read_data = status[exec_q.read_addr];
      port_d.read_ack  = !port_q.read_ack;
    end
  end

  assign status_read = read_edge ? (NUM_STATUS'(1) << exec_q.read_addr) : '0;

  // Word decoder
  assign word_select = NUM_WORDS'(port_q.write_strobe) << port_q.write_word;
  assign system_we = (port_q.write_page == PAGE_SYSTEM) ? word_select : '0;
  assign table_we = (port_q.write_page == PAGE_TABLES) ? word_select : '0;

  // Waveform table writes
  assign wave_write = port_q.write_strobe && (port_q.write_page == PAGE_WAVE);
  assign wave_addr = port_q.write_word[WAVE_ADDR_W-1:0];
  assign wave_data = data[WAVE_DATA_W-1:0];

  // System page
  always_comb begin
    system_d = system_q;
    if (system_we[0]) system_d.ctrl = data[$bits(lb_tb_ctrl_t)-1:0];
    if (system_we[1]) {system_d.amp_target, system_d.amp_step} = data;
    if (system_we[2]) system_d.ramp_interval = data[11:0];
    if (system_we[3]) system_d.train_length = data;
    if (system_we[4]) begin
      system_d.confirm_count = data[13:8];
      system_d.hysteresis = data[5:0];
    end
    if (system_we[5]) system_d.env_shift = data[ENV_SHIFT_W-1:0];
    if (system_we[6]) system_d.refractory[15:0] = data;
    if (system_we[7]) system_d.refractory[23:16] = data[7:0];
    if (system_we[8]) system_d.detect_window = data;
    if (system_we[9]) system_d.charge_limit = data;
    if (system_we[10]) system_d.watchdog_period[15:0] = data;
    if (system_we[11]) system_d.watchdog_period[23:16] = data[7:0];
    if (system_we[12]) begin
      system_d.decimation  = data[15:8];
      system_d.switch_addr = data[SWITCH_ADDR_W-1:0];
    end
    if (system_we[13]) system_d.blank_length = data[BLANK_W-1:0];
    if (system_we[14]) system_d.amp_limit = data[AMP_W-1:0];
    if (system_we[15]) system_d.lockout_length = data;
  end

  // Compare values and monitor limits
  always_comb begin
    logic [    NUM_AXES-1:0][SAMPLE_W-1:0] posture_limit;
    logic [NUM_POSTURES-1:0][         7:0] posture_gain;

    match_d = match_q;
    posture_limit = match_q.posture_limit;
    posture_gain = match_q.posture_gain;
    if (system_we[MATCH_BASE+0]) match_d.time_alarm[15:0] = data;
    if (system_we[MATCH_BASE+1]) match_d.time_alarm[31:16] = data;
    if (system_we[MATCH_BASE+2]) match_d.pattern[15:0] = data;
    if (system_we[MATCH_BASE+3]) match_d.pattern[31:16] = data;
    if (system_we[MATCH_BASE+4]) match_d.pattern_mask[15:0] = data;
    if (system_we[MATCH_BASE+5]) match_d.pattern_mask[31:16] = data;
    for (int a = 0; a < NUM_AXES; a++) begin
      if (system_we[MATCH_BASE+6+a]) posture_limit[a] = data[SAMPLE_W-1:0];
    end
    if (system_we[MATCH_BASE+9]) {posture_gain[1], posture_gain[0]} = data;
    if (system_we[MATCH_BASE+10]) {posture_gain[3], posture_gain[2]} = data;
    if (system_we[MATCH_BASE+11]) match_d.impedance_low = data[IMPEDANCE_W-1:0];
    if (system_we[MATCH_BASE+12]) match_d.impedance_high = data[IMPEDANCE_W-1:0];
    if (system_we[MATCH_BASE+13]) match_d.feature_threshold[15:0] = data;
    if (system_we[MATCH_BASE+14]) match_d.feature_threshold[22:16] = data[6:0];
    if (system_we[MATCH_BASE+15]) match_d.setpoint = data;
    if (system_we[MATCH_BASE+16]) {match_d.gain_p, match_d.gain_i} = data;
    if (system_we[MATCH_BASE+17]) begin
      match_d.clip_limit  = data[CLIP_W+7:8];
      match_d.stream_mask = data[NUM_SENSE-1:0];
    end
    match_d.posture_limit = posture_limit;
    match_d.posture_gain  = posture_gain;
  end

  // Channel thresholds, weights and filter coefficients
  for (genvar g = 0; g < NUM_SENSE; g++) begin : gen_channel
    lb_tb_cfg_channel_t next;

    always_comb begin
      logic [NUM_TAPS-1:0][COEFF_W-1:0] coeff;

      next  = channel_q[g];
      coeff = channel_q[g].coeff;
      if (system_we[THRESHOLD_BASE+g]) next.threshold = data;
      if (system_we[WEIGHT_BASE+g]) next.weight = data[WEIGHT_W-1:0];
      for (int t = 0; t < NUM_TAPS; t++) begin
        if (table_we[g*NUM_TAPS+t]) coeff[t] = data[COEFF_W-1:0];
      end
      next.coeff = coeff;
    end

    assign channel_d[g] = next;
  end

  // Stimulation program table
  for (genvar g = 0; g < NUM_PROGRAMS; g++) begin : gen_program
    localparam int unsigned BASE = PROGRAM_BASE + 4 * g;

    lb_tb_program_t next;

    always_comb begin
      next = program_q[g];
      if (table_we[BASE+0]) {next.amplitude, next.anode} = data;
      if (table_we[BASE+1]) begin
        next.cathode = data[15:8];
        next.interphase = data[5:0];
      end
      if (table_we[BASE+2]) next.pulse_width = data[PULSE_WIDTH_W-1:0];
      if (table_we[BASE+3]) next.period = data;
    end

    assign program_d[g] = next;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_strobe_single :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      port_q.write_strobe |=> !port_q.write_strobe);
  a_decode_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $onehot0(word_select));
`endif
`endif

endmodule
