// Address and data generator. A job is one element of one pass and background.
// A March element walks its words with nested row and column counters and
// issues its operations on each word, one a cycle, and a pause only counts its
// cycles. The next job is taken in the last cycle of the current one, so jobs
// run back to back, and every end condition is a flag registered a step ahead.
module lb_mbist_agen
  import lb_mbist_pkg::*;
#(
    parameter  lb_mbist_cfg_t CFG   = LB_MBIST_CFG_DEFAULT,
    localparam int unsigned   WIDTH = width(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Element jobs
    input  logic          job_valid,
    input  lb_mbist_job_t job,
    output logic          job_take,
    output logic          job_done,
    input  logic          flush,

    // Operation of this cycle
    output logic                       op_valid,
    output logic                       op_write,
    output logic                       op_spare,
    output logic                       op_apply,
    output logic          [ADDR_W-1:0] op_addr,
    output logic          [ WIDTH-1:0] op_data,
    output lb_mbist_tag_t              op_tag
);

  localparam int unsigned MAX_COL_BITS = 4;
  localparam int unsigned COLUMN_W = MAX_COL_BITS;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [COLUMN_W-1:0] column_t;

  // Pass widths per memory
  function automatic word_t low_ones(input int unsigned bits);
    word_t ones;
    ones = '0;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      if (j < bits) ones[j] = 1'b1;
    end
    return ones;
  endfunction

  function automatic word_t odd_bits();
    word_t odd;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      odd[j] = j[0];
    end
    return odd;
  endfunction

  localparam word_t ODD_BITS = odd_bits();

  word_t macro_mask[MAX_MEMS];
  word_t data_mask [MAX_MEMS];

  for (genvar m = 0; m < MAX_MEMS; m++) begin : g_mask
    if (m < int'(CFG.num_mems)) begin : g_used
      assign macro_mask[m] = low_ones(macro_width(CFG.mem[m]));
      assign data_mask[m]  = low_ones(int'(CFG.mem[m].data_bits));
    end else begin : g_unused
      assign macro_mask[m] = '0;
      assign data_mask[m]  = '0;
    end
  end

  // Job state
  logic                        active_q;
  logic                        pause_q;
  logic          [PAUSE_W-1:0] pause_left_q;
  logic                        pause_last_q;
  lb_mbist_op_t  [MAX_OPS-1:0] ops_q;
  logic          [   OP_W-1:0] op_index_q;
  logic          [   OP_W-1:0] op_final_q;
  logic                        op_last_q;
  logic                        down_q;
  logic                        row_fast_q;
  logic          [        2:0] col_bits_q;
  lb_mbist_tag_t               tag_q;
  word_t                       level_mask_q;
  word_t                       odd_mask_q;

  // Address counters
  logic          [  ROW_W-1:0] row_q;
  logic          [  ROW_W-1:0] row_first_q;
  logic          [  ROW_W-1:0] row_before_end_q;
  logic                        row_single_q;
  logic                        row_end_q;
  column_t                     col_q;
  column_t                     col_first_q;
  column_t                     col_stop_q;
  logic                        col_single_q;
  logic                        col_end_q;

  // Take and end
  logic                        march_last;
  logic                        job_last;

  assign march_last = op_last_q && row_end_q && col_end_q;
  assign job_last   = active_q && (pause_q ? pause_last_q : march_last);
  assign job_take   = job_valid && !flush && (!active_q || job_last);
  assign job_done   = job_last && !flush;

  // New job. A pause keeps its length in the bits that a March element
  // leaves unused, so it is read from the job word instead.
  /* verilator lint_off UNUSEDSIGNAL */
  lb_mbist_element_t               element;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [PAUSE_W-1:0] cycles;
  logic                            new_down;
  column_t                         new_last_col;
  word_t                           new_mask;
  logic                            new_alternate;

  assign element = lb_mbist_element_t'(job.word);
  assign cycles = job.word[PAUSE_W-1:0];
  assign new_down = (lb_mbist_order_e'(element.order) == ORDER_DOWN);
  assign new_last_col = column_t'((1 << job.col_bits) - 1);
  assign new_mask = (job.tag.pass == PASS_VERIFY) ? data_mask[job.tag.mem] : macro_mask[job.tag.mem];
  assign new_alternate = (job.tag.bg == BG_CHECKER) || (job.tag.bg == BG_COL_STRIPE);

  // Steps within a March job
  logic step;
  logic row_step;
  logic col_step;

  assign step     = active_q && !pause_q && !flush;
  assign row_step = step && op_last_q && (row_fast_q || col_end_q);
  assign col_step = step && op_last_q && (!row_fast_q || row_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      pause_q          <= 1'b0;
      pause_left_q     <= '0;
      pause_last_q     <= 1'b0;
      ops_q            <= '0;
      op_index_q       <= '0;
      op_final_q       <= '0;
      op_last_q        <= 1'b0;
      down_q           <= 1'b0;
      row_fast_q       <= 1'b0;
      col_bits_q       <= '0;
      tag_q            <= '0;
      level_mask_q     <= '0;
      odd_mask_q       <= '0;
      row_q            <= '0;
      row_first_q      <= '0;
      row_before_end_q <= '0;
      row_single_q     <= 1'b0;
      row_end_q        <= 1'b0;
      col_q            <= '0;
      col_first_q      <= '0;
      col_stop_q       <= '0;
      col_single_q     <= 1'b0;
      col_end_q        <= 1'b0;
    end else if (job_take) begin
      active_q         <= 1'b1;
      pause_q          <= element.pause;
      pause_left_q     <= cycles - 1'b1;
      pause_last_q     <= (cycles == PAUSE_W'(1));
      ops_q            <= element.ops;
      op_index_q       <= '0;
      op_final_q       <= OP_W'(element.count) - 1'b1;
      op_last_q        <= (element.count == 3'd1);
      down_q           <= new_down;
      row_fast_q       <= job.row_fast;
      col_bits_q       <= job.col_bits;
      tag_q            <= job.tag;
      level_mask_q     <= new_mask;
      odd_mask_q       <= new_alternate ? (new_mask & ODD_BITS) : '0;

      // A down element starts at the far corner and ends at zero
      row_q            <= new_down ? job.last_row : '0;
      row_first_q      <= new_down ? job.last_row : '0;
      row_before_end_q <= new_down ? ROW_W'(1) : job.last_row - 1'b1;
      row_single_q     <= (job.last_row == '0);
      row_end_q        <= (job.last_row == '0);
      col_q            <= new_down ? new_last_col : '0;
      col_first_q      <= new_down ? new_last_col : '0;
      col_stop_q       <= new_down ? '0 : new_last_col;
      col_single_q     <= (job.col_bits == '0);
      col_end_q        <= (job.col_bits == '0);
    end else begin
      if (flush || job_last) begin
        active_q <= 1'b0;
      end

      // Pause count
      if (active_q && pause_q) begin
        pause_left_q <= pause_left_q - 1'b1;
        pause_last_q <= (pause_left_q == PAUSE_W'(1));
      end

      // Operation index
      if (step) begin
        if (op_last_q) begin
          op_index_q <= '0;
          op_last_q  <= (op_final_q == '0);
        end else begin
          op_index_q <= op_index_q + 1'b1;
          op_last_q  <= (op_index_q + 1'b1 == op_final_q);
        end
      end

      // Row counter
      if (row_step) begin
        if (row_end_q) begin
          row_q     <= row_first_q;
          row_end_q <= row_single_q;
        end else begin
          row_q     <= down_q ? row_q - 1'b1 : row_q + 1'b1;
          row_end_q <= (row_q == row_before_end_q);
        end
      end

      // Column counter
      if (col_step) begin
        if (col_end_q) begin
          col_q     <= col_first_q;
          col_end_q <= col_single_q;
        end else begin
          col_q     <= down_q ? col_q - 1'b1 : col_q + 1'b1;
          col_end_q <= ((down_q ? col_q - 1'b1 : col_q + 1'b1) == col_stop_q);
        end
      end
    end
  end

  // Operation and its background
  lb_mbist_op_t op;
  logic         level;

  assign op = ops_q[op_index_q];

  always_comb begin
    unique case (tag_q.bg)
      BG_SOLID:      level = 1'b0;
      BG_CHECKER:    level = row_q[0] ^ col_q[0];
      BG_ROW_STRIPE: level = row_q[0];
      BG_COL_STRIPE: level = col_q[0];
      default:       level = 1'b0;
    endcase
  end

  assign op_valid = active_q && !pause_q && !flush;
  assign op_write = op.write;
  assign op_spare = (tag_q.pass == PASS_SPARE);
  assign op_apply = (tag_q.pass == PASS_VERIFY);
  assign op_addr  = (ADDR_W'(row_q) << col_bits_q) | ADDR_W'(col_q);
  assign op_data  = ({WIDTH{level ^ op.invert}} & level_mask_q) ^ odd_mask_q;

  always_comb begin
    op_tag      = tag_q;
    op_tag.op   = op_index_q;
    op_tag.addr = op_addr;
  end

`ifndef SYNTHESIS
  property p_take_offered;
    @(posedge clk) disable iff (!rst_n) job_take |-> job_valid;
  endproperty
  a_take_offered :
  assert property (p_take_offered);

  property p_flush_quiet;
    @(posedge clk) disable iff (!rst_n) flush |-> !op_valid && !job_take && !job_done;
  endproperty
  a_flush_quiet :
  assert property (p_flush_quiet);

  property p_march_job_legal;
    @(posedge clk) disable iff (!rst_n)
        job_take && !element.pause |-> (element.count >= 3'd1) && (element.count <= 3'(MAX_OPS))
        && (element.order != 2'd3) && (job.col_bits <= 3'(MAX_COL_BITS));
  endproperty
  a_march_job_legal :
  assert property (p_march_job_legal);

  property p_pause_job_legal;
    @(posedge clk) disable iff (!rst_n) job_take && element.pause |-> (cycles != '0);
  endproperty
  a_pause_job_legal :
  assert property (p_pause_job_legal);

  property p_op_index_range;
    @(posedge clk) disable iff (!rst_n) op_valid |-> (op_index_q <= op_final_q);
  endproperty
  a_op_index_range :
  assert property (p_op_index_range);

  property p_op_last_flag;
    @(posedge clk) disable iff (!rst_n) op_valid |-> (op_last_q == (op_index_q == op_final_q));
  endproperty
  a_op_last_flag :
  assert property (p_op_last_flag);

  property p_col_end_flag;
    @(posedge clk) disable iff (!rst_n) op_valid |-> (col_end_q == (col_q == col_stop_q));
  endproperty
  a_col_end_flag :
  assert property (p_col_end_flag);

  property p_col_range;
    @(posedge clk) disable iff (!rst_n) op_valid |-> (col_q <= (down_q ? col_first_q : col_stop_q));
  endproperty
  a_col_range :
  assert property (p_col_range);

  property p_done_active;
    @(posedge clk) disable iff (!rst_n) job_done |-> active_q;
  endproperty
  a_done_active :
  assert property (p_done_active);
`endif

endmodule
