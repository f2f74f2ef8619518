// Kill path of lb_pwr with free sequencer and lb_occ inputs
module lb_fv_pwr_kill
  import lb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pmu_gnt,
    input logic                 pmu_abort,
    input logic                 half_phase,
    input logic [   EXIT_W-1:0] rereset,
    input logic [   EXIT_W-1:0] iso_hold,
    input logic [TIMEOUT_W-1:0] grant_timeout,
    input logic                 run_go,
    input logic                 hold_reset,
    input logic                 keep_isolation,
    input logic                 se_next,
    input logic                 clk_en_core_next,
    input logic                 clk_en_half_next,
    input logic                 unload_done
);

  localparam int unsigned WAIT_W = 3;

  logic    pmu_req;
  logic    run_start;
  logic    kill;
  logic    granted;
  logic    pwr_end;
  lb_end_e pwr_end_code;
  logic    cut_test_mode;
  logic    cut_se;
  logic    cut_clk_en_core;
  logic    cut_clk_en_half;
  logic    cut_rst_n;
  logic    iso_active;

  lb_pwr u_pwr (
      .clk             (clk),
      .rst_n           (rst_n),
      .pmu_req         (pmu_req),
      .pmu_gnt         (pmu_gnt),
      .pmu_abort       (pmu_abort),
      .half_phase      (half_phase),
      .rereset         (rereset),
      .iso_hold        (iso_hold),
      .grant_timeout   (grant_timeout),
      .run_go          (run_go),
      .hold_reset      (hold_reset),
      .keep_isolation  (keep_isolation),
      .se_next         (se_next),
      .clk_en_core_next(clk_en_core_next),
      .clk_en_half_next(clk_en_half_next),
      .unload_done     (unload_done),
      .run_start       (run_start),
      .kill            (kill),
      .granted         (granted),
      .pwr_end         (pwr_end),
      .pwr_end_code    (pwr_end_code),
      .cut_test_mode   (cut_test_mode),
      .cut_se          (cut_se),
      .cut_clk_en_core (cut_clk_en_core),
      .cut_clk_en_half (cut_clk_en_half),
      .cut_rst_n       (cut_rst_n),
      .iso_active      (iso_active)
  );

  // Environment
  logic started = 1'b0;
  logic half_last;
  logic [EXIT_W-1:0] rereset_last;
  logic [EXIT_W-1:0] iso_hold_last;
  logic [TIMEOUT_W-1:0] grant_timeout_last;

  always_ff @(posedge clk) begin
    started            <= 1'b1;
    half_last          <= half_phase;
    rereset_last       <= rereset;
    iso_hold_last      <= iso_hold;
    grant_timeout_last <= grant_timeout;
  end

  // A fixed program, and the check refuses zero exit counts
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (half_phase != half_last);
    if (started) assume (rereset == rereset_last);
    if (started) assume (iso_hold == iso_hold_last);
    if (started) assume (grant_timeout == grant_timeout_last);
    assume (rereset != '0);
    assume (iso_hold != '0);
    assume (grant_timeout < TIMEOUT_W'(6));
  end

  // Reference synchronizers and arming, from the power window rules
  logic gnt_seen_1;
  logic gnt_seen;
  logic abort_seen_1;
  logic abort_seen;
  logic request_last;
  logic [WAIT_W-1:0] request_cycles;
  logic armed_q;
  logic armed;
  logic killed_q;
  logic first_kill;
  logic withdrawn;
  logic grant_in_time;
  logic take_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_seen_1   <= 1'b0;
      gnt_seen     <= 1'b0;
      abort_seen_1 <= 1'b0;
      abort_seen   <= 1'b0;
    end else begin
      gnt_seen_1   <= pmu_gnt;
      gnt_seen     <= gnt_seen_1;
      abort_seen_1 <= pmu_abort;
      abort_seen   <= abort_seen_1;
    end
  end

  assign grant_in_time = (grant_timeout == '0) || (TIMEOUT_W'(request_cycles) < grant_timeout);
  assign armed = armed_q && pmu_req;
  assign first_kill = armed && !killed_q && (abort_seen || !gnt_seen);
  assign take_grant = pmu_req && !armed && !withdrawn && gnt_seen && !abort_seen && grant_in_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_last   <= 1'b0;
      request_cycles <= '0;
      armed_q        <= 1'b0;
      killed_q       <= 1'b0;
      withdrawn      <= 1'b0;
    end else begin
      request_last <= pmu_req;
      if (!pmu_req) begin
        request_cycles <= '0;
      end else if (request_cycles != '1) begin
        request_cycles <= request_cycles + 1'b1;
      end
      if (take_grant) begin
        armed_q <= 1'b1;
      end else if (!pmu_req) begin
        armed_q <= 1'b0;
      end
      if (first_kill) begin
        killed_q <= 1'b1;
      end else if (!pmu_req) begin
        killed_q <= 1'b0;
      end
      if (!pmu_req) begin
        withdrawn <= 1'b0;
      end else if (!armed && abort_seen) begin
        withdrawn <= 1'b1;
      end
    end
  end

  // Kill seen in cycle t, outputs safe in cycle t + 1
  logic kill_seen_q;
  logic outputs_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_seen_q <= 1'b0;
    end else begin
      kill_seen_q <= first_kill;
    end
  end

  assign outputs_safe = !cut_test_mode && !cut_se && !cut_clk_en_core && !cut_clk_en_half &&
      !cut_rst_n && iso_active;

  always_comb begin
    if (started && rst_n) begin
      assert (granted == armed);
      assert (!kill_seen_q || outputs_safe);
    end
  end

endmodule
