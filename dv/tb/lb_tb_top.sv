// Field build on the CUT model, with the PMU model, APB requester and scoreboard
module lb_tb_top;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;

  localparam lb_cfg_t CFG = lb_tb_cfg_pkg::CFG;
  localparam int unsigned STIM_W = int'(CFG.stim_width);

  logic                         clk;
  logic                         clk_half;
  logic                         half_phase;
  longint unsigned              edge_count;
  logic                         rst_n;
  logic                         reset_applied;

  apb_req_t                     apb_req;
  apb_rsp_t                     apb_rsp;
  logic                         irq;
  logic                         pmu_req;
  logic                         pmu_gnt;
  logic                         pmu_abort;
  cut_req_t                     cut_req;
  cut_rsp_t                     cut_rsp;
  logic            [      31:0] cut_so;
  logic            [STIM_W-1:0] stim_in;
  logic            [STIM_W-1:0] stim_out;
  logic                         iso_active;
  logic                         fail_lock;
  int unsigned                  window_pulses;

  // Clocks and reset
  lb_tb_clock u_clock (
      .clk       (clk),
      .clk_half  (clk_half),
      .half_phase(half_phase),
      .edge_count(edge_count)
  );

  // The block starts unreset, as after power-up, and the checks start with the first reset
  initial begin
    rst_n = 1'b1;
    reset_applied = 1'b0;
  end

  // Design
  assign cut_rsp.half_phase = half_phase;
  assign cut_rsp.so = cut_so;

  lb_field #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq       (irq),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort),
      .cut_req   (cut_req),
      .cut_rsp   (cut_rsp),
      .stim_in   (stim_in),
      .stim_out  (stim_out),
      .iso_active(iso_active),
      .fail_lock (fail_lock)
  );

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim_in)
  );

  // Bus and power models
  lb_tb_apb_bfm u_apb (
      .clk       (clk),
      .edge_count(edge_count),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp)
  );

  lb_tb_pmu u_pmu (
      .clk       (clk),
      .edge_count(edge_count),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort)
  );

  // Invariants
  lb_tb_checks #(
      .STIM_W   (STIM_W),
      .STIM_SAFE(CFG.stim_safe[STIM_W-1:0])
  ) u_checks (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (reset_applied),
      .cut_req      (cut_req),
      .half_phase   (half_phase),
      .iso_active   (iso_active),
      .stim_in      (stim_in),
      .stim_out     (stim_out),
      .window_pulses(window_pulses),
      .pmu_req      (pmu_req),
      .pmu_gnt      (pmu_gnt)
  );

  // Shift and capture timing against the program of the run
  lb_prog_t timing_prog;
  logic     timing_active;

  initial begin
    timing_prog = '0;
    timing_active = 1'b0;
  end

  always @(negedge clk) begin
    if (sb != null) begin
      timing_prog = sb.armed_program();
      timing_active = reset_applied && sb.state == SB_RUN;
    end
  end

  lb_tb_timing_checks u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (timing_active),
      .kill      (pmu_abort || !pmu_gnt),
      .cut_req   (cut_req),
      .half_phase(half_phase),
      .prog      (timing_prog)
  );

  // Monitor: every cycle at its falling edge, into the scoreboard
  lb_tb_scoreboard sb;
  lb_tb_obs_t      obs;

  initial begin
    sb = new(CFG);
    window_pulses = 0;
  end

  always @(negedge clk) begin
    obs.rst_n = rst_n;
    obs.cut = cut_req;
    obs.half_phase = half_phase;
    obs.so = cut_so;
    obs.pmu_req = pmu_req;
    obs.pmu_gnt = pmu_gnt;
    obs.pmu_abort = pmu_abort;
    obs.iso_active = iso_active;
    obs.fail_lock = fail_lock;
    obs.irq = irq;
    obs.sig_valid = dut.u_core.sig_valid;
    obs.sig_interval = dut.u_core.sig_interval;
    obs.sig_value = dut.u_core.sig_value;
    if (reset_applied) sb.sample(edge_count, obs);
  end

  // Tests
  `include "lb_tb_test_lib.svh"
  `include "post_default.svh"
  `include "apb_run.svh"
  `include "periodic_run.svh"
  `include "failing_run.svh"
  `include "abort_run.svh"
  `include "config_check.svh"
  `include "reset_run.svh"
  `include "timing_range.svh"
  `include "random_range.svh"
  `include "hold_range.svh"
  `include "corners.svh"
  `include "toggles.svh"
  `include "abort_sweep.svh"
  `include "pmu_cases.svh"
  `include "lock_cases.svh"
  `include "post_retry.svh"
  `include "start_collisions.svh"
  `include "reset_cases.svh"
  `include "netlist_run.svh"
  `include "periodic_ends.svh"
  `include "release_cases.svh"

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "post_default";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d, %s build", name, seed, CFG.post_enable ? "POST" : "no-POST");
    case (name)
      "post_default": post_default();
      "apb_run": apb_run();
      "periodic_run": periodic_run();
      "failing_run": failing_run();
      "abort_run": abort_run();
      "config_check": config_check();
      "reset_run": reset_run();
      "timing_range", "timing_range_short": timing_range();
      "random_range", "random_range_short": random_range();
      "hold_range": hold_range();
      "corners": corners();
      "toggles": toggles();
      "abort_sweep": abort_sweep();
      "pmu_cases": pmu_cases();
      "lock_cases", "lock_cases_refused": lock_cases();
      "post_retry": post_retry();
      "start_collisions", "start_collisions_post": start_collisions();
      "reset_cases", "reset_cases_post": reset_cases();
      "netlist_run": netlist_run();
      "periodic_ends": periodic_ends();
      "release_cases", "release_cases_refused": release_cases();
      default: begin
        sb.error(edge_count, $sformatf("unknown test %s", name));
      end
    endcase
    finish_test();
  end

  // Watchdog
  always @(posedge clk) begin
    if (edge_count > watchdog_limit) begin
      sb.error(edge_count, $sformatf("watchdog: no end after %0d cycles", watchdog_limit));
      finish_test();
    end
  end

endmodule
