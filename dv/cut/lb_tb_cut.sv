// Testbench CUT: the controller of a closed-loop neurostimulator, built from
// lb_tb_scan_ff cells in 32 scan chains. The flops sit in one lb_tb_scan_chain
// per chain, and the block modules are next-state functions of packed register
// groups. The groups form one state vector, and the generated plan in
// lb_tb_cut_plan_pkg places every state bit on a chain, the core chains first.
// The scan-output gate holds every logic input at zero.
// The request struct carries the asynchronous reset next to synchronous controls
/* verilator lint_off SYNCASYNCNET */
module lb_tb_cut
  import lb_pkg::*;
(
    input  logic                      clk,
    input  logic                      clk_half,
    input  cut_req_t                  cut_req,
    output logic     [NUM_CHAINS-1:0] cut_so,
    output logic     [          15:0] stim
);

  import lb_tb_cut_pkg::*;

  // Clocks
  logic                                                         core_clk;
  logic                                                         half_clk;

  // Register groups as one state vector, indexed by the plan
  logic                 [     NUM_CELLS-1:0]                    state_q;
  logic                 [     NUM_CELLS-1:0]                    state_d;

  // Cells, as a chain by cell array (unused cells tied to zero)
  logic                 [    NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] cell_d;
  logic                 [    NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] cell_q;
  logic                 [    NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] func_q;

  // Core register groups
  lb_tb_core_in_t                                               core_in_q;
  lb_tb_core_port_t                                             port_q;
  lb_tb_core_port_t                                             port_d;
  lb_tb_cfg_system_t                                            system_q;
  lb_tb_cfg_system_t                                            system_d;
  lb_tb_cfg_match_t                                             match_q;
  lb_tb_cfg_match_t                                             match_d;
  lb_tb_cfg_channel_t   [     NUM_SENSE-1:0]                    channel_cfg_q;
  lb_tb_cfg_channel_t   [     NUM_SENSE-1:0]                    channel_cfg_d;
  lb_tb_program_t       [  NUM_PROGRAMS-1:0]                    program_q;
  lb_tb_program_t       [  NUM_PROGRAMS-1:0]                    program_d;
  lb_tb_sense_channel_t [     NUM_SENSE-1:0]                    sense_q;
  lb_tb_sense_channel_t [     NUM_SENSE-1:0]                    sense_d;
  lb_tb_mac_t                                                   mac_q;
  lb_tb_mac_t                                                   mac_d;
  lb_tb_product_t                                               product_q;
  lb_tb_product_t                                               product_d;
  lb_tb_detect_t                                                detect_q;
  lb_tb_detect_t                                                detect_d;
  lb_tb_event_log_t                                             log_q;
  lb_tb_event_log_t                                             log_d;
  lb_tb_recorder_t                                              recorder_q;
  lb_tb_recorder_t                                              recorder_d;
  lb_tb_stim_program_t  [  NUM_PROGRAMS-1:0]                    timer_q;
  lb_tb_stim_program_t  [  NUM_PROGRAMS-1:0]                    timer_d;
  lb_tb_stim_t                                                  stim_q;
  lb_tb_stim_t                                                  stim_d;
  lb_tb_stim_log_t                                              stim_log_q;
  lb_tb_stim_log_t                                              stim_log_d;
  lb_tb_electrode_t     [NUM_ELECTRODES-1:0]                    electrode_q;
  lb_tb_electrode_t     [NUM_ELECTRODES-1:0]                    electrode_d;
  lb_tb_safety_t                                                safety_q;
  lb_tb_safety_t                                                safety_d;
  lb_tb_posture_t                                               posture_q;
  lb_tb_posture_t                                               posture_d;
  lb_tb_stream_t                                                stream_q;
  lb_tb_stream_t                                                stream_d;
  lb_tb_wave_read_t                                             wave_read_q;
  lb_tb_wave_read_t                                             wave_read_d;
  lb_tb_wave_out_t                                              wave_out_q;
  lb_tb_wave_out_t                                              wave_out_d;

  // Half-domain register groups
  lb_tb_half_in_t                                               half_in_q;
  lb_tb_rx_t                                                    rx_q;
  lb_tb_rx_t                                                    rx_d;
  lb_tb_command_t       [  NUM_COMMANDS-1:0]                    command_q;
  lb_tb_command_t       [  NUM_COMMANDS-1:0]                    command_d;
  lb_tb_exec_t                                                  exec_q;
  lb_tb_exec_t                                                  exec_d;
  lb_tb_cfg_half_t                                              cfg_half_q;
  lb_tb_cfg_half_t                                              cfg_half_d;
  lb_tb_event_queue_t                                           queue_q;
  lb_tb_event_queue_t                                           queue_d;
  lb_tb_event_t         [    NUM_EVENTS-1:0]                    event_q;
  lb_tb_event_t         [    NUM_EVENTS-1:0]                    event_d;
  lb_tb_tx_t                                                    tx_q;
  lb_tb_tx_t                                                    tx_d;
  lb_tb_stream_half_t                                           stream_half_q;
  lb_tb_stream_half_t                                           stream_half_d;
  lb_tb_house_t                                                 house_q;
  lb_tb_house_t                                                 house_d;
  lb_tb_bins_t                                                  bins_q;
  lb_tb_bins_t                                                  bins_d;

  // Block connections
  logic                 [    NUM_STATUS-1:0][       WORD_W-1:0] status;
  // Only the pointer words act on a read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [    NUM_STATUS-1:0]                    status_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                         wave_write;
  logic                 [   WAVE_ADDR_W-1:0]                    wave_addr;
  logic                 [   WAVE_DATA_W-1:0]                    wave_data;
  logic                                                         lockout;
  logic                                                         phase_tick;
  logic                                                         reply_taken;
  logic                 [    NUM_RECORD-1:0][    FEATURE_W-1:0] record_entry;
  logic                 [  RECORD_IDX_W-1:0]                    record_ptr;
  // Only the top of the feature is read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [     FEATURE_W-1:0]                    record_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [     NUM_SENSE-1:0][      COUNT_W-1:0] snapshot;
  logic                 [     NUM_SENSE-1:0][       WORD_W-1:0] sense_line;

  // Block assertions hold only for state that has come out of a CUT reset, so
  // they stay off from the start of test mode until the next reset
  logic                                                         checks_off;

