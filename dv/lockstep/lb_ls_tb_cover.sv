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

  // Test plan. Model events are those of the cycle before the edge that registers them,
  // and the marks are counted by the tests once they have checked the event.
  localparam int unsigned WIDTH = $bits(lb_lockstep_bus_req_t) + $bits(lb_lockstep_side_t);

  int unsigned                                 marks_seen        [lb_ls_test_pkg::NUM_MARKS];
  logic        [lb_ls_test_pkg::NUM_MARKS-1:0] marked;
  logic                                        model_mismatch;
  logic                                        model_fail;
  logic                                        model_pass;
  logic                                        model_protocol;
  logic                                        model_inject;
  logic                                        model_refused;
  logic                                        model_discard;
  logic                                        model_queue_error;
  logic                                        reset_with_open;
  logic                                        busy_last;
  logic                                        apb_access;
  logic                                        inject_write;

  initial begin
    foreach (marks_seen[i]) marks_seen[i] = 0;
    marked = '0;
    model_mismatch = 1'b0;
    model_fail = 1'b0;
    model_pass = 1'b0;
    model_protocol = 1'b0;
    model_inject = 1'b0;
    model_refused = 1'b0;
    model_discard = 1'b0;
    model_queue_error = 1'b0;
    reset_with_open = 1'b0;
    busy_last = 1'b0;
  end

  always @(posedge tb.clk) begin
    foreach (marks_seen[i]) begin
      marked[i] <= lb_ls_test_pkg::lb_ls_marks::hits[i] != marks_seen[i];
      marks_seen[i] <= lb_ls_test_pkg::lb_ls_marks::hits[i];
    end
    busy_last <= accepted || tb.sys_req.valid;
    if (lb_ls_tb_top.env != null) begin
      model_mismatch <= lb_ls_tb_top.env.model.ev_mismatch;
      model_fail <= lb_ls_tb_top.env.model.ev_fail;
      model_pass <= lb_ls_tb_top.env.model.ev_pass;
      model_protocol <= lb_ls_tb_top.env.model.ev_protocol;
      model_inject <= lb_ls_tb_top.env.model.ev_inject;
      model_refused <= lb_ls_tb_top.env.model.ev_inject_refused;
      model_discard <= lb_ls_tb_top.env.model.ev_discard;
      model_queue_error <= lb_ls_tb_top.env.model.ev_queue_error;
      reset_with_open <= !tb.main_rst_n && main_rst_last && tb.rst_n &&
          lb_ls_tb_top.env.model.open > 0;
    end
  end

  assign apb_access   = tb.apb_req.psel && tb.apb_req.penable;
  assign inject_write = apb_access && tb.apb_req.pwrite && tb.apb_req.paddr == ADDR_INJECT;

  // Errors of every kind
  `LS_COVER(cp_ls_error_mismatch, model_mismatch)
  `LS_COVER(cp_ls_error_queue, model_queue_error)
  `LS_COVER(cp_ls_error_queue_entry, marked[lb_ls_test_pkg::MARK_ENTRY_ERROR])
  `LS_COVER(cp_ls_error_write_address, marked[lb_ls_test_pkg::MARK_WRITE_ADDR_ERROR])
  `LS_COVER(cp_ls_error_read_address, marked[lb_ls_test_pkg::MARK_READ_ADDR_ERROR])
  `LS_COVER(cp_ls_error_release_parity, marked[lb_ls_test_pkg::MARK_RELEASE_ERROR])
  `LS_COVER(cp_ls_error_side_parity, marked[lb_ls_test_pkg::MARK_SIDE_ERROR])
  `LS_COVER(cp_ls_error_selftest, model_fail)
  `LS_COVER(cp_ls_error_protocol, model_protocol)
  `LS_COVER(cp_ls_upset_delay_line, marked[lb_ls_test_pkg::MARK_DELAY_UPSET])

  // Self-test
  `LS_COVER(cp_ls_selftest_pass, model_pass)
  `LS_COVER(cp_ls_selftest_fail_stuck_0, marked[lb_ls_test_pkg::MARK_SELFTEST_STUCK_0])
  `LS_COVER(cp_ls_selftest_fail_stuck_1, marked[lb_ls_test_pkg::MARK_SELFTEST_STUCK_1])

  // Requests that meet
  `LS_COVER(cp_ls_meet_mismatch_reset, marked[lb_ls_test_pkg::MARK_MEET_MISMATCH_RESET])
  `LS_COVER(cp_ls_meet_response_reset, marked[lb_ls_test_pkg::MARK_MEET_RESPONSE_RESET])
  `LS_COVER(cp_ls_meet_inject_selftest, marked[lb_ls_test_pkg::MARK_MEET_INJECT_SELFTEST])
  `LS_COVER(cp_ls_meet_inject_reset, marked[lb_ls_test_pkg::MARK_MEET_INJECT_RESET])
  `LS_COVER(cp_ls_meet_inject_contained, marked[lb_ls_test_pkg::MARK_MEET_INJECT_CONTAINED])
  `LS_COVER(cp_ls_meet_error_handover, marked[lb_ls_test_pkg::MARK_MEET_ERROR_HANDOVER])
  `LS_COVER(cp_ls_meet_clear_mismatch, marked[lb_ls_test_pkg::MARK_MEET_CLEAR_MISMATCH])
  `LS_COVER(cp_ls_meet_clear_sticky, marked[lb_ls_test_pkg::MARK_MEET_CLEAR_STICKY])
  `LS_COVER(cp_ls_meet_inject_mismatch, marked[lb_ls_test_pkg::MARK_MEET_INJECT_MISMATCH])
  `LS_COVER(cp_ls_meet_accept_reset, marked[lb_ls_test_pkg::MARK_MEET_ACCEPT_RESET])
  `LS_COVER(cp_ls_meet_error_walk_start, marked[lb_ls_test_pkg::MARK_MEET_ERROR_WALK_START])
  `LS_COVER(cp_ls_meet_reset_last_check, marked[lb_ls_test_pkg::MARK_MEET_RESET_CHECK])
  `LS_COVER(cp_ls_meet_reset_failed_check, marked[lb_ls_test_pkg::MARK_MEET_RESET_FAILED_CHECK])

  // Resets, first cycles, limits and injection
  `LS_COVER(cp_ls_core_reset_outstanding, reset_with_open)
  `LS_COVER(cp_ls_discard, model_discard)
  `LS_COVER(cp_ls_block_reset_traffic, !tb.rst_n && rst_last && busy_last)
  `LS_COVER(cp_ls_first_cycle_block_apb, tb.rst_n && !rst_last && apb_access)
  `LS_COVER(cp_ls_first_cycle_core_accept, accepted && tb.main_rst_n && !main_rst_last)
  `LS_COVER(cp_ls_queue_full, noted[NOTE_QUEUE_FULL])
  `LS_COVER(cp_ls_open_limit, noted[NOTE_OPEN_LIMIT])
  `LS_COVER(cp_ls_inject_taken, model_inject)
  `LS_COVER(cp_ls_inject_refused, model_refused)
  `LS_COVER(cp_ls_inject_refused_bit,
            inject_write && tb.apb_rsp.pslverr && int'(tb.apb_req.pwdata[7:0]) >= WIDTH)
  `LS_COVER(cp_ls_inject_group, marked[lb_ls_test_pkg::MARK_INJECT_GROUP])

endmodule
