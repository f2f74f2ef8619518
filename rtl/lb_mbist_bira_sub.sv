// One sub-analyzer, following one allocation order of spare rows and spare
// IOs. It takes a failing word a cycle as its row and its lowest LIST failing
// columns, which hold the lowest uncovered ones because at most IOS columns are
// ever named. An uncovered word uses the IO steps ahead for its lowest
// uncovered columns and then one row step, and running out of steps or of good
// spare rows marks the sub-analyzer failed.
module lb_mbist_bira_sub
  import lb_mbist_pkg::*;
#(
    parameter  int unsigned ROWS   = MAX_SPARE_ROWS,
    parameter  int unsigned IOS    = MAX_SPARE_IOS,
    localparam int unsigned LIST   = 2 * IOS,
    localparam int unsigned STEPS  = ROWS + IOS,
    localparam int unsigned STEP_W = $clog2(STEPS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Start of a memory, with this order's steps (bit 0 first, 1 for a row step)
    input logic               clear,
    input logic               active,
    input logic [  STEPS-1:0] order_steps,
    input logic [ STEP_W-1:0] order_length,
    input logic [SPARE_W-1:0] good_rows,

    // Failing word
    input logic                        word_valid,
    input logic [ROW_W-1:0]            word_row,
    input logic [ LIST-1:0][COL_W-1:0] word_col,
    input logic [ LIST-1:0]            word_col_valid,
    input logic                        word_many,

    output logic                       failed,
    output logic [ROWS-1:0]            row_used,
    output logic [ROWS-1:0][ROW_W-1:0] row,
    output logic [ IOS-1:0]            io_used,
    output logic [ IOS-1:0][COL_W-1:0] io_col
);

  // Remaining steps
  logic [ STEPS-1:0] steps;
  logic [STEP_W-1:0] length;

  // Covered tests
  logic              row_hit;
  logic [  LIST-1:0] uncovered;

  always_comb begin
    row_hit = 1'b0;
    for (int k = 0; k < ROWS; k++) begin
      if (row_used[k] && row[k] == word_row) row_hit = 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < LIST; i++) begin
      uncovered[i] = word_col_valid[i];
      for (int k = 0; k < IOS; k++) begin
        if (io_used[k] && io_col[k] == word_col[i]) uncovered[i] = 1'b0;
      end
    end
  end

  // Lowest uncovered columns in order. rank[i][j] is set when at least j of the
  // listed columns below i are uncovered.
  logic [ LIST:0][  IOS+1:0] rank;
  logic [  IOS:0]            uncovered_more;
  logic [IOS-1:0][COL_W-1:0] uncovered_col;

  always_comb begin
    rank[0]    = '0;
    rank[0][0] = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      rank[i+1][0] = 1'b1;
      for (int j = 1; j <= IOS + 1; j++) begin
        rank[i+1][j] = rank[i][j] || (rank[i][j-1] && uncovered[i]);
      end
    end
  end

  always_comb begin
    uncovered_more = '0;
    uncovered_col  = '0;
    for (int i = 0; i < LIST; i++) begin
      for (int j = 0; j <= IOS; j++) begin
        if (uncovered[i] && rank[i][j] && !rank[i][j+1]) begin
          uncovered_more[j] = 1'b1;
          if (j < IOS) uncovered_col[j] = word_col[i];
        end
      end
    end
  end

  // IO steps ahead of the next row step. io_ahead[t] is set when the next t
  // steps are all IO steps.
  logic [IOS+1:0] io_ahead;
  logic           row_next;

  always_comb begin
    io_ahead    = '0;
    io_ahead[0] = 1'b1;
    for (int t = 1; t <= IOS + 1; t++) begin
      io_ahead[t] = io_ahead[t-1] && STEP_W'(t) <= length && !steps[t-1];
    end
  end

  always_comb begin
    row_next = 1'b0;
    for (int t = 0; t <= IOS; t++) begin
      if (io_ahead[t] && !io_ahead[t+1] && STEP_W'(t) < length && steps[t]) row_next = 1'b1;
    end
  end

  // Step decision
  logic              need;
  logic              fits;
  logic [   IOS-1:0] name;
  logic              row_step;
  logic              row_free;
  logic              take_row;
  logic              give_up;
  logic [STEP_W-1:0] advance;

  assign need = word_valid && !failed && !row_hit && (word_many || uncovered_more[0]);

  always_comb begin
    fits = !word_many;
    for (int t = 0; t <= IOS; t++) begin
      if (io_ahead[t] && !io_ahead[t+1] && uncovered_more[t]) fits = 1'b0;
    end
  end

  for (genvar j = 0; j < IOS; j++) begin : g_name
    assign name[j] = need && io_ahead[j+1] && uncovered_more[j];
  end

  assign row_step = need && !fits;
  assign row_free = SPARE_W'($countones(row_used)) < good_rows;
  assign take_row = row_step && row_next && row_free;
  assign give_up  = row_step && !(row_next && row_free);
  assign advance  = STEP_W'($countones(name)) + STEP_W'(row_step);

  // State update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= 1'b1;
      steps  <= '0;
      length <= '0;
    end else if (clear) begin
      failed <= !active;
      steps  <= order_steps;
      length <= order_length;
    end else if (need) begin
      failed <= give_up;
      steps  <= steps >> advance;
      length <= length - advance;
    end
  end

  // Named columns fill from the lowest free entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_used <= '0;
      io_col  <= '0;
    end else if (clear) begin
      io_used <= '0;
      io_col  <= '0;
    end else begin
      for (int s = 0; s < IOS; s++) begin
        for (int j = 0; j <= s; j++) begin
          if (name[j] && (s == j || io_used[s-j-1]) && !io_used[s-j]) begin
            io_used[s] <= 1'b1;
            io_col[s]  <= uncovered_col[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_used <= '0;
      row      <= '0;
    end else if (clear) begin
      row_used <= '0;
      row      <= '0;
    end else if (take_row) begin
      for (int k = 0; k < ROWS; k++) begin
        if ((k == 0 || row_used[k-1]) && !row_used[k]) begin
          row_used[k] <= 1'b1;
          row[k]      <= word_row;
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_io_entries_in_order;
    @(posedge clk) disable iff (!rst_n) ((io_used + 1'b1) & io_used) == '0;
  endproperty
  a_io_entries_in_order :
  assert property (p_io_entries_in_order);

  property p_row_entries_in_order;
    @(posedge clk) disable iff (!rst_n) ((row_used + 1'b1) & row_used) == '0;
  endproperty
  a_row_entries_in_order :
  assert property (p_row_entries_in_order);

  property p_names_fit;
    @(posedge clk) disable iff (!rst_n) need |-> $countones(
        io_used
    ) + $countones(
        name
    ) <= IOS;
  endproperty
  a_names_fit :
  assert property (p_names_fit);

  property p_steps_remain;
    @(posedge clk) disable iff (!rst_n) need && !give_up |-> advance <= length;
  endproperty
  a_steps_remain :
  assert property (p_steps_remain);

  property p_failed_holds;
    @(posedge clk) disable iff (!rst_n) failed && !clear |=> failed;
  endproperty
  a_failed_holds :
  assert property (p_failed_holds);
`endif

endmodule