`ifndef SYNTHESIS
  logic scan_state;

  always_ff @(posedge clk or negedge cut_req.rst_n) begin
    if (!cut_req.rst_n) begin
      scan_state <= 1'b0;
    end else if (cut_req.test_mode) begin
      scan_state <= 1'b1;
    end
  end

  assign checks_off = cut_req.test_mode || scan_state;
`else
  assign checks_off = cut_req.test_mode;
`endif

  // Clock gates, open outside test mode
  lb_tb_clk_gate u_core_gate (
      .clk      (clk),
      .enable   (cut_req.test_mode ? cut_req.clk_en_core : 1'b1),
      .gated_clk(core_clk)
  );

  lb_tb_clk_gate u_half_gate (
      .clk      (clk_half),
      .enable   (cut_req.test_mode ? cut_req.clk_en_half : 1'b1),
      .gated_clk(half_clk)
  );

  // Scan chains
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : gen_chain
    localparam int unsigned LENGTH = chain_length(c);
    localparam logic [MAX_CHAIN_LEN-1:0] RESET_VALUE = chain_reset(c);

    logic chain_clk;

    if (CHAIN_DOMAIN[c]) begin : gen_half
      assign chain_clk = half_clk;
    end else begin : gen_core
      assign chain_clk = core_clk;
    end

    lb_tb_scan_chain #(
        .LENGTH     (LENGTH),
        .RESET_VALUE(RESET_VALUE[LENGTH-1:0])
    ) u_chain (
        .clk    (chain_clk),
        .rst_n  (cut_req.rst_n),
        .se     (cut_req.se),
        .so_gate(cut_req.so_gate),
        .si     (cut_req.si[c]),
        .d      (cell_d[c][LENGTH-1:0]),
        .q      (cell_q[c][LENGTH-1:0]),
        .func_q (func_q[c][LENGTH-1:0]),
        .so     (cut_so[c])
    );

    localparam logic [lb_tb_cut_plan_pkg::CHAIN_RUNS_W-1:0] RUNS = lb_tb_cut_plan_pkg::chain_runs(c);

    for (genvar r = 0; r < chain_num_runs(c); r++) begin : gen_run
      localparam logic [RUN_W-1:0] RUN = RUNS[r*RUN_W+:RUN_W];
      localparam int unsigned FIRST = run_cell(RUN);
      localparam int unsigned STATE_BIT = run_state(RUN);
      localparam int unsigned RUN_LENGTH = run_length(RUN);

      assign state_q[STATE_BIT+:RUN_LENGTH] = func_q[c][FIRST+:RUN_LENGTH];
      assign cell_d[c][FIRST+:RUN_LENGTH] = state_d[STATE_BIT+:RUN_LENGTH];
    end

    if (LENGTH < MAX_CHAIN_LEN) begin : gen_unused
      assign cell_q[c][MAX_CHAIN_LEN-1:LENGTH] = '0;
      assign func_q[c][MAX_CHAIN_LEN-1:LENGTH] = '0;
      assign cell_d[c][MAX_CHAIN_LEN-1:LENGTH] = '0;
    end
  end

  // State vector, the top bit first. The input registers hold their scanned value.
  assign {
    bins_q, house_q, stream_half_q, queue_q, event_q, cfg_half_q, tx_q, exec_q, command_q,
    rx_q, half_in_q, program_q, wave_out_q, wave_read_q, core_in_q, stream_q, posture_q,
    safety_q, electrode_q, timer_q[3], timer_q[2], stim_log_q, timer_q[1], timer_q[0], stim_q,
    recorder_q, log_q, detect_q, product_q, mac_q,
    sense_q[7], channel_cfg_q[7], sense_q[6], channel_cfg_q[6],
    sense_q[5], channel_cfg_q[5], sense_q[4], channel_cfg_q[4],
    sense_q[3], channel_cfg_q[3], sense_q[2], channel_cfg_q[2],
    sense_q[1], channel_cfg_q[1], sense_q[0], channel_cfg_q[0],
    match_q, port_q, system_q
  } = state_q;

  assign state_d = {
    bins_d, house_d, stream_half_d, queue_d, event_d, cfg_half_d, tx_d, exec_d, command_d,
    rx_d, half_in_q, program_d, wave_out_d, wave_read_d, core_in_q, stream_d, posture_d,
    safety_d, electrode_d, timer_d[3], timer_d[2], stim_log_d, timer_d[1], timer_d[0], stim_d,
    recorder_d, log_d, detect_d, product_d, mac_d,
    sense_d[7], channel_cfg_d[7], sense_d[6], channel_cfg_d[6],
    sense_d[5], channel_cfg_d[5], sense_d[4], channel_cfg_d[4],
    sense_d[3], channel_cfg_d[3], sense_d[2], channel_cfg_d[2],
    sense_d[1], channel_cfg_d[1], sense_d[0], channel_cfg_d[0],
    match_d, port_d, system_d
  };

  // Status words read by the host link
  assign record_entry = recorder_q.entry;
  assign record_ptr = recorder_q.read_ptr;
  assign record_word = record_entry[record_ptr];
  assign snapshot = log_q.snapshot;

  always_comb begin
    status[0] = detect_q.event_count;
    status[1] = stim_q.pulse_total[15:0];
    status[2] = {safety_q.fault_code, stim_q.pulse_total[23:16]};
    status[3] = detect_q.feature[FEATURE_W-1:FEATURE_W-WORD_W];
    for (int k = 0; k < NUM_SENSE; k++) begin
      status[4+k] = sense_line[k];
    end
    status[12] = {6'b000000, posture_q.posture, posture_q.change_count};
    status[13] = safety_q.lockout_timer;
    status[14] = snapshot[log_q.snapshot_ptr];
    // An out-of-range pointer after a scan load must not read X
    status[15] = (record_ptr < RECORD_IDX_W'(NUM_RECORD)) ? record_word[FEATURE_W-1-:WORD_W] : '0;
  end

  for (genvar k = 0; k < NUM_SENSE; k++) begin : gen_status
    assign sense_line[k] = sense_q[k].line_length[LINE_W-1:LINE_W-WORD_W];
  end

  // Core domain
  lb_tb_cut_regs u_regs (
      .clk        (core_clk),
      .rst_n      (cut_req.rst_n),
      .checks_off (checks_off),
      .exec_q     (exec_q),
      .status     (status),
      .port_q     (port_q),
      .system_q   (system_q),
      .match_q    (match_q),
      .channel_q  (channel_cfg_q),
      .program_q  (program_q),
      .port_d     (port_d),
      .system_d   (system_d),
      .match_d    (match_d),
      .channel_d  (channel_cfg_d),
      .program_d  (program_d),
      .wave_write (wave_write),
      .wave_addr  (wave_addr),
      .wave_data  (wave_data),
      .status_read(status_read)
  );

  lb_tb_cut_sense u_sense (
      .clk        (core_clk),
      .rst_n      (cut_req.rst_n),
      .checks_off (checks_off),
      .core_in    (core_in_q),
      .system_q   (system_q),
      .match_q    (match_q),
      .channel_cfg(channel_cfg_q),
      .pulse_start(stim_q.state == PULSE_SETUP),
      .channel_q  (sense_q),
      .mac_q      (mac_q),
      .channel_d  (sense_d),
      .mac_d      (mac_d)
  );

  lb_tb_cut_detect u_detect (
      .clk          (core_clk),
      .rst_n        (cut_req.rst_n),
      .checks_off   (checks_off),
      .system_q     (system_q),
      .match_q      (match_q),
      .channel_cfg  (channel_cfg_q),
      .channel_q    (sense_q),
      .window_end   (mac_q.window_end),
      .record_read  (status_read[15]),
      .snapshot_read(status_read[14]),
      .product_q    (product_q),
      .detect_q     (detect_q),
      .log_q        (log_q),
      .recorder_q   (recorder_q),
      .product_d    (product_d),
      .detect_d     (detect_d),
      .log_d        (log_d),
      .recorder_d   (recorder_d)
  );

  lb_tb_cut_stim u_stim (
      .clk            (core_clk),
      .rst_n          (cut_req.rst_n),
      .checks_off     (checks_off),
      .system_q       (system_q),
      .program_q      (program_q),
      .trigger        (log_q.trigger),
      .amp_request    (detect_q.amp_request),
      .scaled_amp     (posture_q.scaled_amp),
      .lockout        (lockout),
      .therapy_allowed(house_q.therapy_allowed),
      .magnet_flag    (house_q.magnet_flag),
      .timer_q        (timer_q),
      .stim_q         (stim_q),
      .log_q          (stim_log_q),
      .timer_d        (timer_d),
      .stim_d         (stim_d),
      .log_d          (stim_log_d),
      .phase_tick     (phase_tick)
  );

  lb_tb_cut_safety u_safety (
      .clk        (core_clk),
      .rst_n      (cut_req.rst_n),
      .checks_off (checks_off),
      .system_q   (system_q),
      .match_q    (match_q),
      .core_in    (core_in_q),
      .stim_q     (stim_q),
      .host_write (port_q.write_strobe),
      .electrode_q(electrode_q),
      .safety_q   (safety_q),
      .electrode_d(electrode_d),
      .safety_d   (safety_d),
      .lockout    (lockout)
  );

  lb_tb_cut_monitor u_monitor (
      .clk       (core_clk),
      .rst_n     (cut_req.rst_n),
      .checks_off(checks_off),
      .core_in   (core_in_q),
      .system_q  (system_q),
      .match_q   (match_q),
      .ramp_amp  (stim_q.ramp_amp),
      .posture_q (posture_q),
      .stream_q  (stream_q),
      .posture_d (posture_d),
      .stream_d  (stream_d)
  );

  lb_tb_cut_wave u_wave (
      .clk        (core_clk),
      .rst_n      (cut_req.rst_n),
      .test_mode  (cut_req.test_mode),
      .checks_off (checks_off),
      .system_q   (system_q),
      .stim_q     (stim_q),
      .phase_tick (phase_tick),
      .table_write(wave_write),
      .table_addr (wave_addr),
      .table_data (wave_data),
      .read_q     (wave_read_q),
      .out_q      (wave_out_q),
      .read_d     (wave_read_d),
      .out_d      (wave_out_d)
  );

  assign stim = wave_out_q.stim_out;

  // Half-rate domain
  lb_tb_cut_host u_host (
      .clk        (half_clk),
      .rst_n      (cut_req.rst_n),
      .checks_off (checks_off),
      .half_in    (half_in_q),
      .core_port  (port_q),
      .reply_taken(reply_taken),
      .rx_q       (rx_q),
      .command_q  (command_q),
      .exec_q     (exec_q),
      .cfg_q      (cfg_half_q),
      .rx_d       (rx_d),
      .command_d  (command_d),
      .exec_d     (exec_d),
      .cfg_d      (cfg_half_d)
  );

  lb_tb_cut_telem u_telem (
      .clk        (half_clk),
      .rst_n      (cut_req.rst_n),
      .checks_off (checks_off),
      .log_q      (log_q),
      .stream_q   (stream_q),
      .exec_q     (exec_q),
      .cfg_q      (cfg_half_q),
      .seconds    (house_q.seconds),
      .queue_q    (queue_q),
      .event_q    (event_q),
      .tx_q       (tx_q),
      .buffer_q   (stream_half_q),
      .queue_d    (queue_d),
      .event_d    (event_d),
      .tx_d       (tx_d),
      .buffer_d   (stream_half_d),
      .reply_taken(reply_taken)
  );

  lb_tb_cut_house u_house (
      .clk         (half_clk),
      .rst_n       (cut_req.rst_n),
      .checks_off  (checks_off),
      .half_in     (half_in_q),
      .cfg_q       (cfg_half_q),
      .pulse_toggle(stim_q.pulse_toggle),
      .event_toggle(log_q.event_toggle),
      .link_busy   (rx_q.link_active),
      .house_q     (house_q),
      .bins_q      (bins_q),
      .house_d     (house_d),
      .bins_d      (bins_d)
  );

`ifndef SYNTHESIS
  // Toggle counter. Every CUT edge is a rising edge of clk, so we compare the
  // cells at the following falling edge. Blocking updates keep the package
  // counters current for a reader at the next rising edge.
  logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] cell_last;

  initial cell_last = '0;

  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] changed;
    longint core_changes;
    longint half_changes;

    changed = cell_q ^ cell_last;
    core_changes = longint'($countones(changed[NUM_CORE_CHAINS-1:0]));
    half_changes = longint'($countones(changed[NUM_CHAINS-1:NUM_CORE_CHAINS]));
    core_toggle_count += core_changes;
    half_toggle_count += half_changes;
    toggle_count += core_changes + half_changes;
    cell_last = cell_q;
  end

  always @(posedge core_clk) core_edge_count++;
  always @(posedge half_clk) half_edge_count++;
  /* verilator lint_on BLKSEQ */
`endif

  // Icarus does not parse concurrent assertions
`ifndef SYNTHESIS
`ifndef __ICARUS__
  // Capture only with the scan outputs released
  a_core_capture_released :
  assert property (@(posedge core_clk) cut_req.test_mode && !cut_req.se |-> !cut_req.so_gate);
  a_half_capture_released :
  assert property (@(posedge half_clk) cut_req.test_mode && !cut_req.se |-> !cut_req.so_gate);
`endif
`endif

endmodule
