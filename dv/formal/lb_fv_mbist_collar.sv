// lb_mbist_collar with a free functional user, test bus and record
module lb_fv_mbist_collar
  import lb_mbist_pkg::*;
#(
    // Remap checks at the RAM pins, or the functional port checks
    parameter bit REMAP = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Functional user
    input logic       fn_valid,
    input logic       fn_write,
    input logic [3:0] fn_addr,
    input logic [3:0] fn_wdata,

    // Test bus, shaped below into what the controller can send
    input logic       bus_reset,
    input logic       bus_own,
    input logic       bus_other,
    input logic       bus_hold,
    input logic       bus_op,
    input logic       bus_write,
    input logic [1:0] bus_kind,
    input logic [2:0] bus_addr,
    input logic [4:0] bus_wdata,
    input logic       bus_rec_write,

    // Record, taken while in reset and then held
    input logic [MAX_SPARE_ROWS-1:0]       rec_row_valid,
    input logic [MAX_SPARE_ROWS-1:0][2:0]  rec_row,
    input logic [ MAX_SPARE_IOS-1:0]       rec_io_valid,
    input logic [ MAX_SPARE_IOS-1:0][2:0]  rec_io_col
);

  // Memory 0 of 4 rows of 2 words, 3 data bits, 2 spare rows and 2 spare IOs,
  // and a second memory of the same shape whose bits the collar must ignore
  function automatic lb_mbist_cfg_t fv_cfg();
    lb_mbist_cfg_t cfg;
    cfg                   = '0;
    cfg.num_mems          = 4'd2;
    cfg.mem[0].addr_bits  = 5'd3;
    cfg.mem[0].col_bits   = 3'd1;
    cfg.mem[0].data_bits  = 7'd3;
    cfg.mem[0].spare_rows = SPARE_W'(2);
    cfg.mem[0].spare_ios  = SPARE_W'(2);
    cfg.mem[1]            = cfg.mem[0];
    return cfg;
  endfunction

  localparam lb_mbist_cfg_t CFG = fv_cfg();
  localparam int unsigned NUM_MEMS = 2;
  localparam int unsigned WIDTH = width(CFG);
  localparam int unsigned ADDR_BITS = 3;
  localparam int unsigned COL_BITS = 1;
  localparam int unsigned DATA_BITS = 3;
  localparam int unsigned SPARE_ROWS = 2;
  localparam int unsigned SPARE_IOS = 2;
  localparam int unsigned COLUMNS = DATA_BITS + SPARE_IOS;
  localparam int unsigned SPARE_WORDS = SPARE_ROWS << COL_BITS;
  localparam int unsigned SPARE_ADDR_BITS = $clog2(SPARE_WORDS);

  // A record written in the analysis is used by a verify operation two slots
  // later (REC_SLOT against T_ANALYSIS). A commit takes at least one register
  // stage of the controller before the collar, so a functional access
  // accepted three cycles after the record reaches the collar must use it.
  localparam int unsigned TEST_SETTLE = T_ANALYSIS - REC_SLOT;
  localparam int unsigned FN_SETTLE = 3;
  localparam int unsigned OWN_LEAD = T_TAKE - 1;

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

  typedef struct packed {
    logic [WIDTH-1:0] rdata;
    lb_mbist_rec_t    rec;
  } bus_rsp_t;

  // Reset history
  logic started = 1'b0;
  logic reset_last;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    reset_last <= !rst_n;
  end

  // Chosen record, held outside reset
  lb_mbist_rec_t chosen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen <= '0;
      for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
        chosen.row_valid[k] <= rec_row_valid[k];
        chosen.row[k]       <= ROW_W'(rec_row[k]);
      end
      for (int k = 0; k < MAX_SPARE_IOS; k++) begin
        chosen.io_valid[k] <= rec_io_valid[k];
        chosen.io_col[k]   <= COL_W'(rec_io_col[k]);
      end
    end
  end

  // Test bus as the controller drives it
  // Free is low while own is high and in the two cycles before own rises, and
  // the environment lowers it ahead of a take with bus_hold. A controller reset
  // clears own at once and leaves free to the hold, which is set with POST and
  // clear without it. A test operation comes only after the memory has been
  // taken for OWN_LEAD cycles, and the memory is given back no sooner than
  // T_PASS cycles after the last one unless the controller is reset.
  logic [3:0] own_count;
  logic [3:0] since_op;
  logic       own;
  logic       own_last;
  logic [1:0] free_last;
  logic       op_valid;
  logic       rec_write;
  bus_req_t   bus_req;
  bus_rsp_t   bus_rsp;

  assign own = !bus_reset && (own_last || (free_last == '0))
      && (bus_own || (since_op < 4'(T_PASS)));
  assign op_valid  = bus_op && own && (own_count >= 4'(OWN_LEAD));
  assign rec_write = bus_rec_write && !bus_reset && (own || since_op >= 4'(T_PASS));

  always_ff @(posedge clk) begin
    if (!started) begin
      own_count <= '0;
      since_op  <= '1;
    end else begin
      own_count <= !own ? '0 : (own_count == '1) ? own_count : own_count + 1'b1;
      since_op  <= bus_reset ? '1 : op_valid ? '0 : (since_op == '1) ? since_op : since_op + 1'b1;
    end
  end

  // Bus history, free before the first cycle
  always_ff @(posedge clk) begin
    own_last  <= own;
    free_last <= {free_last[0], bus_req.free[0]};
  end

  always_comb begin
    bus_req           = '0;
    bus_req.own       = {bus_other && !own, own};
    bus_req.free      = ~(bus_req.own | {NUM_MEMS{bus_hold}});
    bus_req.op_valid  = {1'b0, op_valid};
    bus_req.op_write  = bus_write;
    bus_req.op_spare  = op_valid && (bus_kind == 2'd1);
    bus_req.op_apply  = op_valid && (bus_kind >= 2'd2);
    bus_req.op_addr   = bus_req.op_spare ? ADDR_W'(bus_addr[SPARE_ADDR_BITS-1:0])
        : ADDR_W'(bus_addr);
    bus_req.op_wdata  = bus_req.op_apply ? WIDTH'(bus_wdata[DATA_BITS-1:0]) : bus_wdata;
    bus_req.rec_write = {1'b0, rec_write};
    bus_req.rec       = chosen;
  end

  // Functional user, whose high address and data bits must be ignored
  lb_mbist_fn_req_t fn_req;
  lb_mbist_fn_rsp_t fn_rsp;

  always_comb begin
    fn_req       = '0;
    fn_req.valid = fn_valid;
    fn_req.write = fn_write;
    fn_req.addr  = ADDR_W'(fn_addr);
    fn_req.wdata = {fn_wdata[3], {(FN_DATA_W - 4) {1'b0}}, fn_wdata[2:0]};
  end

  lb_mbist_collar #(
      .CFG      (CFG),
      .INDEX    (0),
      .fn_req_t (lb_mbist_fn_req_t),
      .fn_rsp_t (lb_mbist_fn_rsp_t),
      .bus_req_t(bus_req_t),
      .bus_rsp_t(bus_rsp_t)
  ) u_collar (
      .clk    (clk),
      .rst_n  (rst_n),
      .fn_req (fn_req),
      .fn_rsp (fn_rsp),
      .bus_req(bus_req),
      .bus_rsp(bus_rsp)
  );

  // RAM wrapper pins
  logic                       macro_ce;
  logic                       macro_we;
  logic [      ADDR_BITS-1:0] macro_addr;
  logic [        COLUMNS-1:0] macro_wdata;
  logic [        COLUMNS-1:0] macro_rdata;
  logic                       spare_ce;
  logic                       spare_we;
  logic [SPARE_ADDR_BITS-1:0] spare_addr;
  logic [        COLUMNS-1:0] spare_wdata;
  logic [        COLUMNS-1:0] spare_rdata;

  assign macro_ce    = u_collar.u_macro.ce;
  assign macro_we    = u_collar.u_macro.we;
  assign macro_addr  = u_collar.u_macro.addr;
  assign macro_wdata = u_collar.u_macro.wdata;
  assign macro_rdata = u_collar.u_macro.rdata;
  assign spare_ce    = u_collar.g_spare.u_spare.ce;
  assign spare_we    = u_collar.g_spare.u_spare.we;
  assign spare_addr  = u_collar.g_spare.u_spare.addr;
  assign spare_wdata = u_collar.g_spare.u_spare.wdata;
  assign spare_rdata = u_collar.g_spare.u_spare.rdata;

  // Record in force, from our own reading of the specification
  // Entries past the spare counts and IO entries at or above C name nothing.
  logic       rec_ours;
  logic       has_rec;
  logic [3:0] since_rec;
  logic       rec_test_known;
  logic       rec_fn_known;
  lb_mbist_rec_t rec_now;

  always_ff @(posedge clk) begin
    if (!started || !rst_n) begin
      has_rec   <= 1'b0;
      since_rec <= '1;
    end else if (rec_ours) begin
      has_rec   <= 1'b1;
      since_rec <= 4'd1;
    end else if (since_rec != '1) begin
      since_rec <= since_rec + 1'b1;
    end
  end

  assign rec_ours       = bus_req.rec_write[0];
  assign rec_now        = has_rec ? chosen : '0;
  assign rec_test_known = !rec_ours && (!has_rec || (since_rec >= 4'(TEST_SETTLE)));
  assign rec_fn_known   = !rec_ours && (!has_rec || (since_rec >= 4'(FN_SETTLE)));

  logic [COLUMNS-1:0] named;
  logic [DATA_BITS-1:0][2:0] place;
  logic [SPARE_ROWS-1:0] row_match;
  logic [ADDR_BITS-1:0] access_addr;
  logic [ADDR_BITS-COL_BITS-1:0] access_row;

  always_comb begin
    named = '0;
    for (int k = 0; k < SPARE_IOS; k++) begin
      if (rec_now.io_valid[k] && rec_now.io_col[k] < COL_W'(COLUMNS)) begin
        named[rec_now.io_col[k][2:0]] = 1'b1;
      end
    end
  end

  // Data bit d goes to the (d + 1)-th column not named
  always_comb begin
    int d;
    d = 0;
    place = '0;
    for (int j = 0; j < COLUMNS; j++) begin
      if (!named[j] && d < DATA_BITS) begin
        place[d] = 3'(j);
        d++;
      end
    end
  end

  // Request of this cycle, seen at the pins in the next
  logic                 fn_accept;
  logic                 test_op;
  logic                 access;
  logic                 access_write;
  logic                 access_bare;
  logic                 access_spare;
  logic [COLUMNS-1:0]   access_data;
  logic                 access_known;

  assign fn_accept    = fn_req.valid && fn_rsp.ready;
  assign test_op      = bus_req.op_valid;
  assign access       = fn_accept || test_op;
  assign access_write = test_op ? bus_req.op_write : fn_req.write;
  assign access_bare  = test_op && !bus_req.op_apply;
  assign access_spare = test_op && bus_req.op_spare;
  assign access_addr  = test_op ? bus_req.op_addr[ADDR_BITS-1:0] : fn_req.addr[ADDR_BITS-1:0];
  assign access_row   = access_addr[ADDR_BITS-1:COL_BITS];
  assign access_known = test_op ? rec_test_known : rec_fn_known;

  always_comb begin
    for (int k = 0; k < SPARE_ROWS; k++) begin
      row_match[k] = rec_now.row_valid[k] && (rec_now.row[k] == ROW_W'(access_row));
    end
  end

  always_comb begin
    access_data = '0;
    if (access_bare) begin
      access_data = bus_req.op_wdata[COLUMNS-1:0];
    end else begin
      for (int d = 0; d < DATA_BITS; d++) begin
        access_data[place[d]] = test_op ? bus_req.op_wdata[d] : fn_req.wdata[d];
      end
    end
  end

  // Expected pins one cycle on
  logic                       expect_valid;
  logic                       expect_known;
  logic                       expect_test;
  logic                       expect_read;
  logic                       expect_write;
  logic                       expect_bare;
  logic                       expect_macro;
  logic                       expect_spare;
  logic [      ADDR_BITS-1:0] expect_macro_addr;
  logic [SPARE_ADDR_BITS-1:0] expect_spare_addr;
  logic [        COLUMNS-1:0] expect_data;
  logic [      DATA_BITS-1:0][2:0] expect_place;

  always_ff @(posedge clk) begin
    if (!started) begin
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= access && rst_n;
    end
    expect_known      <= access_known;
    expect_test       <= test_op;
    expect_write      <= access_write;
    expect_read       <= access && !access_write;
    expect_bare       <= access_bare;
    expect_data       <= access_data;
    expect_place      <= place;
    expect_macro_addr <= access_addr;
    expect_spare      <= access_spare || (!access_bare && (row_match != '0));
    if (access_spare) begin
      expect_spare_addr <= SPARE_ADDR_BITS'(bus_req.op_addr);
    end else begin
      expect_spare_addr <= {!row_match[0], access_addr[COL_BITS-1:0]};
    end
  end

  assign expect_macro = !expect_spare;

  // Read data leave the wrapper one cycle after the pins and are answered in the next
  logic                      read_at_pins;
  logic                      read_due;
  logic                      read_spare_q;
  logic                      read_bare_q;
  logic                      read_test_q;
  logic                      read_known_q;
  logic [DATA_BITS-1:0][2:0] read_place_q;
  logic                      answer_ready;
  logic                      answer_bare;
  logic                      answer_test;
  logic                      answer_known;
  logic [DATA_BITS-1:0][2:0] answer_place;
  logic [COLUMNS-1:0]        word_q;
  logic [WIDTH-1:0]          answer_word;

  assign read_at_pins = expect_valid && expect_read && rst_n;

  always_ff @(posedge clk) begin
    if (!started) begin
      read_due     <= 1'b0;
      answer_ready <= 1'b0;
    end else begin
      read_due     <= read_at_pins;
      answer_ready <= read_due && rst_n;
    end
    read_spare_q <= expect_spare;
    read_bare_q  <= expect_bare;
    read_test_q  <= expect_test;
    read_known_q <= expect_known;
    read_place_q <= expect_place;
    answer_bare  <= read_bare_q;
    answer_test  <= read_test_q;
    answer_known <= read_known_q;
    answer_place <= read_place_q;
    word_q       <= read_spare_q ? spare_rdata : macro_rdata;
  end

  always_comb begin
    answer_word = '0;
    if (answer_bare) begin
      answer_word = WIDTH'(word_q);
    end else begin
      for (int d = 0; d < DATA_BITS; d++) begin
        answer_word[d] = word_q[answer_place[d]];
      end
    end
  end

  logic fn_answer_due;
  logic test_answer_due;

  assign fn_answer_due   = answer_ready && rst_n && !answer_test;
  assign test_answer_due = answer_ready && rst_n && answer_test;

  // Functional port rules
  // Ready is high in a cycle when free was high three cycles before, and a
  // cycle in collar reset counts as held.
  logic [2:0] free_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_seen <= '0;
    end else begin
      free_seen <= {free_seen[1:0], bus_req.free[0]};
    end
  end

  logic ready_expected;
  logic fn_rdata_expected;

  assign ready_expected = started && rst_n && free_seen[2];

  // Checks, each one expression
  logic checking;
  logic pins_one_place;
  logic pins_quiet;
  logic macro_access;
  logic spare_access;
  logic macro_data;
  logic spare_data;
  logic fn_gathered;
  logic test_gathered;
  logic ready_rule;
  logic own_released;
  logic rvalid_rule;

  assign checking       = started && rst_n && !reset_last;
  assign pins_one_place = !expect_valid || !expect_known || (expect_macro ? (macro_ce && !spare_ce)
      : (spare_ce && !macro_ce));
  assign pins_quiet     = expect_valid || (!macro_ce && !spare_ce);
  assign macro_access   = !(expect_valid && expect_known && macro_ce)
      || (macro_we == expect_write && macro_addr == expect_macro_addr);
  assign spare_access   = !(expect_valid && expect_known && spare_ce)
      || (spare_we == expect_write && spare_addr == expect_spare_addr);
  assign macro_data     = !(expect_valid && expect_known && expect_write && macro_ce)
      || (macro_wdata == expect_data);
  assign spare_data     = !(expect_valid && expect_known && expect_write && spare_ce)
      || (spare_wdata == expect_data);
  assign fn_gathered    = !(fn_answer_due && answer_known)
      || (fn_rsp.rdata == FN_DATA_W'(answer_word));
  assign test_gathered  = !(test_answer_due && answer_known) || (bus_rsp.rdata == answer_word);
  assign ready_rule     = fn_rsp.ready == ready_expected;
  assign own_released   = !bus_req.own[0] || !u_collar.released;
  assign rvalid_rule    = fn_rsp.rvalid == fn_answer_due;

  always_comb begin
    if (!started) assume (!rst_n);

`ifdef FORMAL
    if (started && REMAP && checking) begin
      // Every access goes to exactly one wrapper, at the place the record gives
      assert (pins_one_place);
      assert (pins_quiet);
      assert (macro_access);
      assert (spare_access);

      // Data bits on the columns not named, in order, and zero elsewhere
      assert (macro_data);
      assert (spare_data);

      // Read data gathered back from the same columns
      assert (fn_gathered);
      assert (test_gathered);
    end

    // Ready exactly as free three cycles before and the collar reset give it,
    // the synchronizer output low whenever own is high, and each accepted read
    // answered once, FN_READ_LAT cycles on
    if (started && !REMAP) begin
      assert (ready_rule);
      assert (own_released);
      assert (rvalid_rule);
    end
`endif
  end

`ifndef FORMAL
  if (REMAP) begin : g_remap_checks
    a_pins_one_place: assert property (@(posedge clk) checking |-> pins_one_place);
    a_pins_quiet: assert property (@(posedge clk) checking |-> pins_quiet);
    a_macro_access: assert property (@(posedge clk) checking |-> macro_access);
    a_spare_access: assert property (@(posedge clk) checking |-> spare_access);
    a_macro_data: assert property (@(posedge clk) checking |-> macro_data);
    a_spare_data: assert property (@(posedge clk) checking |-> spare_data);
    a_fn_gathered: assert property (@(posedge clk) checking |-> fn_gathered);
    a_test_gathered: assert property (@(posedge clk) checking |-> test_gathered);
  end else begin : g_port_checks
    a_ready_rule: assert property (@(posedge clk) started |-> ready_rule);
    a_own_released: assert property (@(posedge clk) started |-> own_released);
    a_rvalid_rule: assert property (@(posedge clk) started |-> rvalid_rule);
  end
`endif

endmodule
