// Memory BIST collar around one SRAM and its spare rows.
// A functional access is registered on acceptance, reaches the RAM wrappers in
// the next cycle and is answered from the read register FN_READ_LAT cycles after
// acceptance. A test operation from the collar's own copy of the test bus takes
// the same access stage, bare or with the repair record applied. The record's
// row entries and per-column shift selects are registered one cycle behind the
// record itself, so the remap is one small mux per bit. The collar reads only
// its own bits of the test bus, and ready rises only through a synchronizer,
// because a controller reset can move those bits at any time.
module lb_mbist_collar
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    parameter int unsigned INDEX = 0,
    parameter type fn_req_t = lb_mbist_pkg::lb_mbist_fn_req_t,
    parameter type fn_rsp_t = lb_mbist_pkg::lb_mbist_fn_rsp_t,
    parameter type bus_req_t = struct packed {
      logic [int'(CFG.num_mems)-1:0] own;
      logic [int'(CFG.num_mems)-1:0] free;
      logic [int'(CFG.num_mems)-1:0] op_valid;
      logic                          op_write;
      logic                          op_spare;
      logic                          op_apply;
      logic [ADDR_W-1:0]             op_addr;
      logic [width(CFG)-1:0]         op_wdata;
      logic [int'(CFG.num_mems)-1:0] rec_write;
      lb_mbist_rec_t                 rec;
    },
    parameter type bus_rsp_t = struct packed {
      logic [width(CFG)-1:0] rdata;
      lb_mbist_rec_t         rec;
    }
) (
    input logic clk,
    input logic rst_n,

    // Functional port, of which only the memory's own address and data bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fn_req_t fn_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output fn_rsp_t fn_rsp,

    // Test bus, shared by every collar
    /* verilator lint_off UNUSEDSIGNAL */
    input  bus_req_t bus_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output bus_rsp_t bus_rsp
);

  // Geometry
  localparam lb_mbist_mem_t MEM = CFG.mem[INDEX];
  localparam int unsigned WIDTH = width(CFG);
  localparam int unsigned ADDR_BITS = int'(MEM.addr_bits);
  localparam int unsigned COL_BITS = int'(MEM.col_bits);
  localparam int unsigned DATA_BITS = int'(MEM.data_bits);
  localparam int unsigned SPARE_ROWS = int'(MEM.spare_rows);
  localparam int unsigned SPARE_IOS = int'(MEM.spare_ios);
  localparam int unsigned COLUMNS = DATA_BITS + SPARE_IOS;
  localparam int unsigned WORDS = 1 << ADDR_BITS;
  localparam int unsigned SPARE_WORDS = SPARE_ROWS << COL_BITS;
  localparam int unsigned SPARE_ADDR_BITS = (SPARE_WORDS > 1) ? $clog2(SPARE_WORDS) : 1;
  localparam int unsigned ACCESS_BITS = (SPARE_ADDR_BITS > ADDR_BITS) ? SPARE_ADDR_BITS : ADDR_BITS;
  localparam int unsigned SHIFT_W = $clog2(MAX_SPARE_IOS + 1);
  localparam int unsigned ENTRY_W = $clog2(MAX_SPARE_ROWS);
  localparam int unsigned COL_MASK = (1 << COL_BITS) - 1;

  typedef logic [SHIFT_W-1:0] shift_t;

  // Test bus copy
  logic                            ready;
  logic                            test_valid;
  logic                            test_write;
  logic                            test_spare;
  logic                            test_apply;
  logic          [ACCESS_BITS-1:0] test_addr;
  logic          [    COLUMNS-1:0] test_data;
  logic                            released;

  // Functional request register
  logic                            accept;
  logic                            fn_valid;
  logic                            fn_write;
  logic          [  ADDR_BITS-1:0] fn_addr;
  logic          [  DATA_BITS-1:0] fn_data;

  // Record and its applied copy
  lb_mbist_rec_t                   record;
  lb_mbist_rec_t                   applied;
  shift_t        [    COLUMNS-1:0] write_shift_next;
  logic          [    COLUMNS-1:0] write_keep_next;
  shift_t        [  DATA_BITS-1:0] read_shift_next;
  shift_t        [    COLUMNS-1:0] write_shift;
  logic          [    COLUMNS-1:0] write_keep;
  shift_t        [  DATA_BITS-1:0] read_shift;

  // Access stage
  logic                            access_test;
  logic                            access_valid;
  logic                            access_write;
  logic                            access_apply;
  logic                            access_spare_op;
  logic          [ACCESS_BITS-1:0] access_addr;
  logic          [    COLUMNS-1:0] access_data;
  logic          [    COLUMNS-1:0] remapped_data;
  logic                            row_hit;
  logic                            macro_ce;
  logic                            spare_ce;
  logic          [    COLUMNS-1:0] ram_wdata;

  // Read stage
  logic                            read_valid;
  logic                            read_functional;
  logic                            read_spare;
  logic                            read_apply;
  logic          [    COLUMNS-1:0] macro_rdata;
  logic          [    COLUMNS-1:0] spare_rdata;
  logic          [    COLUMNS-1:0] read_word;
  logic          [    COLUMNS-1:0] read_data;
  logic          [    COLUMNS-1:0] rdata;
  logic                            rvalid;

  // Drop the entries above the memory's spare counts
  function automatic lb_mbist_rec_t trim(input lb_mbist_rec_t rec);
    lb_mbist_rec_t kept;
    kept = '0;
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      kept.row_valid[k] = rec.row_valid[k];
      kept.row[k]       = rec.row[k];
    end
    for (int k = 0; k < int'(SPARE_IOS); k++) begin
      kept.io_valid[k] = rec.io_valid[k];
      kept.io_col[k]   = rec.io_col[k];
    end
    return kept;
  endfunction

  // Release synchronizer
  // A controller reset moves the free bit asynchronously, so ready follows
  // only the synchronized copy. The controller lowers free two cycles before
  // it raises own, so the copy is already low whenever own is high, and a
  // reset that clears own never moves the input of the ready flop. Own still
  // keeps ready low for the whole take. The free bit goes straight from the
  // controller's flop to the synchronizer, because a gate here that combined
  // two bits moved by one reset could pass a glitch on as a clean pulse. The
  // synchronizer resets to held, so a collar never opens before it has seen
  // the hold of a controller that is still in reset.
  lb_sync #(
      .RESET_VALUE(1'b0)
  ) u_release (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (bus_req.free[INDEX]),
      .data_out(released)
  );

  // Test bus copy
  // The fields beside op_valid are loaded only for this memory's own
  // operations, so a reset that changes them elsewhere is never sampled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready      <= 1'b0;
      test_valid <= 1'b0;
      test_write <= 1'b0;
      test_spare <= 1'b0;
      test_apply <= 1'b0;
      test_addr  <= '0;
      test_data  <= '0;
    end else begin
      ready      <= !bus_req.own[INDEX] && released;
      test_valid <= bus_req.op_valid[INDEX];
      if (bus_req.op_valid[INDEX]) begin
        test_write <= bus_req.op_write;
        test_spare <= bus_req.op_spare;
        test_apply <= bus_req.op_apply;
        test_addr  <= bus_req.op_addr[ACCESS_BITS-1:0];
        test_data  <= bus_req.op_wdata[COLUMNS-1:0];
      end
    end
  end

  // Record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record <= '0;
    end else if (bus_req.rec_write[INDEX]) begin
      record <= trim(bus_req.rec);
    end
  end

  // Functional request register
  assign accept = fn_req.valid && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_valid <= 1'b0;
      fn_write <= 1'b0;
      fn_addr  <= '0;
      fn_data  <= '0;
    end else begin
      fn_valid <= accept;
      if (accept) begin
        fn_write <= fn_req.write;
        fn_addr  <= fn_req.addr[ADDR_BITS-1:0];
        fn_data  <= fn_req.wdata[DATA_BITS-1:0];
      end
    end
  end

  // Column selects of the record
  always_comb begin
    logic        [MAX_SPARE_IOS-1:0] names;
    int unsigned                     rank;
    int unsigned                     below;
    int unsigned                     shift;
    logic                            named;

    // An entry names a column when valid, inside the macro and not a repeat
    names = '0;
    for (int k = 0; k < int'(SPARE_IOS); k++) begin
      names[k] = record.io_valid[k] && (int'(record.io_col[k]) < int'(COLUMNS));
      for (int i = 0; i < k; i++) begin
        if (names[i] && record.io_col[i] == record.io_col[k]) begin
          names[k] = 1'b0;
        end
      end
    end

    for (int j = 0; j < int'(COLUMNS); j++) begin
      below = 0;
      named = 1'b0;
      for (int k = 0; k < int'(SPARE_IOS); k++) begin
        if (names[k] && int'(record.io_col[k]) < j) begin
          below++;
        end
        if (names[k] && int'(record.io_col[k]) == j) begin
          named = 1'b1;
        end
      end
      write_shift_next[j] = SHIFT_W'(below);
      write_keep_next[j]  = !named && (j - int'(below) < int'(DATA_BITS));
    end

    // Data bit d skips every named column whose index less its rank is at most d
    for (int d = 0; d < int'(DATA_BITS); d++) begin
      shift = 0;
      for (int k = 0; k < int'(SPARE_IOS); k++) begin
        rank = 0;
        for (int i = 0; i < int'(SPARE_IOS); i++) begin
          if (names[i] && record.io_col[i] < record.io_col[k]) begin
            rank++;
          end
        end
        if (names[k] && int'(record.io_col[k]) - int'(rank) <= d) begin
          shift++;
        end
      end
      read_shift_next[d] = SHIFT_W'(shift);
    end
  end

  // Applied record and selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied <= '0;
      for (int j = 0; j < int'(COLUMNS); j++) begin
        write_shift[j] <= '0;
        write_keep[j]  <= j < int'(DATA_BITS);
      end
      read_shift <= '0;
    end else begin
      applied     <= record;
      write_shift <= write_shift_next;
      write_keep  <= write_keep_next;
      read_shift  <= read_shift_next;
    end
  end

  // Access stage, the test operation taking precedence
  assign access_test = test_valid;
  assign access_valid = test_valid || fn_valid;
  assign access_write = access_test ? test_write : fn_write;
  assign access_apply = !access_test || test_apply;
  assign access_spare_op = access_test && test_spare;
  assign access_addr = access_test ? test_addr : ACCESS_BITS'(fn_addr);
  assign access_data = access_test ? test_data : COLUMNS'(fn_data);

  // Data bit d goes to column d + shift, and unkept columns are written with zero
  always_comb begin
    remapped_data = '0;
    for (int j = 0; j < int'(COLUMNS); j++) begin
      for (int s = 0; s <= int'(SPARE_IOS); s++) begin
        if (j >= s && j - s < int'(DATA_BITS) && write_shift[j] == SHIFT_W'(s)) begin
          remapped_data[j] = write_keep[j] && access_data[j-s];
        end
      end
    end
  end

  assign spare_ce  = access_valid && (access_spare_op || (access_apply && row_hit));
  assign macro_ce  = access_valid && !spare_ce;
  assign ram_wdata = (access_apply && !access_spare_op) ? remapped_data : access_data;

  // RAM wrappers
  lb_mbist_ram #(
      .WORDS(WORDS),
      .WIDTH(COLUMNS),
      .INDEX(INDEX),
      .SPARE(1'b0)
  ) u_macro (
      .clk  (clk),
      .ce   (macro_ce),
      .we   (access_write),
      .addr (access_addr[ADDR_BITS-1:0]),
      .wdata(ram_wdata),
      .rdata(macro_rdata)
  );

  if (SPARE_ROWS > 0) begin : g_spare
    logic [          ROW_W-1:0] access_row;
    logic [        ENTRY_W-1:0] row_entry;
    logic [SPARE_ADDR_BITS-1:0] spare_addr;

    assign access_row = ROW_W'(access_addr[ADDR_BITS-1:0] >> COL_BITS);

    // Row match, lowest entry first
    always_comb begin
      row_hit   = 1'b0;
      row_entry = '0;
      for (int k = int'(SPARE_ROWS) - 1; k >= 0; k--) begin
        if (applied.row_valid[k] && applied.row[k] == access_row) begin
          row_hit   = 1'b1;
          row_entry = ENTRY_W'(k);
        end
      end
    end

    // A replaced row takes word entry * words-a-row + column of the spare rows
    assign spare_addr = access_spare_op ? SPARE_ADDR_BITS'(access_addr) :
        SPARE_ADDR_BITS'((int'(row_entry) << COL_BITS) | (int'(access_addr) & COL_MASK));

    lb_mbist_ram #(
        .WORDS(SPARE_WORDS),
        .WIDTH(COLUMNS),
        .INDEX(INDEX),
        .SPARE(1'b1)
    ) u_spare (
        .clk  (clk),
        .ce   (spare_ce),
        .we   (access_write),
        .addr (spare_addr),
        .wdata(ram_wdata),
        .rdata(spare_rdata)
    );
  end else begin : g_no_spare
    assign row_hit     = 1'b0;
    assign spare_rdata = '0;
  end

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid      <= 1'b0;
      read_functional <= 1'b0;
      read_spare      <= 1'b0;
      read_apply      <= 1'b0;
    end else begin
      read_valid      <= access_valid && !access_write;
      read_functional <= fn_valid && !access_test;
      read_spare      <= spare_ce;
      read_apply      <= access_apply && !access_spare_op;
    end
  end

  assign read_word = read_spare ? spare_rdata : macro_rdata;

  // Data bit d comes from column d + shift
  always_comb begin
    read_data = '0;
    for (int d = 0; d < int'(DATA_BITS); d++) begin
      for (int s = 0; s <= int'(SPARE_IOS); s++) begin
        if (d + s < int'(COLUMNS) && read_shift[d] == SHIFT_W'(s)) begin
          read_data[d] = read_word[d+s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rdata  <= '0;
    end else begin
      rvalid <= read_valid && read_functional;
      if (read_valid) begin
        rdata <= read_apply ? read_data : read_word;
      end
    end
  end

  // Responses
  assign fn_rsp.ready  = ready;
  assign fn_rsp.rvalid = rvalid;
  assign fn_rsp.rdata  = FN_DATA_W'(rdata[DATA_BITS-1:0]);

  assign bus_rsp.rdata = WIDTH'(rdata);
  assign bus_rsp.rec   = applied;

  // Invariants
`ifndef SYNTHESIS
  logic remap_ok;

  // Every data bit reads back from the column that it is written to, and that
  // column is named by no entry of the applied record.
  always_comb begin
    int unsigned column;
    remap_ok = 1'b1;
    for (int d = 0; d < int'(DATA_BITS); d++) begin
      column = d + int'(read_shift[d]);
      if (column >= COLUMNS || !write_keep[column] || column - int'(write_shift[column]) != d) begin
        remap_ok = 1'b0;
      end else begin
        for (int k = 0; k < int'(SPARE_IOS); k++) begin
          if (applied.io_valid[k] && int'(applied.io_col[k]) == column) begin
            remap_ok = 1'b0;
          end
        end
      end
    end
  end

  property p_read_answered;
    @(posedge clk) disable iff (!rst_n) (accept && !fn_req.write) |-> ##FN_READ_LAT rvalid;
  endproperty
  a_read_answered :
  assert property (p_read_answered);

  property p_answer_requested;
    @(posedge clk) disable iff (!rst_n) rvalid |-> $past(
        accept && !fn_req.write, FN_READ_LAT
    );
  endproperty
  a_answer_requested :
  assert property (p_answer_requested);

  // Ready rises only after the synchronized free bit was high and own low,
  // and falls in the cycle after a take reaches the collar.
  property p_ready_released;
    @(posedge clk) disable iff (!rst_n) $rose(
        ready
    ) |-> $past(
        released && !bus_req.own[INDEX]
    );
  endproperty
  a_ready_released :
  assert property (p_ready_released);

  // The controller lowers free two cycles before it raises own, so the
  // synchronizer output is low whenever own is high, and a controller reset
  // that clears own never moves the input of the ready flop
  property p_own_released;
    @(posedge clk) disable iff (!rst_n) bus_req.own[INDEX] |-> !released;
  endproperty
  a_own_released :
  assert property (p_own_released);

  property p_ready_taken;
    @(posedge clk) disable iff (!rst_n) bus_req.own[INDEX] |=> !ready;
  endproperty
  a_ready_taken :
  assert property (p_ready_taken);

  property p_ready_held;
    @(posedge clk) disable iff (!rst_n) !released |=> !ready;
  endproperty
  a_ready_held :
  assert property (p_ready_held);

  property p_released_held;
    @(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) |-> !ready;
  endproperty
  a_released_held :
  assert property (p_released_held);

  property p_no_collision;
    @(posedge clk) disable iff (!rst_n) !(test_valid && fn_valid);
  endproperty
  a_no_collision :
  assert property (p_no_collision);

  property p_test_owned;
    @(posedge clk) disable iff (!rst_n) test_valid |-> !ready;
  endproperty
  a_test_owned :
  assert property (p_test_owned);

  property p_one_ram;
    @(posedge clk) disable iff (!rst_n) !(macro_ce && spare_ce);
  endproperty
  a_one_ram :
  assert property (p_one_ram);

  property p_remap;
    @(posedge clk) disable iff (!rst_n) remap_ok;
  endproperty
  a_remap :
  assert property (p_remap);

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {ready, released, rvalid, test_valid, fn_valid, macro_ce, spare_ce}
    );
  endproperty
  a_known :
  assert property (p_known);
`endif

endmodule
