// Read compare and fail log. Every read that enters the test bus register goes
// down a READ_LAT deep pipeline with its expected word and tag. In the cycle
// before the compare the tagged memory's response is registered, with both
// words masked to the pass's width, so the compare is an XOR and an OR tree.
// Failing reads leave one cycle later and fill the fail log in read order.
module lb_mbist_cmp
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    parameter type bus_rsp_t = struct packed {
      logic [width(CFG)-1:0] rdata;
      lb_mbist_rec_t         rec;
    },
    localparam int unsigned WIDTH = width(CFG),
    localparam int unsigned NUM_MEMS = int'(CFG.num_mems)
) (
    input logic clk,
    input logic rst_n,

    // Operation entering the bus register
    input logic                      op_valid,
    input logic                      op_write,
    input logic          [WIDTH-1:0] op_data,
    input lb_mbist_tag_t             op_tag,

    // The record field belongs to lb_mbist_regs
    /* verilator lint_off UNUSEDSIGNAL */
    input bus_rsp_t bus_rsp[NUM_MEMS],
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      fail_valid,
    output lb_mbist_tag_t             fail_tag,
    output logic          [WIDTH-1:0] fail_vector,

    input  logic                                  log_clear,
    input  logic          [$clog2(LOG_DEPTH)-1:0] log_sel,
    output logic          [      LOG_COUNT_W-1:0] log_count,
    output logic          [       OVERFLOW_W-1:0] log_overflow,
    output lb_mbist_tag_t                         log_tag,
    output logic          [            WIDTH-1:0] log_vector
);

  // Compare widths per memory
  typedef logic [WIDTH-1:0] word_t;

  function automatic word_t low_ones(input int unsigned bits);
    word_t ones;
    ones = '0;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      if (j < bits) ones[j] = 1'b1;
    end
    return ones;
  endfunction

  word_t macro_mask[NUM_MEMS];
  word_t data_mask [NUM_MEMS];

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mask
    assign macro_mask[m] = low_ones(macro_width(CFG.mem[m]));
    assign data_mask[m]  = low_ones(int'(CFG.mem[m].data_bits));
  end

  // Read pipeline, stage s holds the read issued s + 1 cycles ago
  logic          [READ_LAT-1:0] read_valid;
  lb_mbist_tag_t                read_tag     [READ_LAT];
  word_t                        read_expected[READ_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[READ_LAT-2:0], op_valid && !op_write};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag[0]      <= '0;
      read_expected[0] <= '0;
    end else if (op_valid && !op_write) begin
      read_tag[0]      <= op_tag;
      read_expected[0] <= op_data;
    end
  end

  for (genvar s = 1; s < READ_LAT - 1; s++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_tag[s]      <= '0;
        read_expected[s] <= '0;
      end else if (read_valid[s-1]) begin
        read_tag[s]      <= read_tag[s-1];
        read_expected[s] <= read_expected[s-1];
      end
    end
  end

  // Return select and width mask
  localparam int unsigned RETURN = READ_LAT - 2;

  logic  [MEM_W-1:0] return_mem;
  word_t             return_mask;
  word_t             return_data;
  word_t             compare_data;

  assign return_mem = read_tag[RETURN].mem;

  always_comb begin
    return_mask = '0;
    return_data = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (return_mem == MEM_W'(m)) begin
        return_mask = read_tag[RETURN].pass == PASS_VERIFY ? data_mask[m] : macro_mask[m];
        return_data = bus_rsp[m].rdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag[READ_LAT-1]      <= '0;
      read_expected[READ_LAT-1] <= '0;
      compare_data              <= '0;
    end else if (read_valid[RETURN]) begin
      read_tag[READ_LAT-1]      <= read_tag[RETURN];
      read_expected[READ_LAT-1] <= read_expected[RETURN] & return_mask;
      compare_data              <= return_data & return_mask;
    end
  end

  // Compare
  word_t mismatch;
  assign mismatch = compare_data ^ read_expected[READ_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= read_valid[READ_LAT-1] && |mismatch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_tag    <= '0;
      fail_vector <= '0;
    end else if (read_valid[READ_LAT-1]) begin
      fail_tag    <= read_tag[READ_LAT-1];
      fail_vector <= mismatch;
    end
  end

  // Fail log
  lb_mbist_tag_t                   entry_tag   [LOG_DEPTH];
  word_t                           entry_vector[LOG_DEPTH];
  logic          [LOG_COUNT_W-1:0] entries;
  logic          [ OVERFLOW_W-1:0] overflow;
  logic                            log_full;

  assign log_full = entries == LOG_COUNT_W'(LOG_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries  <= '0;
      overflow <= '0;
    end else if (log_clear) begin
      entries  <= '0;
      overflow <= '0;
    end else if (fail_valid) begin
      if (!log_full) begin
        entries <= entries + LOG_COUNT_W'(1);
      end else if (overflow != '1) begin
        overflow <= overflow + OVERFLOW_W'(1);
      end
    end
  end

  // Entries are zeroed by a clear, so an entry at or above the count reads as zero
  for (genvar e = 0; e < LOG_DEPTH; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_tag[e]    <= '0;
        entry_vector[e] <= '0;
      end else if (log_clear) begin
        entry_tag[e]    <= '0;
        entry_vector[e] <= '0;
      end else if (fail_valid && entries == LOG_COUNT_W'(e)) begin
        entry_tag[e]    <= fail_tag;
        entry_vector[e] <= fail_vector;
      end
    end
  end

  assign log_count    = entries;
  assign log_overflow = overflow;
  assign log_tag      = entry_tag[log_sel];
  assign log_vector   = entry_vector[log_sel];

`ifndef SYNTHESIS
  property p_return_mem_present;
    @(posedge clk) disable iff (!rst_n) read_valid[RETURN] |-> int'(return_mem) < NUM_MEMS;
  endproperty
  a_return_mem_present :
  assert property (p_return_mem_present);

  property p_fail_is_read;
    @(posedge clk) disable iff (!rst_n) fail_valid |-> $past(
        read_valid[READ_LAT-1]
    );
  endproperty
  a_fail_is_read :
  assert property (p_fail_is_read);

  property p_fail_vector_set;
    @(posedge clk) disable iff (!rst_n) fail_valid |-> |fail_vector;
  endproperty
  a_fail_vector_set :
  assert property (p_fail_vector_set);

  property p_log_count_bound;
    @(posedge clk) disable iff (!rst_n) entries <= LOG_COUNT_W'(LOG_DEPTH);
  endproperty
  a_log_count_bound :
  assert property (p_log_count_bound);

  property p_overflow_only_when_full;
    @(posedge clk) disable iff (!rst_n) overflow != '0 |-> log_full;
  endproperty
  a_overflow_only_when_full :
  assert property (p_overflow_only_when_full);
`endif

endmodule
