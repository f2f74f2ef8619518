// The memory BIST proof harnesses in simulation, on random stimulus, so that
// their concurrent twins run in Verilator
module lb_tb_fv_twins;
  import lb_mbist_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // Each harness gets its own reset, asserted now and then for a few cycles
  localparam int unsigned HARNESSES = 8;

  logic [HARNESSES-1:0] rst_n;
  int                   reset_left[HARNESSES];

  // Analysis
  logic       clear_in;
  logic       fail_in;
  logic [1:0] fail_pass_in;
  logic [3:0] fail_addr_in;
  logic [6:0] fail_vector_in;
  logic [2:0] track_row_in;
  logic [2:0] track_col_in;

  // Collar
  logic                            fn_valid;
  logic                            fn_write;
  logic [3:0]                      fn_addr;
  logic [3:0]                      fn_wdata;
  logic                            bus_reset;
  logic                            bus_own;
  logic                            bus_other;
  logic                            bus_hold;
  logic                            bus_op;
  logic                            bus_write;
  logic [1:0]                      bus_kind;
  logic [2:0]                      bus_addr;
  logic [4:0]                      bus_wdata;
  logic                            bus_rec_write;
  logic [MAX_SPARE_ROWS-1:0]       rec_row_valid;
  logic [MAX_SPARE_ROWS-1:0][2:0]  rec_row;
  logic [ MAX_SPARE_IOS-1:0]       rec_io_valid;
  logic [ MAX_SPARE_IOS-1:0][2:0]  rec_io_col;

  // Run
  logic       start;
  logic       apb_start_in;
  logic       apb_abort;
  logic       clear_done;
  logic       clear_refused;
  logic       rec_commit_in;
  logic       run_fail_in;
  logic       repairable_in;
  logic       two_elements_in;
  logic [1:0] pause_in;
  logic [3:0] order_in;
  logic [1:0] count_in;
  logic [7:0] ops_in;
  logic [1:0] backgrounds_in;
  logic       row_fast_in;

  // Test bus
  logic                       check_fail_in;
  logic [2:0]                 rec_sel;
  logic [MAX_MEMS-1:0]        memories_in;
  logic [ELEMENT_COUNT_W-1:0] elements_in;
  logic [NUM_BACKGROUNDS-1:0] bus_backgrounds_in;
  logic                       job_done;
  logic                       bus_fail_in;
  logic [1:0]                 fail_mem_pass_in;
  logic [2:0]                 fail_mem_in;

  lb_fv_mbist_bira #(
      .SPARE_ROWS(1),
      .SPARE_IOS (1)
  ) u_bira_small (
      .clk           (clk),
      .rst_n         (rst_n[0]),
      .clear_in      (clear_in),
      .fail_in       (fail_in),
      .fail_pass_in  (fail_pass_in),
      .fail_addr_in  (fail_addr_in),
      .fail_vector_in(fail_vector_in),
      .track_row_in  (track_row_in),
      .track_col_in  (track_col_in)
  );

  lb_fv_mbist_bira #(
      .SPARE_ROWS(2),
      .SPARE_IOS (2)
  ) u_bira (
      .clk           (clk),
      .rst_n         (rst_n[1]),
      .clear_in      (clear_in),
      .fail_in       (fail_in),
      .fail_pass_in  (fail_pass_in),
      .fail_addr_in  (fail_addr_in),
      .fail_vector_in(fail_vector_in),
      .track_row_in  (track_row_in),
      .track_col_in  (track_col_in)
  );

  lb_fv_mbist_collar #(
      .REMAP(1'b1)
  ) u_remap (
      .clk          (clk),
      .rst_n        (rst_n[2]),
      .fn_valid     (fn_valid),
      .fn_write     (fn_write),
      .fn_addr      (fn_addr),
      .fn_wdata     (fn_wdata),
      .bus_reset    (bus_reset),
      .bus_own      (bus_own),
      .bus_other    (bus_other),
      .bus_hold     (bus_hold),
      .bus_op       (bus_op),
      .bus_write    (bus_write),
      .bus_kind     (bus_kind),
      .bus_addr     (bus_addr),
      .bus_wdata    (bus_wdata),
      .bus_rec_write(bus_rec_write),
      .rec_row_valid(rec_row_valid),
      .rec_row      (rec_row),
      .rec_io_valid (rec_io_valid),
      .rec_io_col   (rec_io_col)
  );

  lb_fv_mbist_collar #(
      .REMAP(1'b0)
  ) u_fn_port (
      .clk          (clk),
      .rst_n        (rst_n[3]),
      .fn_valid     (fn_valid),
      .fn_write     (fn_write),
      .fn_addr      (fn_addr),
      .fn_wdata     (fn_wdata),
      .bus_reset    (bus_reset),
      .bus_own      (bus_own),
      .bus_other    (bus_other),
      .bus_hold     (bus_hold),
      .bus_op       (bus_op),
      .bus_write    (bus_write),
      .bus_kind     (bus_kind),
      .bus_addr     (bus_addr),
      .bus_wdata    (bus_wdata),
      .bus_rec_write(bus_rec_write),
      .rec_row_valid(rec_row_valid),
      .rec_row      (rec_row),
      .rec_io_valid (rec_io_valid),
      .rec_io_col   (rec_io_col)
  );

  lb_fv_mbist_run #(
      .FIXED(1'b1)
  ) u_run_fixed (
      .clk            (clk),
      .rst_n          (rst_n[4]),
      .start          (start),
      .apb_start_in   (apb_start_in),
      .apb_abort      (apb_abort),
      .clear_done     (clear_done),
      .clear_refused  (clear_refused),
      .rec_commit_in  (rec_commit_in),
      .fail_in        (run_fail_in),
      .repairable_in  (repairable_in),
      .two_elements_in(two_elements_in),
      .pause_in       (pause_in),
      .order_in       (order_in),
      .count_in       (count_in),
      .ops_in         (ops_in),
      .backgrounds_in (backgrounds_in),
      .row_fast_in    (row_fast_in)
  );

  lb_fv_mbist_run #(
      .FIXED(1'b0)
  ) u_run_range (
      .clk            (clk),
      .rst_n          (rst_n[5]),
      .start          (start),
      .apb_start_in   (apb_start_in),
      .apb_abort      (apb_abort),
      .clear_done     (clear_done),
      .clear_refused  (clear_refused),
      .rec_commit_in  (rec_commit_in),
      .fail_in        (run_fail_in),
      .repairable_in  (repairable_in),
      .two_elements_in(two_elements_in),
      .pause_in       (pause_in),
      .order_in       (order_in),
      .count_in       (count_in),
      .ops_in         (ops_in),
      .backgrounds_in (backgrounds_in),
      .row_fast_in    (row_fast_in)
  );

  lb_fv_mbist_bus #(
      .POST    (1'b0),
      .NUM_MEMS(8)
  ) u_bus (
      .clk           (clk),
      .rst_n         (rst_n[6]),
      .start         (start),
      .apb_start_in  (apb_start_in),
      .apb_abort     (apb_abort),
      .check_fail_in (check_fail_in),
      .clear_done    (clear_done),
      .clear_refused (clear_refused),
      .rec_commit_in (rec_commit_in),
      .rec_sel       (rec_sel),
      .memories_in   (memories_in),
      .elements_in   (elements_in),
      .backgrounds_in(bus_backgrounds_in),
      .row_fast_in   (row_fast_in),
      .job_done      (job_done),
      .fail_in       (bus_fail_in),
      .fail_pass_in  (fail_mem_pass_in),
      .fail_mem_in   (fail_mem_in),
      .repairable_in (repairable_in)
  );

  lb_fv_mbist_bus #(
      .POST    (1'b1),
      .NUM_MEMS(3)
  ) u_bus_post (
      .clk           (clk),
      .rst_n         (rst_n[7]),
      .start         (start),
      .apb_start_in  (apb_start_in),
      .apb_abort     (apb_abort),
      .check_fail_in (check_fail_in),
      .clear_done    (clear_done),
      .clear_refused (clear_refused),
      .rec_commit_in (rec_commit_in),
      .rec_sel       (rec_sel),
      .memories_in   (memories_in),
      .elements_in   (elements_in),
      .backgrounds_in(bus_backgrounds_in),
      .row_fast_in   (row_fast_in),
      .job_done      (job_done),
      .fail_in       (bus_fail_in),
      .fail_pass_in  (fail_mem_pass_in),
      .fail_mem_in   (fail_mem_in),
      .repairable_in (repairable_in)
  );

  // Ownership and hold change seldom, so that test operations get through
  always @(negedge clk) begin
    clear_in       <= ($urandom_range(99) == 0);
    fail_in        <= ($urandom_range(2) == 0);
    fail_pass_in   <= 2'($urandom());
    fail_addr_in   <= 4'($urandom());
    fail_vector_in <= 7'($urandom());
    track_row_in   <= 3'($urandom());
    track_col_in   <= 3'($urandom());

    fn_valid      <= ($urandom_range(9) < 6);
    fn_write      <= ($urandom_range(1) == 0);
    fn_addr       <= 4'($urandom());
    fn_wdata      <= 4'($urandom());
    bus_reset     <= ($urandom_range(299) == 0);
    if ($urandom_range(29) == 0) bus_own <= !bus_own;
    if ($urandom_range(59) == 0) bus_hold <= !bus_hold;
    bus_other     <= ($urandom_range(19) == 0);
    bus_op        <= ($urandom_range(9) < 7);
    bus_write     <= ($urandom_range(1) == 0);
    bus_kind      <= 2'($urandom());
    bus_addr      <= 3'($urandom());
    bus_wdata     <= 5'($urandom());
    bus_rec_write <= ($urandom_range(39) == 0);
    rec_row_valid <= 4'($urandom());
    rec_row       <= 12'($urandom());
    rec_io_valid  <= 4'($urandom());
    rec_io_col    <= 12'($urandom());

    start           <= ($urandom_range(199) == 0) ? !start : start;
    apb_start_in    <= ($urandom_range(99) == 0);
    apb_abort       <= ($urandom_range(399) == 0);
    clear_done      <= ($urandom_range(9) == 0);
    clear_refused   <= ($urandom_range(9) == 0);
    rec_commit_in   <= ($urandom_range(49) == 0);
    run_fail_in     <= ($urandom_range(3) == 0);
    repairable_in   <= ($urandom_range(1) == 0);
    two_elements_in <= ($urandom_range(1) == 0);
    pause_in        <= 2'($urandom());
    order_in        <= 4'($urandom());
    count_in        <= 2'($urandom());
    ops_in          <= 8'($urandom());
    backgrounds_in  <= 2'($urandom());
    row_fast_in     <= ($urandom_range(1) == 0);

    check_fail_in      <= ($urandom_range(19) == 0);
    rec_sel            <= 3'($urandom());
    memories_in        <= MAX_MEMS'($urandom());
    elements_in        <= ELEMENT_COUNT_W'($urandom_range(1, 3));
    bus_backgrounds_in <= NUM_BACKGROUNDS'($urandom());
    job_done           <= ($urandom_range(3) == 0);
    bus_fail_in        <= ($urandom_range(7) == 0);
    fail_mem_pass_in   <= 2'($urandom_range(2));
    fail_mem_in        <= 3'($urandom());

    for (int h = 0; h < HARNESSES; h++) begin
      if (reset_left[h] > 0) begin
        reset_left[h]--;
      end else if ($urandom_range(1999) == 0) begin
        reset_left[h] = 1 + $urandom_range(2);
      end
      rst_n[h] <= (reset_left[h] == 0);
    end
  end

  initial begin
    void'($urandom(7));
    bus_own  = 1'b0;
    bus_hold = 1'b0;
    start    = 1'b0;
    rst_n    = '0;
    for (int h = 0; h < HARNESSES; h++) reset_left[h] = 3;
    repeat (CYCLES) @(posedge clk);
    $display("%0d cycles", CYCLES);
    $display("PASS");
    $finish;
  end

endmodule
