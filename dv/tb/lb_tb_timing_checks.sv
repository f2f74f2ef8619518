// Shift and capture timing of the CUT controls, recomputed from the program of the run
module lb_tb_timing_checks
  import lb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    input logic     kill,
    input cut_req_t cut_req,
    input logic     half_phase,
    input lb_prog_t prog
);

  int unsigned     failures = 0;
  longint unsigned shift_periods = 0;
  longint unsigned windows = 0;
  longint unsigned loads_on_high_phase = 0;
  longint unsigned loads_on_low_phase = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("%0t: TIMING %s", $time, text);
  endfunction

  // Program terms
  longint unsigned load_cycles;
  longint unsigned period;
  longint unsigned unload_start;
  longint unsigned exit_cycle;
  int unsigned     core_total;
  int unsigned     half_total;

  always_comb begin
    load_cycles = longint'(prog.shift_len) * longint'(prog.shift_div);
    period = load_cycles + longint'(prog.window);
    unload_start = longint'(T_ENTRY) + longint'(prog.patterns) * longint'(prog.intervals) * period;
    exit_cycle = unload_start + load_cycles;
    core_total = int'(prog.core_pulses) + 1;
    half_total = int'(prog.half_pulses) + 1;
  end

  // Cycle of the run, counted from the first cycle with test mode high
  logic                  mode_last;
  logic                  enable_last;
  logic                  se_last;
  logic [NUM_CHAINS-1:0] si_last;
  logic                  killed;
  longint unsigned       count;
  longint unsigned       t;
  logic                  running;
  logic                  quiet;

  // A kill moves the outputs within the abort bound, so we stop checking at the pin
  always_comb begin
    t = (cut_req.test_mode && !mode_last) ? 0 : count;
    quiet = !rst_n || kill || killed;
    running = enable && cut_req.test_mode && !quiet && prog.shift_div != 0 && prog.window != 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_last <= 1'b0;
      enable_last <= 1'b0;
      se_last <= 1'b0;
      si_last <= '0;
      killed <= 1'b0;
      count <= 0;
    end else begin
      mode_last <= cut_req.test_mode;
      enable_last <= cut_req.clk_en_core || cut_req.clk_en_half;
      se_last <= cut_req.se;
      si_last <= cut_req.si;
      killed <= cut_req.test_mode && (killed || kill);
      count <= t + 1;
    end
  end

  // Shift period and capture window of this cycle
  longint unsigned offset;
  int unsigned     shift_phase;
  int unsigned     w;
  logic            in_shift;
  logic            shift_start;
  logic            in_window;
  logic            window_last;
  logic            core;
  logic            half;

  always_comb begin
    offset = (t >= T_ENTRY) ? (t - longint'(T_ENTRY)) % period : 0;
    shift_phase = int'(offset % longint'(prog.shift_div));
    in_shift = running && t >= T_ENTRY && t < exit_cycle && offset < load_cycles;
    shift_start = in_shift && shift_phase == 0;
    in_window = running && t >= T_ENTRY && t < unload_start && offset >= load_cycles;
    w = in_window ? int'(offset - load_cycles) : 0;
    window_last = in_window && w == int'(prog.window) - 1;
    core = in_window && cut_req.clk_en_core;
    half = in_window && cut_req.clk_en_half;
  end

  // Window history, up to the end of the previous cycle
  int unsigned     core_seen;
  int unsigned     half_seen;
  logic            core_ended;
  logic            released;
  longint unsigned release_cycle;
  longint unsigned last_core_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_seen <= 0;
      half_seen <= 0;
      core_ended <= 1'b0;
      released <= 1'b0;
      release_cycle <= 0;
      last_core_cycle <= 0;
    end else if (!in_window || window_last) begin
      core_seen <= 0;
      half_seen <= 0;
      core_ended <= 1'b0;
      released <= 1'b0;
    end else begin
      if (core) begin
        core_seen <= core_seen + 1;
        last_core_cycle <= t;
      end
      if (half) half_seen <= half_seen + 1;
      if (core_seen != 0 && !cut_req.clk_en_core) core_ended <= 1'b1;
      if (!released && !cut_req.so_gate) begin
        released <= 1'b1;
        release_cycle <= t;
      end
    end
  end

  // Coverage of the load phases and counts for the test summary
  always_ff @(posedge clk) begin
    if (rst_n && shift_start && offset == 0) begin
      if (half_phase) loads_on_high_phase <= loads_on_high_phase + 1;
      else loads_on_low_phase <= loads_on_low_phase + 1;
    end
    if (rst_n && shift_start) shift_periods <= shift_periods + 1;
    if (rst_n && window_last) windows <= windows + 1;
  end

  // Shift: one edge of both domains per period, never on the edge that moves si or samples so
  sample_edge_quiet :
  assert property (@(posedge clk) disable iff (quiet)
    shift_start |-> !enable_last)
  else fail($sformatf("run cycle %0d: CUT edge on the edge that starts a shift period", t));

  si_moves_at_period_start :
  assert property (@(posedge clk) disable iff (quiet)
    running && mode_last && cut_req.si != si_last |-> shift_start)
  else fail($sformatf("run cycle %0d: si changed inside a shift period or window", t));

  shift_edge_both_domains :
  assert property (@(posedge clk) disable iff (quiet)
    in_shift && (cut_req.clk_en_core || cut_req.clk_en_half) |->
      cut_req.clk_en_core && cut_req.clk_en_half && half_phase && shift_phase <= 1 && cut_req.se)
  else fail($sformatf("run cycle %0d: shift edge in period phase %0d", t, shift_phase));

  shift_edge_once :
  assert property (@(posedge clk) disable iff (quiet)
    in_shift && shift_phase == 1 |-> enable_last != cut_req.clk_en_core)
  else fail($sformatf("run cycle %0d: not exactly one shift edge in the period", t));

  // Capture: core pulses back to back, then the half pulses on every other cycle
  core_launch_capture :
  assert property (@(posedge clk) disable iff (quiet)
    core_ended |-> !core)
  else fail($sformatf("run cycle %0d: core pulses not one clk period apart", t));

  half_launch_capture :
  assert property (@(posedge clk) disable iff (quiet)
    half && half_seen + 1 < half_total |-> ##1 !cut_req.clk_en_half ##1 cut_req.clk_en_half)
  else fail($sformatf("run cycle %0d: half pulses not one half-rate period apart", t));

  half_count :
  assert property (@(posedge clk) disable iff (quiet)
    half_seen >= half_total |-> !half)
  else fail($sformatf("run cycle %0d: more than %0d half pulses", t, half_total));

  core_before_half :
  assert property (@(posedge clk) disable iff (quiet)
    half_seen != 0 |-> !core)
  else fail($sformatf("run cycle %0d: core pulse after a half pulse", t));

  window_pulse_counts :
  assert property (@(posedge clk) disable iff (quiet)
    window_last |->
      core_seen + int'(core) == core_total && half_seen + int'(half) == half_total)
  else
    fail($sformatf(
         "run cycle %0d: window ended with %0d core and %0d half pulses, expected %0d and %0d",
         t, core_seen + int'(core), half_seen + int'(half), core_total, half_total));

  // No cross-domain capture at speed
  stagger_between_domains :
  assert property (@(posedge clk) disable iff (quiet)
    half && half_seen == 0 |->
      core_seen == core_total && t - last_core_cycle >= longint'(prog.stagger) &&
      t - last_core_cycle <= longint'(prog.stagger) + 1 && t - last_core_cycle >= MIN_STAGGER)
  else
    fail($sformatf("run cycle %0d: first half pulse %0d cycles after the last core pulse", t,
                   t - last_core_cycle));

  // Scan enable low and the scan outputs released from the first to the last pulse
  pulse_conditions :
  assert property (@(posedge clk) disable iff (quiet)
    core || half |-> !cut_req.se && !cut_req.so_gate)
  else fail($sformatf("run cycle %0d: capture pulse with se %0b, so_gate %0b", t, cut_req.se,
                      cut_req.so_gate));

  se_steady :
  assert property (@(posedge clk) disable iff (quiet)
    in_window && core_seen + half_seen != 0 && core_seen + half_seen < core_total + half_total
      |-> !cut_req.se)
  else fail($sformatf("run cycle %0d: scan enable high between capture pulses", t));

  se_low_from_window_start :
  assert property (@(posedge clk) disable iff (quiet)
    in_window && w == 0 |-> !cut_req.se)
  else fail($sformatf("run cycle %0d: scan enable high in the first window cycle", t));

  so_release_lead :
  assert property (@(posedge clk) disable iff (quiet)
    core && core_seen == 0 |-> released && t - release_cycle == longint'(prog.so_release))
  else
    fail($sformatf("run cycle %0d: first core pulse %0d cycles after the so_gate release, %0d", t,
                   released ? t - release_cycle : 0, prog.so_release));

  so_gate_after_last_half :
  assert property (@(posedge clk) disable iff (quiet)
    half && half_seen + 1 == half_total |=> cut_req.so_gate)
  else fail($sformatf("run cycle %0d: so_gate not re-engaged after the last half pulse", t));

  se_rise_after_gate :
  assert property (@(posedge clk) disable iff (quiet)
    in_window && w != 0 && cut_req.se && !se_last |->
      cut_req.so_gate && half_seen == half_total &&
      w + int'(prog.se_settle) <= int'(prog.window))
  else fail($sformatf("run cycle %0d: scan enable rose in window cycle %0d", t, w));

  se_high_at_window_end :
  assert property (@(posedge clk) disable iff (quiet)
    window_last |-> cut_req.se && cut_req.so_gate)
  else fail($sformatf("run cycle %0d: window ended with scan enable low", t));

endmodule
