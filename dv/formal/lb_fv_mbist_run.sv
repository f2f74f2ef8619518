// Run length of lb_mbist_seq with lb_mbist_agen, with free start, abort and APB timing
module lb_fv_mbist_run
  import lb_mbist_pkg::*;
#(
    // Either (r0) on both memories, or a free program on memory 0
    parameter bit FIXED = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic apb_start_in,
    input logic apb_abort,
    input logic clear_done,
    input logic clear_refused,
    input logic rec_commit_in,
    input logic fail_in,
    input logic repairable_in,

    // Program, taken while in reset and then held
    input logic       two_elements_in,
    input logic [1:0] pause_in,
    input logic [3:0] order_in,
    input logic [1:0] count_in,
    input logic [7:0] ops_in,
    input logic [1:0] backgrounds_in,
    input logic       row_fast_in
);

  // Memory 0 has 2 words of one bit, a spare row and a spare IO, and memory 1
  // has 2 rows of 2 words of 2 bits and no spares
  function automatic lb_mbist_cfg_t fv_cfg();
    lb_mbist_cfg_t cfg;
    cfg                   = '0;
    cfg.num_mems          = 4'd2;
    cfg.mem[0].addr_bits  = 5'd1;
    cfg.mem[0].col_bits   = 3'd0;
    cfg.mem[0].data_bits  = 7'd1;
    cfg.mem[0].spare_rows = SPARE_W'(1);
    cfg.mem[0].spare_ios  = SPARE_W'(1);
    cfg.mem[1].addr_bits  = 5'd2;
    cfg.mem[1].col_bits   = 3'd1;
    cfg.mem[1].data_bits  = 7'd2;
    return cfg;
  endfunction

  localparam lb_mbist_cfg_t CFG = fv_cfg();
  localparam int unsigned WIDTH = width(CFG);
  localparam int unsigned NUM_MEMS = 2;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned FAIL_DELAY = READ_LAT + 1;

  typedef logic [COUNT_W-1:0] count_t;

  logic started = 1'b0;
  logic reset_last;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    reset_last <= !rst_n;
  end

  // Program, built from choices held since reset, so that the rest of it is constant
  typedef struct packed {
    logic       two_elements;
    logic [1:0] pause;
    logic [3:0] order;
    logic [1:0] count;
    logic [7:0] ops;
    logic [1:0] backgrounds;
    logic       row_fast;
  } choice_t;

  choice_t choice;
  lb_mbist_prog_t free_prog;
  lb_mbist_prog_t prog;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice <= '{
          two_elements: two_elements_in,
          pause: pause_in,
          order: order_in,
          count: count_in,
          ops: ops_in,
          backgrounds: backgrounds_in,
          row_fast: row_fast_in
      };
    end
  end

  always_comb begin
    free_prog             = '0;
    free_prog.elements    = choice.two_elements ? ELEMENT_COUNT_W'(2) : ELEMENT_COUNT_W'(1);
    free_prog.backgrounds = (choice.backgrounds == 2'b00) ? 4'b0001 : {2'b00, choice.backgrounds};
    free_prog.row_fast    = choice.row_fast;
    free_prog.memories    = 8'b0000_0001;
    for (int e = 0; e < 2; e++) begin
      if (choice.pause[e]) begin
        free_prog.element[e] = {1'b1, 7'b0, 23'b0, choice.count[e]} + 32'd1;
      end else begin
        free_prog.element[e] = march_element((choice.order[2*e+:2] == 2'd3) ? ORDER_EITHER
            : lb_mbist_order_e'(choice.order[2*e+:2]), choice.count[e] ? 2 : 1,
            {8'b0, choice.ops[4*e+:4]});
      end
    end
  end

  function automatic lb_mbist_prog_t fixed_prog();
    lb_mbist_prog_t fixed;
    fixed             = '0;
    fixed.elements    = ELEMENT_COUNT_W'(1);
    fixed.backgrounds = 4'b0001;
    fixed.memories    = 8'b0000_0011;
    fixed.element[0]  = march_element(ORDER_EITHER, 1, {10'b0, R0});
    return fixed;
  endfunction

  assign prog = FIXED ? fixed_prog() : free_prog;

  // Our own run length
  // P(n) for the words of each memory and its spare rows, then T with no
  // verify pass and the extra cycles of each verify pass
  function automatic count_t pass_length(input lb_mbist_prog_t run_prog, input int unsigned words);
    count_t sum;
    count_t backgrounds;
    sum         = '0;
    backgrounds = '0;
    for (int b = 0; b < NUM_BACKGROUNDS; b++) begin
      backgrounds += count_t'(run_prog.backgrounds[b]);
    end
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      if (e < int'(run_prog.elements)) begin
        if (run_prog.element[e][31]) begin
          sum += count_t'(run_prog.element[e][PAUSE_W-1:0]);
        end else begin
          sum += count_t'(run_prog.element[e][4:2]) * count_t'(words);
        end
      end
    end
    return backgrounds * sum;
  endfunction

  count_t base_length;
  count_t verify_length[NUM_MEMS];
  count_t longest;

  always_comb begin
    base_length = count_t'(T_START + T_END);
    longest     = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      verify_length[m] = pass_length(prog, 1 << CFG.mem[m].addr_bits) + count_t'(T_PASS);
      if (prog.memories[m]) begin
        base_length += count_t'(T_TAKE + T_ANALYSIS + T_GIVE)
            + pass_length(prog, 1 << CFG.mem[m].addr_bits);
        if (CFG.mem[m].spare_rows != '0) begin
          base_length += pass_length(prog, CFG.mem[m].spare_rows << CFG.mem[m].col_bits)
              + count_t'(T_PASS);
        end
        longest += verify_length[m];
      end
    end
    longest += base_length;
  end

  // Start sources as the register file and the power manager give them
  logic apb_start;
  logic rec_commit;
  logic busy;
  logic start_blocked;

  // The register file refuses a START that the sequencer blocks
  assign apb_start  = apb_start_in && !apb_abort && !start_blocked;
  assign rec_commit = rec_commit_in && !busy;

  lb_mbist_status_t status;
  logic             job_valid;
  lb_mbist_job_t    job;
  logic             job_take;
  logic             job_done;
  logic             flush;
  logic             op_valid;
  logic             op_write;
  logic             op_spare;
  logic             op_apply;
  logic [ADDR_W-1:0] op_addr;
  logic [WIDTH-1:0] op_data;
  lb_mbist_tag_t    op_tag;
  logic             fail_valid;
  lb_mbist_tag_t    fail_tag;
  logic             log_clear;
  logic             bira_clear;
  logic [MEM_W-1:0] bira_mem;
  logic             bira_repairable;
  logic             fail_seen;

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

  bus_req_t bus_req;

  lb_mbist_seq #(
      .CFG      (CFG),
      .bus_req_t(bus_req_t)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .prog           (prog),
      .check_err      (ERR_NONE),
      .apb_start      (apb_start),
      .start_blocked  (start_blocked),
      .apb_abort      (apb_abort),
      .clear_done     (clear_done),
      .clear_refused  (clear_refused),
      .busy           (busy),
      .status         (status),
      .rec_commit     (rec_commit),
      .rec_sel        (MEM_W'(0)),
      .rec_staged     ('0),
      .job_valid      (job_valid),
      .job            (job),
      .job_take       (job_take),
      .job_done       (job_done),
      .flush          (flush),
      .op_valid       (op_valid),
      .op_write       (op_write),
      .op_spare       (op_spare),
      .op_apply       (op_apply),
      .op_addr        (op_addr),
      .op_data        (op_data),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .log_clear      (log_clear),
      .bira_clear     (bira_clear),
      .bira_mem       (bira_mem),
      .bira_fail_seen (fail_seen),
      .bira_repairable(bira_repairable),
      .bira_rec       ('0),
      .bira_bad_rows  ('0),
      .bus_req        (bus_req)
  );

  lb_mbist_agen #(
      .CFG(CFG)
  ) u_agen (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(job_valid),
      .job      (job),
      .job_take (job_take),
      .job_done (job_done),
      .flush    (flush),
      .op_valid (op_valid),
      .op_write (op_write),
      .op_spare (op_spare),
      .op_apply (op_apply),
      .op_addr  (op_addr),
      .op_data  (op_data),
      .op_tag   (op_tag)
  );

  // Fails come only for reads, READ_LAT + 1 cycles after their slot, and the
  // analysis of each memory decides at its TAKE whether a repair exists
  logic [FAIL_DELAY-1:0]            read_line;
  logic [FAIL_DELAY-1:0][MEM_W-1:0] mem_line;
  logic [FAIL_DELAY-1:0][1:0]       pass_line;
  logic                             repairable;
  logic [NUM_MEMS-1:0]              repairable_mem;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line      <= '0;
      mem_line       <= '0;
      pass_line      <= '0;
      repairable     <= 1'b0;
      repairable_mem <= '0;
      fail_seen      <= 1'b0;
    end else begin
      if (bira_clear) begin
        fail_seen <= 1'b0;
      end else if (fail_valid && fail_tag.pass == PASS_RAW) begin
        fail_seen <= 1'b1;
      end
      read_line <= {read_line[FAIL_DELAY-2:0], op_valid && !op_write};
      mem_line  <= {mem_line[FAIL_DELAY-2:0], op_tag.mem};
      pass_line <= {pass_line[FAIL_DELAY-2:0], op_tag.pass};
      if (bira_clear) begin
        repairable                   <= repairable_in;
        repairable_mem[bira_mem[0]]  <= repairable_in;
      end
    end
  end

  assign bira_repairable = repairable;

  always_comb begin
    fail_tag      = '0;
    fail_tag.mem  = mem_line[FAIL_DELAY-1];
    fail_tag.pass = lb_mbist_pass_e'(pass_line[FAIL_DELAY-1]);
  end

  assign fail_valid = fail_in && read_line[FAIL_DELAY-1];

  // Run monitor
  // Counts are one in the first busy cycle s + 1. A verify pass of memory m
  // is due when its raw pass failed and the analysis found a repair.
  logic                pin_last;
  logic                start_taken;
  logic                running;
  count_t              busy_count;
  count_t              expected;
  logic [NUM_MEMS-1:0] raw_failed;
  logic                aborting;
  logic [3:0]          abort_count;
  logic                abort_taken;
  logic                busy_expected;

  assign start_taken = rst_n && !busy && (apb_start || (start && !pin_last));

  always_comb begin
    expected = base_length;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (raw_failed[m] && repairable_mem[m]) expected += verify_length[m];
    end
  end

  assign busy_expected = running && (aborting ? (abort_count <= 4'(T_ABORT))
      : (busy_count <= expected));
  assign abort_taken   = apb_abort && busy_expected && !aborting && (busy_count < expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_last    <= 1'b1;
      running     <= 1'b0;
      busy_count  <= '0;
      raw_failed  <= '0;
      aborting    <= 1'b0;
      abort_count <= '0;
    end else begin
      pin_last <= start;
      if (start_taken) begin
        running     <= 1'b1;
        busy_count  <= count_t'(1);
        raw_failed  <= '0;
        aborting    <= 1'b0;
        abort_count <= '0;
      end else if (running) begin
        if (busy_count != '1) busy_count <= busy_count + 1'b1;
        if (fail_valid && fail_tag.pass == PASS_RAW) raw_failed[fail_tag.mem[0]] <= 1'b1;
        if (abort_taken) begin
          aborting    <= 1'b1;
          abort_count <= 4'd1;
        end else if (aborting && abort_count != '1) begin
          abort_count <= abort_count + 1'b1;
        end
        if (!busy_expected) running <= 1'b0;
      end
    end
  end

  logic run_bounded;

  assign run_bounded = !busy_expected
      || (busy_count <= (aborting ? longest + count_t'(T_ABORT) : longest));

  always_comb begin
    if (!started) assume (!rst_n);

`ifdef FORMAL
    if (started) begin
      // Busy exactly from s + 1 to s + T, or to a + T_ABORT after an abort in cycle a
      assert (rst_n ? (busy == busy_expected) : !busy);

      // Never longer than every selected memory with its verify pass, or
      // T_ABORT past the last busy cycle before an abort
      assert (run_bounded);
    end
`endif
  end

`ifndef FORMAL
  property p_run_length;
    @(posedge clk) started |-> (rst_n ? (busy == busy_expected) : !busy);
  endproperty

  property p_run_bound;
    @(posedge clk) started |-> run_bounded;
  endproperty

  a_run_length: assert property (p_run_length);
  a_run_bound: assert property (p_run_bound);
`endif

endmodule
