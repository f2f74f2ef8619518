// Invariants of the CUT controls and the stimulation outputs
module lb_tb_checks
  import lb_pkg::*;
#(
    parameter int unsigned STIM_W = 16,
    parameter logic [STIM_W-1:0] STIM_SAFE = '0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable,
    input cut_req_t                 cut_req,
    input logic                     half_phase,
    input logic                     iso_active,
    input logic        [STIM_W-1:0] stim_in,
    input logic        [STIM_W-1:0] stim_out,
    input int unsigned              window_pulses,
    input logic                     pmu_req = 1'b0,
    input logic                     pmu_gnt = 1'b1
);

  int unsigned failures = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("%0t: ASSERTION %s", $time, text);
  endfunction

  // Capture pulses since scan enable fell
  logic        capture;
  int unsigned pulses;

  assign capture = cut_req.test_mode && !cut_req.se && (cut_req.clk_en_core || cut_req.clk_en_half);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulses <= 0;
    end else if (cut_req.se || !cut_req.test_mode) begin
      pulses <= 0;
    end else if (capture) begin
      pulses <= pulses + 1;
    end
  end

  // Scan enable
  se_steady_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    cut_req.test_mode && pulses != 0 && pulses < window_pulses |-> !cut_req.se)
  else fail($sformatf("scan enable rose after %0d of %0d capture pulses", pulses, window_pulses));

  window_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    cut_req.test_mode && cut_req.se && pulses != 0 |-> pulses == window_pulses)
  else fail($sformatf("window closed after %0d of %0d capture pulses", pulses, window_pulses));

  // Clock enables
  half_enable_on_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    cut_req.clk_en_half |-> half_phase)
  else fail("half enable with half_phase low");

  quiet_outside_test :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    !cut_req.test_mode |-> !cut_req.clk_en_core && !cut_req.clk_en_half && !cut_req.se)
  else fail("clock or scan enable outside test mode");

  // Stimulation outputs
  isolated_in_test :
  assert property (@(posedge clk) disable iff (!enable)
    cut_req.test_mode || !cut_req.rst_n |-> iso_active)
  else
    fail($sformatf(
         "isolation off with test mode %b and CUT reset %b", cut_req.test_mode, cut_req.rst_n));

  // From the grant (isolation on with the request and the grant pin high) until the CUT leaves
  // its re-reset, once per request. A testbench that leaves pmu_req open does without this
  // check. The grant pin is needed because isolation can already be on when the request
  // rises, in a run that takes over the release after a reset, and a run that ends before
  // its grant does not re-reset the CUT.
  logic guarded;
  logic guard_reset_seen;
  logic guard_spent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guarded <= 1'b0;
      guard_reset_seen <= 1'b0;
      guard_spent <= 1'b0;
    end else if (guarded && guard_reset_seen && cut_req.rst_n) begin
      guarded <= 1'b0;
      guard_reset_seen <= 1'b0;
      guard_spent <= pmu_req;
    end else if (guarded) begin
      guard_reset_seen <= guard_reset_seen || !cut_req.rst_n;
    end else if (guard_spent) begin
      guard_spent <= pmu_req;
    end else begin
      guarded <= pmu_req && pmu_gnt && iso_active;
    end
  end

  safe_until_rereset :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    guarded |-> iso_active && stim_out == STIM_SAFE)
  else fail($sformatf("stim_out %h, isolation %0b before the CUT re-reset", stim_out, iso_active));

  stim_clamp :
  assert property (@(posedge clk) disable iff (!enable)
    stim_out == (iso_active ? STIM_SAFE : stim_in))
  else fail($sformatf("stim_out %h with isolation %0b", stim_out, iso_active));

endmodule
