// Own and free bits of the lb_mbist_seq test bus under free starts, aborts and resets
module lb_fv_mbist_bus
  import lb_mbist_pkg::*;
#(
    parameter bit POST = 1'b0,
    parameter int unsigned NUM_MEMS = 3
) (
    input logic clk,
    input logic rst_n,

    // Start, abort and status
    input logic       start,
    input logic       apb_start_in,
    input logic       apb_abort,
    input logic       check_fail_in,
    input logic       clear_done,
    input logic       clear_refused,
    input logic       rec_commit_in,
    input logic [2:0] rec_sel,

    // Program, free in every cycle
    input logic [MAX_MEMS-1:0]        memories_in,
    input logic [ELEMENT_COUNT_W-1:0] elements_in,
    input logic [NUM_BACKGROUNDS-1:0] backgrounds_in,
    input logic                       row_fast_in,

    // Address generator and compare
    input logic       job_done,
    input logic       fail_in,
    input logic [1:0] fail_pass_in,
    input logic [2:0] fail_mem_in,
    input logic       repairable_in
);

  // The default memory set, cut or widened to NUM_MEMS with copies of memory 2
  function automatic lb_mbist_cfg_t fv_cfg();
    lb_mbist_cfg_t cfg;
    cfg             = LB_MBIST_CFG_DEFAULT;
    cfg.num_mems    = 4'(NUM_MEMS);
    cfg.post_enable = POST;
    for (int m = 3; m < MAX_MEMS; m++) begin
      cfg.mem[m] = (m < int'(NUM_MEMS)) ? cfg.mem[2] : '0;
    end
    for (int m = int'(NUM_MEMS); m < 3; m++) begin
      cfg.mem[m] = '0;
    end
    return cfg;
  endfunction

  localparam lb_mbist_cfg_t CFG = fv_cfg();
  localparam int unsigned WIDTH = width(CFG);

  typedef struct packed {
    logic [NUM_MEMS-1:0] own;
    logic [NUM_MEMS-1:0] free;
    logic [NUM_MEMS-1:0] op_valid;
    logic                op_write;
    logic                op_spare;
    logic                op_apply;
    logic [ADDR_W-1:0]   op_addr;
    logic [WIDTH-1:0]    op_wdata;
    logic [NUM_MEMS-1:0] rec_write;
    lb_mbist_rec_t       rec;
  } bus_req_t;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Program and failing reads
  lb_mbist_prog_t prog;
  lb_mbist_tag_t  fail_tag;

  always_comb begin
    prog             = '0;
    prog.elements    = elements_in;
    prog.backgrounds = backgrounds_in;
    prog.row_fast    = row_fast_in;
    prog.memories    = memories_in;
    fail_tag         = '0;
    fail_tag.mem     = fail_mem_in;
    fail_tag.pass    = lb_mbist_pass_e'(fail_pass_in);
  end

  // Inputs as the register file and the address generator keep them: a start
  // only when not blocked, a commit only while idle, every job taken as soon as
  // it is offered, and fails only in a run. The pass ends whenever job_done
  // says so, and no operation is issued, because neither reaches own or free.
  lb_mbist_status_t status;
  lb_mbist_job_t    job;
  logic             job_valid;
  logic             apb_start;
  logic             rec_commit;
  logic             fail_valid;
  logic             fail_seen;
  logic             flush;
  logic             start_blocked;
  logic             busy;
  logic             log_clear;
  logic             bira_clear;
  logic [MEM_W-1:0] bira_mem;
  bus_req_t         bus_req;

  assign apb_start  = apb_start_in && !start_blocked;
  assign rec_commit = rec_commit_in && !busy;
  assign fail_valid = fail_in && busy;
  assign fail_seen  = status.fail_raw[bira_mem];

  lb_mbist_seq #(
      .CFG      (CFG),
      .bus_req_t(bus_req_t)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .prog           (prog),
      .check_err      (check_fail_in ? ERR_MEMORY : ERR_NONE),
      .apb_start      (apb_start),
      .start_blocked  (start_blocked),
      .apb_abort      (apb_abort),
      .clear_done     (clear_done),
      .clear_refused  (clear_refused),
      .busy           (busy),
      .status         (status),
      .rec_commit     (rec_commit),
      .rec_sel        (rec_sel),
      .rec_staged     ('0),
      .job_valid      (job_valid),
      .job            (job),
      .job_take       (job_valid),
      .job_done       (job_done),
      .flush          (flush),
      .op_valid       (1'b0),
      .op_write       (1'b0),
      .op_spare       (1'b0),
      .op_apply       (1'b0),
      .op_addr        ('0),
      .op_data        ('0),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .log_clear      (log_clear),
      .bira_clear     (bira_clear),
      .bira_mem       (bira_mem),
      .bira_fail_seen (fail_seen),
      .bira_repairable(repairable_in),
      .bira_rec       ('0),
      .bira_bad_rows  ('0),
      .bus_req        (bus_req)
  );

  // Bus history as a collar samples it, reset cycles included
  logic [NUM_MEMS-1:0] own_last;
  logic [NUM_MEMS-1:0] own_before;
  logic [NUM_MEMS-1:0] free_last;
  logic [NUM_MEMS-1:0] free_before;
  logic                hold_last;
  logic                hold_before;
  logic                abort_last;
  logic                abort_before;
  logic                reset_last;
  logic                reset_before;

  always_ff @(posedge clk) begin
    own_last     <= bus_req.own;
    own_before   <= own_last;
    free_last    <= bus_req.free;
    free_before  <= free_last;
    hold_last    <= u_seq.hold_q;
    hold_before  <= hold_last;
    abort_last   <= apb_abort;
    abort_before <= abort_last;
    reset_last   <= !rst_n;
    reset_before <= reset_last;
  end

  // The memory that the sequencer is about to take, one cycle on, as in a_free
  logic [NUM_MEMS-1:0] taking_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      taking_q[m] <= rst_n && u_seq.taking && (u_seq.take_mem == MEM_W'(m));
    end
  end

  // Checks, one bit a memory
  // A free bit that is low with neither own nor hold set must be followed by
  // own within two cycles, unless an abort or a reset came between.
  logic [NUM_MEMS-1:0] free_owned;
  logic [NUM_MEMS-1:0] free_before_own;
  logic [NUM_MEMS-1:0] free_exact;
  logic [NUM_MEMS-1:0] free_low_taken;

  always_comb begin
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      free_owned[m]      = !(bus_req.own[m] && bus_req.free[m]);
      free_before_own[m] = !(bus_req.own[m] && !own_last[m]) || (!free_last[m] && !free_before[m]);
      free_exact[m]      = !rst_n
          || (bus_req.free[m] == !(u_seq.hold_q || bus_req.own[m] || taking_q[m]));
      free_low_taken[m]  = !(!free_before[m] && !hold_before && !own_before[m])
          || reset_before || reset_last || !rst_n || abort_before
          || own_last[m] || bus_req.own[m];
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);

`ifdef FORMAL
    if (started) begin
      // Free low while own is high and in the two cycles before own rises
      assert (&free_owned);
      assert (&free_before_own);

      // Free high exactly when neither hold nor own is set and no take follows
      assert (&free_exact);
      assert (&free_low_taken);
    end
`endif
  end

`ifndef FORMAL
  a_free_owned: assert property (@(posedge clk) started |-> &free_owned);
  a_free_before_own: assert property (@(posedge clk) started |-> &free_before_own);
  a_free_exact: assert property (@(posedge clk) started |-> &free_exact);
  a_free_low_taken: assert property (@(posedge clk) started |-> &free_low_taken);
`endif

endmodule
