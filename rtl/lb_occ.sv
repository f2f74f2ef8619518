// Capture and timing controller. A sequencer runs four cycles ahead of the CUT,
// walks the entry, the shift periods and the capture windows, and decodes every
// event at its own cycle number. A short pipeline then delays each event so that
// its strobe is a flop that is high one cycle before the unit acting on it.
// Whether a load is the final unload is known only once the descriptor is valid,
// so the window events of the final load are dropped in the last stage instead.
// In compressed mode every load starts with fill periods, which give only the
// channel strobe, and the final unload gives one more strobe before it ends.
module lb_occ
  import lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Program, stable while a run is busy
    input logic [   LEN_W-1:0] shift_len,
    input logic [   DIV_W-1:0] shift_div,
    input logic [WINDOW_W-1:0] window,
    input logic [ PULSE_W-1:0] core_pulses,
    input logic [ PULSE_W-1:0] half_pulses,
    input logic [  DEAD_W-1:0] stagger,
    input logic [  DEAD_W-1:0] se_lead,
    input logic [  DEAD_W-1:0] se_trail,
    input logic [  DEAD_W-1:0] se_settle,
    input logic [  DEAD_W-1:0] so_release_lead,
    input logic                compressed,

    // Run control
    input logic run_start,
    input logic kill,
    input logic final_load,
    input logic half_phase,

    // Strobes
    output logic se_next,
    output logic clk_en_core_next,
    output logic clk_en_half_next,
    output logic prep,
    output logic advance,
    output logic shift_load,
    output logic so_release,
    output logic so_engage,
    output logic unload_done,
    output logic chan_strobe
);

  localparam int unsigned LOOKAHEAD = 4;
  localparam int unsigned ENTRY_W = 5;
  localparam logic [ENTRY_W-1:0] ENTRY_FIRST = ENTRY_W'(LOOKAHEAD);
  localparam logic [ENTRY_W-1:0] ENTRY_LAST = ENTRY_W'(T_ENTRY - 1);
  localparam int unsigned FILL_PERIODS = 8;
  localparam logic [LEN_W-1:0] FILL_LAST = LEN_W'(FILL_PERIODS - 1);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_ENTRY,
    SEQ_FILL,
    SEQ_LOAD,
    SEQ_WINDOW
  } lb_occ_state_e;

  // Events of one cycle number, as seen by the CUT
  typedef struct packed {
    logic load_start;
    logic shift_start;
    logic window;
    logic window_start;
    logic se;
    logic clk_en_core;
    logic clk_en_half;
    logic so_fall;
    logic so_rise;
  } lb_occ_event_t;

  // Window offsets
  logic          [   DIV_W-1:0] div_last_q;
  logic          [   LEN_W-1:0] len_last_q;
  logic          [WINDOW_W-1:0] window_last_q;
  logic          [ ENTRY_W-1:0] entry_se_at_q;
  logic          [WINDOW_W-1:0] core_on_at_q;
  logic          [WINDOW_W-1:0] core_off_at_q;
  logic          [WINDOW_W-1:0] so_fall_at_q;
  logic          [WINDOW_W-1:0] half_span_q;
  logic          [WINDOW_W-1:0] trail_q;
  logic          [WINDOW_W-1:0] trail_less_q;
  logic          [WINDOW_W-1:0] half_start_q;
  logic          [WINDOW_W-1:0] half_on_at_q;
  logic          [WINDOW_W-1:0] half_off_at_q;
  logic          [WINDOW_W-1:0] engage_late_at_q;
  logic          [WINDOW_W-1:0] se_on_at_q;
  logic          [WINDOW_W-1:0] se_on_late_at_q;
  logic                         trail_odd_q;

  // Look-ahead sequencer
  lb_occ_state_e                state_q;
  lb_occ_state_e                state_d;
  logic          [ ENTRY_W-1:0] entry_count_q;
  logic          [ ENTRY_W-1:0] entry_count_d;
  logic          [   DIV_W-1:0] div_count_q;
  logic          [   DIV_W-1:0] div_count_d;
  logic          [   LEN_W-1:0] shift_count_q;
  logic          [   LEN_W-1:0] shift_count_d;
  logic          [WINDOW_W-1:0] window_count_q;
  logic          [WINDOW_W-1:0] window_count_d;
  logic                         phase_q;
  logic                         phase_d;
  logic                         se_level_q;
  logic                         se_level_d;
  logic                         core_span_q;
  logic                         core_span_d;
  logic                         half_span_on_q;
  logic                         half_span_on_d;

  logic                         in_fill;
  logic                         in_load;
  logic                         in_window;
  logic                         entry_last;
  logic                         period_last;
  logic                         fill_last;
  logic                         load_last;
  lb_occ_state_e                load_state;
  logic                         window_last;
  logic                         shift_edge;
  logic                         se_on_hit;
  lb_occ_event_t                ahead;
  logic                         period_ahead;

  // Strobe pipeline
  lb_occ_event_t                stage1_q;
  lb_occ_event_t                stage2_q;
  logic                         final_q;
  logic                         period_stage1_q;
  logic                         drop;
  logic                         strobe_ahead;
  logic                         load_first_q;
  logic                         window_next_q;
  logic                         shift_load_q;
  logic                         se_next_q;
  logic                         clk_en_core_next_q;
  logic                         clk_en_half_next_q;
  logic                         so_release_q;
  logic                         so_engage_q;
  logic                         unload_done_q;
  logic                         chan_strobe_q;

  // Window offsets from the program
  // The program is locked while busy, so these registers follow it freely with
  // one adder per stage. They settle four cycles after a change, and the first
  // window offset is used about twenty cycles after run_start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_last_q       <= '0;
      len_last_q       <= '0;
      window_last_q    <= '0;
      entry_se_at_q    <= '0;
      core_on_at_q     <= '0;
      core_off_at_q    <= '0;
      so_fall_at_q     <= '0;
      half_span_q      <= '0;
      trail_q          <= '0;
      trail_less_q     <= '0;
      trail_odd_q      <= 1'b0;
      half_start_q     <= '0;
      half_on_at_q     <= '0;
      half_off_at_q    <= '0;
      engage_late_at_q <= '0;
      se_on_at_q       <= '0;
      se_on_late_at_q  <= '0;
    end else begin
      div_last_q       <= shift_div - 1'b1;
      len_last_q       <= shift_len - 1'b1;
      window_last_q    <= window - 1'b1;
      entry_se_at_q    <= ENTRY_LAST - ENTRY_W'(se_settle);
      core_on_at_q     <= WINDOW_W'(se_lead) - 1'b1;
      core_off_at_q    <= WINDOW_W'(se_lead) + WINDOW_W'(core_pulses);
      so_fall_at_q     <= WINDOW_W'(se_lead) - WINDOW_W'(so_release_lead);
      half_span_q      <= WINDOW_W'({half_pulses, 1'b1});
      trail_q          <= WINDOW_W'(se_trail);
      trail_less_q     <= WINDOW_W'(se_trail) - 1'b1;
      trail_odd_q      <= se_trail[0];

      half_start_q     <= core_off_at_q + WINDOW_W'(stagger);

      half_on_at_q     <= half_start_q - 1'b1;
      half_off_at_q    <= half_start_q + half_span_q;

      engage_late_at_q <= half_off_at_q + 1'b1;
      se_on_at_q       <= half_off_at_q + trail_less_q;
      se_on_late_at_q  <= half_off_at_q + trail_q;
    end
  end

  // Sequencer decode
  assign in_fill = (state_q == SEQ_FILL);
  assign in_load = (state_q == SEQ_LOAD);
  assign in_window = (state_q == SEQ_WINDOW);
  assign entry_last = (entry_count_q == ENTRY_LAST);
  assign period_last = (div_count_q == div_last_q);
  assign fill_last = in_fill && period_last && (shift_count_q == FILL_LAST);
  assign load_last = in_load && period_last && (shift_count_q == len_last_q);
  assign window_last = (window_count_q == window_last_q);
  assign load_state = compressed ? SEQ_FILL : SEQ_LOAD;

  // The shift edge is the first half-phase cycle of the period, so it is the
  // first or the second cycle of the period.
  assign shift_edge = in_load && phase_q && (div_count_q[DIV_W-1:1] == '0);

  // Scan enable rises SE_TRAIL cycles after so_gate, one cycle later when the
  // half pulses start late. Only one of the two candidates has the right phase.
  assign se_on_hit = in_window && (phase_q != trail_odd_q) &&
      ((window_count_q == se_on_at_q) || (window_count_q == se_on_late_at_q));

  always_comb begin
    ahead = '0;
    ahead.load_start = (compressed ? in_fill : in_load) && (div_count_q == '0) &&
        (shift_count_q == '0);
    ahead.shift_start = in_load && (div_count_q == '0);
    ahead.window = in_window;
    ahead.window_start = in_window && (window_count_q == '0);
    ahead.se = se_level_q;
    ahead.clk_en_core = shift_edge || core_span_q;
    ahead.clk_en_half = shift_edge || (half_span_on_q && phase_q);
    ahead.so_fall = in_window && (window_count_q == so_fall_at_q);
    ahead.so_rise = in_window && !phase_q &&
        ((window_count_q == half_off_at_q) || (window_count_q == engage_late_at_q));
  end

  // Every period of a load, fill or shift, has a channel strobe
  assign period_ahead = (in_fill || in_load) && (div_count_q == '0);

  // Sequencer next state
  always_comb begin
    state_d        = state_q;
    entry_count_d  = entry_count_q;
    div_count_d    = div_count_q;
    shift_count_d  = shift_count_q;
    window_count_d = window_count_q;
    phase_d        = !phase_q;
    se_level_d     = se_level_q;
    core_span_d    = core_span_q;
    half_span_on_d = half_span_on_q;

    case (state_q)
      SEQ_IDLE: begin
      end

      SEQ_ENTRY: begin
        entry_count_d = entry_count_q + 1'b1;
        if (entry_count_q == entry_se_at_q) begin
          se_level_d = 1'b1;
        end
        if (entry_last) begin
          state_d = load_state;
        end
      end

      // The fill periods count in the shift counter, which restarts for the shifts
      SEQ_FILL, SEQ_LOAD: begin
        if (period_last) begin
          div_count_d   = '0;
          shift_count_d = shift_count_q + 1'b1;
        end else begin
          div_count_d = div_count_q + 1'b1;
        end
        if (fill_last) begin
          state_d       = SEQ_LOAD;
          shift_count_d = '0;
        end
        if (load_last) begin
          state_d        = SEQ_WINDOW;
          shift_count_d  = '0;
          window_count_d = '0;
          se_level_d     = 1'b0;
        end
      end

      SEQ_WINDOW: begin
        window_count_d = window_count_q + 1'b1;
        if (se_on_hit) begin
          se_level_d = 1'b1;
        end
        if (window_count_q == core_on_at_q) begin
          core_span_d = 1'b1;
        end
        if (window_count_q == core_off_at_q) begin
          core_span_d = 1'b0;
        end
        if (window_count_q == half_on_at_q) begin
          half_span_on_d = 1'b1;
        end
        if (window_count_q == half_off_at_q) begin
          half_span_on_d = 1'b0;
        end
        if (window_last) begin
          state_d = load_state;
        end

        // The final load was only known after the sequencer had entered its
        // window, so we stop here and the pipeline drops what was decoded.
        if (final_q) begin
          state_d = SEQ_IDLE;
        end
      end

      default: begin
        state_d = SEQ_IDLE;
      end
    endcase

    if (run_start) begin
      state_d        = SEQ_ENTRY;
      entry_count_d  = ENTRY_FIRST;
      div_count_d    = '0;
      shift_count_d  = '0;
      window_count_d = '0;
      phase_d        = !half_phase;
    end

    if (kill) begin
      state_d = SEQ_IDLE;
    end

    if (state_d == SEQ_IDLE || run_start) begin
      se_level_d     = 1'b0;
      core_span_d    = 1'b0;
      half_span_on_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      entry_count_q  <= '0;
      div_count_q    <= '0;
      shift_count_q  <= '0;
      window_count_q <= '0;
      phase_q        <= 1'b0;
      se_level_q     <= 1'b0;
      core_span_q    <= 1'b0;
      half_span_on_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      entry_count_q  <= entry_count_d;
      div_count_q    <= div_count_d;
      shift_count_q  <= shift_count_d;
      window_count_q <= window_count_d;
      phase_q        <= phase_d;
      se_level_q     <= se_level_d;
      core_span_q    <= core_span_d;
      half_span_on_q <= half_span_on_d;
    end
  end

  // Strobe pipeline
  // Stage 1 holds the events of the cycle three ahead, so prep (T0 - 3) comes
  // from stage 1, advance (Ts - 2) from stage 2 and the other strobes from the
  // output stage. chan_strobe (Tj - 2) is an output flop fed from stage 1,
  // because it is also a port. final_load is taken in cycle T0 - 1, two cycles
  // after prep, and the drop needs it from Tw - 2 on. A load is at least two
  // cycles long, so that is always in time. The extra strobe of the final unload
  // needs it in X0 - 3, which the fill periods leave well in time.
  assign drop = stage2_q.window && final_q;
  assign strobe_ahead = compressed && (period_stage1_q || (stage1_q.window_start && final_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q           <= '0;
      period_stage1_q    <= 1'b0;
      stage2_q           <= '0;
      final_q            <= 1'b0;
      load_first_q       <= 1'b0;
      window_next_q      <= 1'b0;
      shift_load_q       <= 1'b0;
      se_next_q          <= 1'b0;
      clk_en_core_next_q <= 1'b0;
      clk_en_half_next_q <= 1'b0;
      so_release_q       <= 1'b0;
      so_engage_q        <= 1'b0;
      unload_done_q      <= 1'b0;
      chan_strobe_q      <= 1'b0;
    end else if (kill || run_start) begin
      stage1_q           <= '0;
      period_stage1_q    <= 1'b0;
      stage2_q           <= '0;
      final_q            <= 1'b0;
      load_first_q       <= 1'b0;
      window_next_q      <= 1'b0;
      shift_load_q       <= 1'b0;
      se_next_q          <= 1'b0;
      clk_en_core_next_q <= 1'b0;
      clk_en_half_next_q <= 1'b0;
      so_release_q       <= 1'b0;
      so_engage_q        <= 1'b0;
      unload_done_q      <= 1'b0;
      chan_strobe_q      <= 1'b0;
    end else begin
      stage1_q           <= ahead;
      period_stage1_q    <= period_ahead;
      stage2_q           <= stage1_q;
      load_first_q       <= stage2_q.load_start;
      window_next_q      <= stage2_q.window;
      shift_load_q       <= stage2_q.shift_start;
      se_next_q          <= stage2_q.se && !drop;
      clk_en_core_next_q <= stage2_q.clk_en_core && !drop;
      clk_en_half_next_q <= stage2_q.clk_en_half && !drop;
      so_release_q       <= stage2_q.so_fall && !drop;
      so_engage_q        <= stage2_q.so_rise && !drop;
      unload_done_q      <= stage2_q.window_start && final_q;
      chan_strobe_q      <= strobe_ahead;
      if (load_first_q) begin
        final_q <= final_load;
      end
    end
  end

  // Outputs
  // kill is a flop in lb_pwr and rises at the same edge as the CUT controls
  // fall, so we also clear the strobes in that cycle to keep lb_cmp from
  // sampling a CUT that is already in reset.
  assign prep             = stage1_q.load_start && !kill;
  assign advance          = stage2_q.shift_start && !kill;
  assign shift_load       = shift_load_q && !kill;
  assign se_next          = se_next_q && !kill;
  assign clk_en_core_next = clk_en_core_next_q && !kill;
  assign clk_en_half_next = clk_en_half_next_q && !kill;
  assign so_release       = so_release_q && !kill;
  assign so_engage        = so_engage_q && !kill;
  assign unload_done      = unload_done_q && !kill;
  assign chan_strobe      = chan_strobe_q && !kill;

  // Invariants
`ifndef SYNTHESIS
  logic enable_next;
  logic shift_edge_next;
  logic edge_seen_q;
  logic fill_q;
  logic first_shift;

  assign enable_next     = clk_en_core_next || clk_en_half_next;
  assign shift_edge_next = clk_en_core_next && se_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_seen_q <= 1'b0;
    end else if (shift_load) begin
      edge_seen_q <= shift_edge_next;
    end else if (shift_edge_next) begin
      edge_seen_q <= 1'b1;
    end
  end

  // From the first cycle of a load to its first shift_load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (kill || run_start || shift_load) begin
      fill_q <= 1'b0;
    end else if (load_first_q) begin
      fill_q <= 1'b1;
    end
  end

  assign first_shift = shift_load && (load_first_q || fill_q);

  property p_run_start_phase;
    @(posedge clk) disable iff (!rst_n) run_start |-> !half_phase;
  endproperty
  a_run_start_phase :
  assert property (p_run_start_phase);

  property p_start_when_idle;
    @(posedge clk) disable iff (!rst_n) run_start |-> (state_q == SEQ_IDLE);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_phase_tracked;
    @(posedge clk) disable iff (!rst_n) (state_q != SEQ_IDLE) |-> (phase_q == half_phase);
  endproperty
  a_phase_tracked :
  assert property (p_phase_tracked);

  property p_half_enable_on_phase;
    @(posedge clk) disable iff (!rst_n) clk_en_half_next |-> !half_phase;
  endproperty
  a_half_enable_on_phase :
  assert property (p_half_enable_on_phase);

  property p_shift_edge_both_domains;
    @(posedge clk) disable iff (!rst_n) se_next |-> (clk_en_core_next == clk_en_half_next);
  endproperty
  a_shift_edge_both_domains :
  assert property (p_shift_edge_both_domains);

  property p_no_enable_on_se_change;
    @(posedge clk) disable iff (!rst_n || kill) enable_next |=> $stable(
        se_next
    );
  endproperty
  a_no_enable_on_se_change :
  assert property (p_no_enable_on_se_change);

  property p_se_falls_at_window;
    @(posedge clk) disable iff (!rst_n || kill) $fell(
        se_next
    ) |-> $rose(
        window_next_q
    );
  endproperty
  a_se_falls_at_window :
  assert property (p_se_falls_at_window);

  property p_se_low_at_capture;
    @(posedge clk) disable iff (!rst_n) (window_next_q && enable_next) |-> !se_next;
  endproperty
  a_se_low_at_capture :
  assert property (p_se_low_at_capture);

  property p_one_shift_edge;
    @(posedge clk) disable iff (!rst_n) (shift_edge_next && !shift_load) |-> !edge_seen_q;
  endproperty
  a_one_shift_edge :
  assert property (p_one_shift_edge);

  property p_shift_edge_seen;
    @(posedge clk) disable iff (!rst_n || kill) (shift_load && !first_shift) |-> edge_seen_q;
  endproperty
  a_shift_edge_seen :
  assert property (p_shift_edge_seen);

  property p_prep_then_advance;
    @(posedge clk) disable iff (!rst_n || kill) (prep && !compressed) |=> advance ##1 shift_load;
  endproperty
  a_prep_then_advance :
  assert property (p_prep_then_advance);

  property p_prep_then_strobe;
    @(posedge clk) disable iff (!rst_n || kill) (prep && compressed) |=> chan_strobe && !advance;
  endproperty
  a_prep_then_strobe :
  assert property (p_prep_then_strobe);

  property p_strobe_compressed;
    @(posedge clk) disable iff (!rst_n) chan_strobe |-> compressed;
  endproperty
  a_strobe_compressed :
  assert property (p_strobe_compressed);

  property p_strobe_with_advance;
    @(posedge clk) disable iff (!rst_n) (compressed && advance) |-> chan_strobe;
  endproperty
  a_strobe_with_advance :
  assert property (p_strobe_with_advance);

  // No clock edge in the fill periods
  property p_fill_quiet;
    @(posedge clk) disable iff (!rst_n) (compressed && (load_first_q || fill_q) && !shift_load)
        |-> !enable_next;
  endproperty
  a_fill_quiet :
  assert property (p_fill_quiet);

  property p_advance_then_shift_load;
    @(posedge clk) disable iff (!rst_n || kill) advance |=> shift_load;
  endproperty
  a_advance_then_shift_load :
  assert property (p_advance_then_shift_load);

  property p_advance_apart;
    @(posedge clk) disable iff (!rst_n) !(advance && shift_load);
  endproperty
  a_advance_apart :
  assert property (p_advance_apart);

  property p_gate_moves_with_se_low;
    @(posedge clk) disable iff (!rst_n) (so_release || so_engage) |-> !se_next && !enable_next;
  endproperty
  a_gate_moves_with_se_low :
  assert property (p_gate_moves_with_se_low);

  property p_unload_done_last;
    @(posedge clk) disable iff (!rst_n) unload_done |-> !se_next && !enable_next && !shift_load;
  endproperty
  a_unload_done_last :
  assert property (p_unload_done_last);

  property p_quiet_when_killed;
    @(posedge clk) disable iff (!rst_n)
      kill |=> (state_q == SEQ_IDLE) && !stage1_q.load_start && !stage2_q.shift_start;
  endproperty
  a_quiet_when_killed :
  assert property (p_quiet_when_killed);

  // Formal twins: pulse order and spacing in a capture window, one cycle
  // ahead of the CUT pins
  logic                core_pulse_next;
  logic                half_pulse_next;
  logic                se_rise_next;
  logic                se_next_last_q;
  logic                core_next_last_q;
  logic                capture_q;
  logic [WINDOW_W-1:0] core_count_q;
  logic [WINDOW_W-1:0] half_count_q;
  logic [WINDOW_W-1:0] since_core_q;
  logic [WINDOW_W-1:0] since_half_q;
  logic [WINDOW_W-1:0] se_low_q;

  assign core_pulse_next = clk_en_core_next && !se_next;
  assign half_pulse_next = clk_en_half_next && !se_next;
  assign se_rise_next    = se_next && !se_next_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_next_last_q   <= 1'b0;
      core_next_last_q <= 1'b0;
      capture_q        <= 1'b0;
      core_count_q     <= '0;
      half_count_q     <= '0;
      since_core_q     <= '1;
      since_half_q     <= '1;
      se_low_q         <= '0;
    end else begin
      se_next_last_q   <= se_next;
      core_next_last_q <= core_pulse_next;

      if (kill || run_start || (enable_next && se_next)) begin
        capture_q    <= 1'b0;
        core_count_q <= '0;
        half_count_q <= '0;
      end else begin
        if (core_pulse_next || half_pulse_next) capture_q <= 1'b1;
        if (core_pulse_next) core_count_q <= core_count_q + 1'b1;
        if (half_pulse_next) half_count_q <= half_count_q + 1'b1;
      end

      if (core_pulse_next) begin
        since_core_q <= WINDOW_W'(1);
      end else if (since_core_q != '1) begin
        since_core_q <= since_core_q + 1'b1;
      end
      if (half_pulse_next) begin
        since_half_q <= WINDOW_W'(1);
      end else if (since_half_q != '1) begin
        since_half_q <= since_half_q + 1'b1;
      end

      if (se_next) begin
        se_low_q <= '0;
      end else if (se_low_q != '1) begin
        se_low_q <= se_low_q + 1'b1;
      end
    end
  end

  property p_window_counts;
    @(posedge clk) disable iff (!rst_n || kill) capture_q && se_rise_next |->
        (core_count_q == WINDOW_W'(core_pulses) + 1'b1)
        && (half_count_q == WINDOW_W'(half_pulses) + 1'b1)
        && (since_half_q == WINDOW_W'(se_trail) + 1'b1);
  endproperty
  a_window_counts :
  assert property (p_window_counts);

  property p_se_low_through_window;
    @(posedge clk) disable iff (!rst_n) (core_pulse_next || half_pulse_next) && capture_q |->
        se_low_q != '0;
  endproperty
  a_se_low_through_window :
  assert property (p_se_low_through_window);

  property p_core_launch_capture;
    @(posedge clk) disable iff (!rst_n) core_pulse_next |->
        (half_count_q == '0) && ((core_count_q == '0) ?
        (se_low_q == WINDOW_W'(se_lead)) : core_next_last_q);
  endproperty
  a_core_launch_capture :
  assert property (p_core_launch_capture);

  property p_half_launch_capture;
    @(posedge clk) disable iff (!rst_n) half_pulse_next |-> (core_count_q != '0) &&
        ((half_count_q == '0) ? ((since_core_q == WINDOW_W'(stagger))
        || (since_core_q == WINDOW_W'(stagger) + 1'b1)) : (since_half_q == WINDOW_W'(2)));
  endproperty
  a_half_launch_capture :
  assert property (p_half_launch_capture);
`endif

endmodule
