// Cover points of the lockstep test plan, from the pins and the testbench's run events

`define LS_COVER(name, expr) \
  name: cover property (@(posedge tb.clk) (expr));

module lb_ls_tb_cover
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;
#(
    parameter lb_lockstep_cfg_t CFG = LB_LOCKSTEP_CFG_DEFAULT
) (
    lb_ls_tb_if tb
);

  // Run events, one hit in the cycle after a count moves
  int unsigned                 seen  [NUM_NOTES];
  logic        [NUM_NOTES-1:0] noted;

  initial begin
    foreach (seen[i]) seen[i] = 0;
    noted = '0;
  end

  always @(posedge tb.clk) begin
    foreach (seen[i]) begin
      noted[i] <= tb.notes[i] != seen[i];
      seen[i]  <= tb.notes[i];
    end
  end

  // Pin history
  logic rst_last;
  logic main_rst_last;
  logic err_last;
  logic stalled_last;
  logic accepted;
  logic handed;
  logic stalled;

  assign accepted = tb.main_req.valid && tb.main_rsp.ready;
  assign handed   = tb.sys_req.valid && tb.sys_rsp.ready;
  assign stalled  = tb.sys_req.valid && !tb.sys_rsp.ready;

  initial begin
    rst_last = 1'b0;
    main_rst_last = 1'b0;
    err_last = 1'b0;
    stalled_last = 1'b0;
  end

  always @(posedge tb.clk) begin
    rst_last <= tb.rst_n;
    main_rst_last <= tb.main_rst_n;
    err_last <= tb.err;
    stalled_last <= stalled;
  end

  // Pins
  `LS_COVER(c_accept, accepted)
  `LS_COVER(c_handover, handed)
  `LS_COVER(c_stall, stalled)
  `LS_COVER(c_stall_released, stalled_last && handed)
  `LS_COVER(c_response_main, tb.main_rsp.rvalid)
  `LS_COVER(c_response_chk, tb.chk_rsp.rvalid)
  `LS_COVER(c_irq_main, tb.main_rsp.irq != '0)
  `LS_COVER(c_error_rise, tb.err && !err_last)
  `LS_COVER(c_error_clear, !tb.err && err_last && tb.rst_n)
  `LS_COVER(c_core_release, tb.main_rst_n && !main_rst_last)
  `LS_COVER(c_core_reset, !tb.main_rst_n && main_rst_last && tb.rst_n)
  `LS_COVER(c_block_release, tb.rst_n && !rst_last)
  `LS_COVER(c_accept_first_cycle, accepted && tb.main_rst_n && !main_rst_last)
  `LS_COVER(c_handover_in_reset, handed && !tb.main_rst_n)
  `LS_COVER(c_handover_contained, handed && tb.err)

  // Run events
  `LS_COVER(c_mismatch_main, noted[NOTE_MISMATCH_MAIN])
  `LS_COVER(c_mismatch_chk, noted[NOTE_MISMATCH_CHK])
  `LS_COVER(c_state_fault, noted[NOTE_STATE_FAULT])
  `LS_COVER(c_discard, noted[NOTE_DISCARD])
  `LS_COVER(c_protocol_error, noted[NOTE_PROTOCOL_ERROR])
  `LS_COVER(c_core_reset_traffic, noted[NOTE_CORE_RESET_TRAFFIC])
  `LS_COVER(c_core_reset_idle, noted[NOTE_CORE_RESET_IDLE])
  `LS_COVER(c_short_reset_request, noted[NOTE_SHORT_RESET_REQUEST])
  `LS_COVER(c_block_reset_traffic, noted[NOTE_BLOCK_RESET_TRAFFIC])
  `LS_COVER(c_full_rate, noted[NOTE_FULL_RATE])
  `LS_COVER(c_queue_full, noted[NOTE_QUEUE_FULL])
  `LS_COVER(c_open_limit, noted[NOTE_OPEN_LIMIT])
  `LS_COVER(c_selftest_pass, noted[NOTE_SELFTEST_PASS])
  `LS_COVER(c_selftest_fail, noted[NOTE_SELFTEST_FAIL])
  `LS_COVER(c_inject, noted[NOTE_INJECT])
  `LS_COVER(c_inject_refused, noted[NOTE_INJECT_REFUSED])

endmodule
