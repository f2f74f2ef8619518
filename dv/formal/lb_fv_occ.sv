// Capture windows of lb_occ at short loads, with the CUT control flops of lb_pwr
module lb_fv_occ
  import lb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run_start,
    input logic kill,
    input logic final_load,
    input logic half_phase
);

  localparam int unsigned COUNT_W = 5;

  // Program, free and fixed for the whole trace
  logic [   LEN_W-1:0] shift_len;
  logic [   DIV_W-1:0] shift_div;
  logic [WINDOW_W-1:0] window;
  logic [ PULSE_W-1:0] core_pulses;
  logic [ PULSE_W-1:0] half_pulses;
  logic [  DEAD_W-1:0] stagger;
  logic [  DEAD_W-1:0] se_lead;
  logic [  DEAD_W-1:0] se_trail;
  logic [  DEAD_W-1:0] se_settle;
  logic [  DEAD_W-1:0] so_release;
  logic                compressed;

  always_ff @(posedge clk) begin
    shift_len   <= shift_len;
    shift_div   <= shift_div;
    window      <= window;
    core_pulses <= core_pulses;
    half_pulses <= half_pulses;
    stagger     <= stagger;
    se_lead     <= se_lead;
    se_trail    <= se_trail;
    se_settle   <= se_settle;
    so_release  <= so_release;
    compressed  <= compressed;
  end

  logic se_next;
  logic clk_en_core_next;
  logic clk_en_half_next;
  logic prep;
  logic advance;
  logic shift_load;
  logic so_release_strobe;
  logic so_engage;
  logic unload_done;
  logic chan_strobe;

  lb_occ u_occ (
      .clk             (clk),
      .rst_n           (rst_n),
      .shift_len       (shift_len),
      .shift_div       (shift_div),
      .window          (window),
      .core_pulses     (core_pulses),
      .half_pulses     (half_pulses),
      .stagger         (stagger),
      .se_lead         (se_lead),
      .se_trail        (se_trail),
      .se_settle       (se_settle),
      .so_release_lead (so_release),
      .compressed      (compressed),
      .run_start       (run_start),
      .kill            (kill),
      .final_load      (final_load),
      .half_phase      (half_phase),
      .se_next         (se_next),
      .clk_en_core_next(clk_en_core_next),
      .clk_en_half_next(clk_en_half_next),
      .prep            (prep),
      .advance         (advance),
      .shift_load      (shift_load),
      .so_release      (so_release_strobe),
      .so_engage       (so_engage),
      .unload_done     (unload_done),
      .chan_strobe     (chan_strobe)
  );

  // CUT control flops as in lb_pwr
  logic cut_se;
  logic cut_clk_en_core;
  logic cut_clk_en_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_se          <= 1'b0;
      cut_clk_en_core <= 1'b0;
      cut_clk_en_half <= 1'b0;
    end else begin
      cut_se          <= se_next;
      cut_clk_en_core <= clk_en_core_next;
      cut_clk_en_half <= clk_en_half_next;
    end
  end

  // Environment
  logic started = 1'b0;
  logic half_last;
  logic running;
  logic [WINDOW_W-1:0] window_min;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    half_last <= half_phase;
  end

  // One run at a time, started as lb_pwr starts it, and cut short by a kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (run_start) begin
      running <= 1'b1;
    end else if (kill || unload_done) begin
      running <= 1'b0;
    end
  end

  assign window_min = WINDOW_W'(se_lead) + WINDOW_W'(core_pulses) + 1'b1 + WINDOW_W'(stagger)
      + 2 * (WINDOW_W'(half_pulses) + 1'b1) + WINDOW_W'(se_trail) + WINDOW_W'(se_settle) - 1'b1;

  // A program that passes the check, kept small
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (half_phase != half_last);
    assume (shift_len >= LEN_W'(1) && shift_len <= LEN_W'(2));
    assume (shift_div >= DIV_W'(2) && shift_div <= DIV_W'(3));
    assume (stagger >= DEAD_W'(MIN_STAGGER) && stagger <= DEAD_W'(MIN_STAGGER + 1));
    assume (se_lead >= DEAD_W'(1) && se_lead <= DEAD_W'(2));
    assume (se_trail >= DEAD_W'(1) && se_trail <= DEAD_W'(2));
    assume (se_settle == DEAD_W'(1));
    assume (so_release >= DEAD_W'(1) && so_release <= se_lead);
    assume (window >= window_min && window <= window_min + WINDOW_W'(1));
    assume (!(shift_div == DIV_W'(2) && window[0]));
    assume (!compressed);
    assume (!run_start || (!running && !half_phase && !kill));
  end

  // Window monitor at the CUT pins
  logic enable;
  logic enable_last;
  logic se_last;
  logic kill_last;
  logic capture;
  logic [COUNT_W-1:0] core_count;
  logic [COUNT_W-1:0] half_count;
  logic [COUNT_W-1:0] since_core;
  logic [COUNT_W-1:0] since_half;
  logic [COUNT_W-1:0] se_low_cycles;
  logic core_last;
  logic core_pulse;
  logic half_pulse;
  logic se_rise;

  assign enable     = cut_clk_en_core || cut_clk_en_half;
  assign core_pulse = cut_clk_en_core && !cut_se;
  assign half_pulse = cut_clk_en_half && !cut_se;
  assign se_rise    = cut_se && !se_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_last   <= 1'b0;
      se_last       <= 1'b0;
      kill_last     <= 1'b0;
      capture       <= 1'b0;
      core_count    <= '0;
      half_count    <= '0;
      since_core    <= '1;
      since_half    <= '1;
      se_low_cycles <= '0;
      core_last     <= 1'b0;
    end else begin
      enable_last <= enable;
      se_last     <= cut_se;
      kill_last   <= kill;
      core_last   <= core_pulse;

      if (kill || run_start || (enable && cut_se)) begin
        capture    <= 1'b0;
        core_count <= '0;
        half_count <= '0;
      end else begin
        if (core_pulse || half_pulse) capture <= 1'b1;
        if (core_pulse) core_count <= core_count + 1'b1;
        if (half_pulse) half_count <= half_count + 1'b1;
      end

      if (core_pulse) begin
        since_core <= COUNT_W'(1);
      end else if (since_core != '1) begin
        since_core <= since_core + 1'b1;
      end
      if (half_pulse) begin
        since_half <= COUNT_W'(1);
      end else if (since_half != '1) begin
        since_half <= since_half + 1'b1;
      end

      if (cut_se) begin
        se_low_cycles <= '0;
      end else if (se_low_cycles != '1) begin
        se_low_cycles <= se_low_cycles + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Half-rate enable only on a half-rate edge, shift edges in both domains
      assert (!cut_clk_en_half || half_phase);
      assert (!(enable && cut_se) || (cut_clk_en_core && cut_clk_en_half));

      // Scan enable never moves at a CUT clock edge, and stays low through a window
      assert (!enable_last || kill_last || (cut_se == se_last));
      assert (!(capture && se_rise) || ((core_count == COUNT_W'(core_pulses) + 1'b1)
          && (half_count == COUNT_W'(half_pulses) + 1'b1)));
      assert (!((core_pulse || half_pulse) && capture && (se_low_cycles == '0)));

      // Core launch after SE_LEAD dead cycles, then captures one clk period apart
      assert (!core_pulse || (core_count != '0) || (se_low_cycles == COUNT_W'(se_lead)));
      assert (!core_pulse || (core_count == '0) || core_last);
      assert (!core_pulse || (half_count == '0));

      // Half pulses one half-rate period apart, the first STAGGER or STAGGER + 1 after the last core
      assert (!half_pulse || (core_count != '0));
      assert (!half_pulse || (half_count != '0) || (since_core == COUNT_W'(stagger))
          || (since_core == COUNT_W'(stagger) + 1'b1));
      assert (!half_pulse || (half_count == '0) || (since_half == COUNT_W'(2)));

      // Scan enable rises SE_TRAIL + 1 cycles after the last half pulse
      assert (!(capture && se_rise) || (since_half == COUNT_W'(se_trail) + 1'b1));
    end
  end

  // Induction invariants
  // Each is an assertion of its own, so the proof checks them with the rules
  // above. They pin the sequencer and the window monitor to the states that a
  // run reaches, and the strobe pipeline between the two is left to the depth
  // of the induction.
  localparam int unsigned LOOKAHEAD = 4;
  localparam logic [2:0] SEQ_IDLE = 3'd0;
  localparam logic [2:0] SEQ_ENTRY = 3'd1;
  localparam logic [2:0] SEQ_LOAD = 3'd3;
  localparam logic [2:0] SEQ_WINDOW = 3'd4;
  localparam logic [4:0] ENTRY_FIRST = 5'(LOOKAHEAD);
  localparam logic [4:0] ENTRY_LAST = 5'(T_ENTRY - 1);
  localparam logic [2:0] OFFSET_STAGES = 3'd4;

  logic [2:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != OFFSET_STAGES) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  logic [         2:0] occ_state;
  logic [         4:0] entry_count;
  logic [   DIV_W-1:0] div_count;
  logic [   LEN_W-1:0] shift_count;
  logic [WINDOW_W-1:0] window_count;
  logic                settled;
  logic [WINDOW_W-1:0] load_length;
  logic [WINDOW_W-1:0] load_cycle;
  logic [WINDOW_W-1:0] final_seen_at;
  logic [WINDOW_W-1:0] core_on;
  logic [WINDOW_W-1:0] core_off;
  logic [WINDOW_W-1:0] half_on;
  logic [WINDOW_W-1:0] half_off;
  logic [WINDOW_W-1:0] se_on_early;
  logic [WINDOW_W-1:0] se_on_late;
  logic                window_phase;
  logic                se_level;
  logic [WINDOW_W-1:0] position;
  logic [WINDOW_W-1:0] half_first;
  logic [WINDOW_W-1:0] half_past;
  logic [WINDOW_W-1:0] core_seen;
  logic [WINDOW_W-1:0] half_seen;

  assign occ_state     = u_occ.state_q;
  assign entry_count   = u_occ.entry_count_q;
  assign div_count     = u_occ.div_count_q;
  assign shift_count   = u_occ.shift_count_q;
  assign window_count  = u_occ.window_count_q;
  assign settled       = (since_reset == OFFSET_STAGES);

  // final_q follows final_load from the fifth cycle of a load
  assign load_length   = WINDOW_W'(shift_len) * WINDOW_W'(shift_div);
  assign load_cycle    = WINDOW_W'(shift_count) * WINDOW_W'(shift_div) + WINDOW_W'(div_count);
  assign final_seen_at = (load_length >= WINDOW_W'(LOOKAHEAD)) ? '0
      : WINDOW_W'(LOOKAHEAD) - load_length;

  // Window cycles of the sequencer
  assign core_on       = WINDOW_W'(se_lead);
  assign core_off      = core_on + WINDOW_W'(core_pulses);
  assign half_on       = core_off + WINDOW_W'(stagger);
  assign half_off      = half_on + WINDOW_W'({half_pulses, 1'b1});
  assign se_on_early   = half_off + WINDOW_W'(se_trail) - 1'b1;
  assign se_on_late    = half_off + WINDOW_W'(se_trail);
  assign window_phase  = u_occ.phase_q ^ window_count[0];
  assign se_level      = ((window_count > se_on_early)
      && ((window_phase ^ se_on_early[0]) != se_trail[0]))
      || ((window_count > se_on_late) && ((window_phase ^ se_on_late[0]) != se_trail[0]));

  // Window cycle at the CUT pins, and the pulses given before it
  assign position      = window_count - WINDOW_W'(LOOKAHEAD);
  assign half_first    = half_on + WINDOW_W'(!(window_phase ^ half_on[0]));
  assign half_past     = (position - half_first + 1'b1) >> 1;
  assign core_seen     = (position <= core_on) ? '0
      : (position - core_on > WINDOW_W'(core_pulses)) ? WINDOW_W'(core_pulses) + 1'b1
      : position - core_on;
  assign half_seen     = (position <= half_first) ? '0
      : (half_past > WINDOW_W'(half_pulses)) ? WINDOW_W'(half_pulses) + 1'b1 : half_past;

  always_comb begin
    if (started && rst_n) begin
      // Window offsets, one to four adder stages after reset
      if (since_reset >= 3'd1) begin
        assert (u_occ.div_last_q == shift_div - 1'b1);
        assert (u_occ.len_last_q == shift_len - 1'b1);
        assert (u_occ.window_last_q == window - 1'b1);
        assert (u_occ.entry_se_at_q == ENTRY_LAST - 5'(se_settle));
        assert (u_occ.core_on_at_q == core_on - 1'b1);
        assert (u_occ.core_off_at_q == core_off);
        assert (u_occ.so_fall_at_q == core_on - WINDOW_W'(so_release));
        assert (u_occ.half_span_q == WINDOW_W'({half_pulses, 1'b1}));
        assert (u_occ.trail_q == WINDOW_W'(se_trail));
        assert (u_occ.trail_less_q == WINDOW_W'(se_trail) - 1'b1);
        assert (u_occ.trail_odd_q == se_trail[0]);
      end
      if (since_reset >= 3'd2) begin
        assert (u_occ.half_start_q == half_on);
      end
      if (since_reset >= 3'd3) begin
        assert (u_occ.half_on_at_q == half_on - 1'b1);
        assert (u_occ.half_off_at_q == half_off);
      end
      if (settled) begin
        assert (u_occ.engage_late_at_q == half_off + 1'b1);
        assert (u_occ.se_on_at_q == se_on_early);
        assert (u_occ.se_on_late_at_q == se_on_late);
      end

      // Sequencer
      assert (occ_state == SEQ_IDLE || occ_state == SEQ_ENTRY || occ_state == SEQ_LOAD
          || occ_state == SEQ_WINDOW);
      assert (running || occ_state == SEQ_IDLE);
      assert (occ_state == SEQ_IDLE || u_occ.phase_q == half_phase);
      if (occ_state == SEQ_IDLE) begin
        assert (!u_occ.se_level_q && !u_occ.core_span_q && !u_occ.half_span_on_q);
      end

      // Entry, with the offsets settling in its first cycles after a reset
      if (occ_state == SEQ_ENTRY) begin
        assert (entry_count >= ENTRY_FIRST && entry_count <= ENTRY_LAST);
        assert (settled || 5'(since_reset) + ENTRY_FIRST > entry_count);
        assert (div_count == '0 && shift_count == '0);
        assert (u_occ.phase_q == !entry_count[0]);
        assert (u_occ.se_level_q == (entry_count > ENTRY_LAST - 5'(se_settle)));
        assert (!u_occ.core_span_q && !u_occ.half_span_on_q && !u_occ.final_q);
      end

      // Load
      // With D = 2 every period starts on a half-rate edge, so the last shift
      // edge of a load is never in its last cycle, where se would fall after it.
      if (occ_state == SEQ_LOAD) begin
        assert (settled);
        assert (div_count < shift_div && shift_count < shift_len);
        assert (shift_div != DIV_W'(2) || u_occ.phase_q == !div_count[0]);
        assert (u_occ.se_level_q && !u_occ.core_span_q && !u_occ.half_span_on_q);
        assert (load_cycle >= WINDOW_W'(LOOKAHEAD) || !u_occ.final_q);
      end

      // Window
      if (occ_state == SEQ_WINDOW) begin
        assert (settled);
        assert (window_count < window);
        assert (div_count == '0 && shift_count == '0);
        assert (shift_div != DIV_W'(2) || window_phase);
        assert (u_occ.core_span_q == (window_count >= core_on && window_count <= core_off));
        assert (u_occ.half_span_on_q == (window_count >= half_on && window_count <= half_off));
        assert (u_occ.se_level_q == se_level);
        assert (!u_occ.final_q || window_count == final_seen_at);
      end

      // Window monitor, LOOKAHEAD cycles behind the sequencer
      if (occ_state == SEQ_ENTRY) begin
        assert (!capture && core_count == '0 && half_count == '0);
      end
      if (occ_state == SEQ_WINDOW && window_count >= WINDOW_W'(LOOKAHEAD)) begin
        assert (capture == (position > core_on));
        assert (core_count == COUNT_W'(core_seen));
        assert (half_count == COUNT_W'(half_seen));
        assert (core_seen == '0 || since_core == COUNT_W'(position - core_on - core_seen + 1'b1));
        assert (half_seen == '0
            || since_half == COUNT_W'(position - half_first - ((half_seen - 1'b1) << 1)));
        assert (se_last || se_low_cycles == COUNT_W'(position));
      end
    end
  end

endmodule
