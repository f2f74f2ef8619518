// Cover points of the memory BIST test plan, from the pins and the testbench's run events

`define MB_COVER(name, expr) \
  name: cover property (@(posedge tb.clk) (expr));

module lb_mbist_tb_cover
  import lb_mbist_pkg::*;
  import lb_mbist_tb_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 3
) (
    lb_mbist_tb_if tb
);

  // Run events, one hit in the cycle after a count moves
  int unsigned          seen      [NUM_NOTES];
  logic [NUM_NOTES-1:0] noted;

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
  logic                rst_last;
  logic                busy_last;
  logic [NUM_MEMS-1:0] fn_rst_last;
  logic [NUM_MEMS-1:0] fn_valid;
  logic [NUM_MEMS-1:0] accepted;
  logic [NUM_MEMS-1:0] accepted_last;
  logic                rst_fall;
  logic                rst_rise;
  logic [NUM_MEMS-1:0] fn_rst_fall;
  logic [NUM_MEMS-1:0] fn_rst_rise;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_accepted
    assign fn_valid[m] = tb.fn_req[m].valid;
    assign accepted[m] = tb.fn_req[m].valid && tb.fn_rsp[m].ready;
  end

  assign rst_fall = rst_last && !tb.rst_n;
  assign rst_rise = !rst_last && tb.rst_n;
  assign fn_rst_fall = fn_rst_last & ~tb.fn_rst_n[NUM_MEMS-1:0];
  assign fn_rst_rise = ~fn_rst_last & tb.fn_rst_n[NUM_MEMS-1:0];

  // The history starts as if every reset were asserted, so the first edges count nothing
  initial begin
    rst_last = 1'b0;
    busy_last = 1'b0;
    fn_rst_last = '0;
    accepted_last = '0;
  end

  always @(posedge tb.clk) begin
    rst_last <= tb.rst_n;
    busy_last <= tb.busy;
    fn_rst_last <= tb.fn_rst_n[NUM_MEMS-1:0];
    accepted_last <= accepted;
  end

  // Reset classes, kept until the next assertion for the first cycle after the release
  logic                rst_in_run;
  logic                rst_in_traffic;
  logic [NUM_MEMS-1:0] fn_rst_in_run;
  logic [NUM_MEMS-1:0] fn_rst_in_traffic;

  initial begin
    rst_in_run = 1'b0;
    rst_in_traffic = 1'b0;
    fn_rst_in_run = '0;
    fn_rst_in_traffic = '0;
  end

  always @(posedge tb.clk) begin
    if (rst_fall) begin
      rst_in_run <= busy_last;
      rst_in_traffic <= !busy_last && |accepted_last;
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (fn_rst_fall[m]) begin
        fn_rst_in_run[m] <= busy_last;
        fn_rst_in_traffic[m] <= accepted_last[m];
      end
    end
  end

  logic                apb_first;
  logic [NUM_MEMS-1:0] fn_first;

  assign apb_first = rst_rise && tb.apb_req.psel;
  assign fn_first = fn_rst_rise & fn_valid;

  // Register reads
  logic        apb_read;
  logic [31:0] rdata;

  assign apb_read = tb.apb_req.psel && tb.apb_req.penable && !tb.apb_req.pwrite && !tb.apb_rsp.pslverr;
  assign rdata = tb.apb_rsp.prdata;

  // Fault classes detected
  `MB_COVER(cp_mb_fault_stuck, noted[NOTE_FAULT_STUCK])
  `MB_COVER(cp_mb_fault_transition, noted[NOTE_FAULT_TRANSITION])
  `MB_COVER(cp_mb_fault_coupling_inversion, noted[NOTE_FAULT_CF_INV])
  `MB_COVER(cp_mb_fault_coupling_idempotent, noted[NOTE_FAULT_CF_ID])
  `MB_COVER(cp_mb_fault_coupling_state, noted[NOTE_FAULT_CF_STATE])
  `MB_COVER(cp_mb_fault_address_alias, noted[NOTE_FAULT_AF_ALIAS])
  `MB_COVER(cp_mb_fault_address_extra, noted[NOTE_FAULT_AF_EXTRA])
  `MB_COVER(cp_mb_fault_stuck_io, noted[NOTE_FAULT_STUCK_IO])
  `MB_COVER(cp_mb_fault_row, noted[NOTE_FAULT_ROW])
  `MB_COVER(cp_mb_fault_spare_io, noted[NOTE_FAULT_SPARE_IO])
  `MB_COVER(cp_mb_fault_spare_row, noted[NOTE_FAULT_SPARE_ROW])
  `MB_COVER(cp_mb_fault_retention, noted[NOTE_FAULT_RETENTION])

  // Programs run to their end
  `MB_COVER(cp_mb_prog_march_c, noted[NOTE_PROG_MARCH_C])
  `MB_COVER(cp_mb_prog_mats_plus, noted[NOTE_PROG_MATS_PLUS])
  `MB_COVER(cp_mb_prog_march_x, noted[NOTE_PROG_MARCH_X])
  `MB_COVER(cp_mb_prog_march_ss, noted[NOTE_PROG_MARCH_SS])
  `MB_COVER(cp_mb_prog_retention, noted[NOTE_PROG_RETENTION])

  // Failing reads in each pass, as FAIL_MAP reads them
  `MB_COVER(cp_mb_pass_spare_fail, apb_read && tb.apb_req.paddr == ADDR_FAIL_MAP && |rdata[7:0])
  `MB_COVER(cp_mb_pass_raw_fail, apb_read && tb.apb_req.paddr == ADDR_FAIL_MAP && |rdata[15:8])
  `MB_COVER(cp_mb_pass_verify_fail, apb_read && tb.apb_req.paddr == ADDR_FAIL_MAP && |rdata[23:16])

  // Repair outcomes
  `MB_COVER(cp_mb_repair_rows, noted[NOTE_REPAIR_ROWS])
  `MB_COVER(cp_mb_repair_ios, noted[NOTE_REPAIR_IOS])
  `MB_COVER(cp_mb_repair_both, noted[NOTE_REPAIR_BOTH])
  `MB_COVER(cp_mb_unrepairable_no_repair, noted[NOTE_NO_REPAIR])
  `MB_COVER(cp_mb_unrepairable_verify, noted[NOTE_VERIFY_FAIL])

  // Fail log overflow, as LOG_COUNT reads it
  `MB_COVER(cp_mb_log_overflow, apb_read && tb.apb_req.paddr == ADDR_LOG_COUNT && |rdata[31:16])
  `MB_COVER(cp_mb_log_overflow_limit, apb_read && tb.apb_req.paddr == ADDR_LOG_COUNT && &rdata[31:16])

  // Resets alone, and an access in the first cycle after each
  `MB_COVER(cp_mb_rst_in_run, rst_fall && busy_last)
  `MB_COVER(cp_mb_rst_in_traffic, rst_fall && !busy_last && |accepted_last)
  `MB_COVER(cp_mb_fn_rst_in_run, |(fn_rst_fall & {NUM_MEMS{busy_last}}))
  `MB_COVER(cp_mb_fn_rst_in_traffic, |(fn_rst_fall & accepted_last))
  `MB_COVER(cp_mb_rst_in_run_then_access, apb_first && rst_in_run)
  `MB_COVER(cp_mb_rst_in_traffic_then_access, apb_first && rst_in_traffic)
  `MB_COVER(cp_mb_fn_rst_in_run_then_access, |(fn_first & fn_rst_in_run))
  `MB_COVER(cp_mb_fn_rst_in_traffic_then_access, |(fn_first & fn_rst_in_traffic))

  // Controller resets that meet the test bus, and the first request on a port given back
  `MB_COVER(cp_mb_rst_test_write_in_traffic, noted[NOTE_RST_TEST_WRITE])
  `MB_COVER(cp_mb_rst_analysis_record, noted[NOTE_RST_ANALYSIS_RECORD])
  `MB_COVER(cp_mb_rst_commit_record, noted[NOTE_RST_COMMIT_RECORD])
  `MB_COVER(cp_mb_rst_first_ready_access, noted[NOTE_RST_FIRST_READY])
  `MB_COVER(cp_mb_fn_rst_first_ready_access, noted[NOTE_FN_RST_FIRST_READY])

  // Controller resets and an abort next to a TAKE slot t
  `MB_COVER(cp_mb_rst_take_minus_1, noted[NOTE_RST_TAKE_MINUS_1])
  `MB_COVER(cp_mb_rst_take_0, noted[NOTE_RST_TAKE_0])
  `MB_COVER(cp_mb_rst_take_plus_1, noted[NOTE_RST_TAKE_PLUS_1])
  `MB_COVER(cp_mb_rst_take_plus_2, noted[NOTE_RST_TAKE_PLUS_2])
  `MB_COVER(cp_mb_abort_take_minus_1, noted[NOTE_ABORT_TAKE_MINUS_1])

  // Abort points
  `MB_COVER(cp_mb_abort_start, noted[NOTE_ABORT_START])
  `MB_COVER(cp_mb_abort_take, noted[NOTE_ABORT_TAKE])
  `MB_COVER(cp_mb_abort_spare, noted[NOTE_ABORT_SPARE])
  `MB_COVER(cp_mb_abort_raw, noted[NOTE_ABORT_RAW])
  `MB_COVER(cp_mb_abort_analysis, noted[NOTE_ABORT_ANALYSIS])
  `MB_COVER(cp_mb_abort_verify, noted[NOTE_ABORT_VERIFY])
  `MB_COVER(cp_mb_abort_drain, noted[NOTE_ABORT_DRAIN])
  `MB_COVER(cp_mb_abort_give, noted[NOTE_ABORT_GIVE])
  `MB_COVER(cp_mb_abort_end, noted[NOTE_ABORT_END])

endmodule

`undef MB_COVER
