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

endmodule
