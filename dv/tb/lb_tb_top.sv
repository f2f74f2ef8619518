// Field build on the CUT model, with the PMU model, APB requester and scoreboard
module lb_tb_top;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;

  localparam lb_cfg_t CFG = lb_tb_cfg_pkg::CFG;
  localparam int unsigned STIM_W = int'(CFG.stim_width);

  `include "lb_tb_harness.svh"

  // Design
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

  assign sig_valid = dut.u_core.sig_valid;
  assign sig_interval = dut.u_core.sig_interval;
  assign sig_value = dut.u_core.sig_value;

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
