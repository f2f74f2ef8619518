// lb_mbist_bira on a free fail stream, following one failing cell chosen at reset
module lb_fv_mbist_bira
  import lb_mbist_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_IOS  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       clear_in,
    input logic       fail_in,
    input logic [1:0] fail_pass_in,
    input logic [3:0] fail_addr_in,
    input logic [6:0] fail_vector_in,

    input logic [2:0] track_row_in,
    input logic [2:0] track_col_in
);

  // One memory of 8 rows of 2 words and 3 data bits
  function automatic lb_mbist_cfg_t fv_cfg();
    lb_mbist_cfg_t cfg;
    cfg                   = '0;
    cfg.num_mems          = 4'd1;
    cfg.mem[0].addr_bits  = 5'd4;
    cfg.mem[0].col_bits   = 3'd1;
    cfg.mem[0].data_bits  = 7'd3;
    cfg.mem[0].spare_rows = SPARE_W'(SPARE_ROWS);
    cfg.mem[0].spare_ios  = SPARE_W'(SPARE_IOS);
    return cfg;
  endfunction

  localparam lb_mbist_cfg_t CFG = fv_cfg();
  localparam int unsigned WIDTH = width(CFG);
  localparam int unsigned COL_BITS = 1;
  localparam int unsigned DATA_BITS = 3;
  localparam int unsigned COLUMNS = DATA_BITS + SPARE_IOS;

  // Earliest fails after a TAKE, between the spare and raw passes, and before verify
  localparam logic [3:0] FIRST_FAIL = 4'(T_TAKE + READ_LAT + 1);
  localparam logic [3:0] PASS_GAP = 4'(T_PASS + 1);
  localparam logic [3:0] VERIFY_GAP = 4'(T_ANALYSIS);
  localparam logic [3:0] SETTLE = 4'd5;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Tracked cell, chosen in reset and then held
  logic [2:0] track_row;
  logic [2:0] track_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_row <= track_row_in;
      track_col <= (track_col_in < 3'(COLUMNS)) ? track_col_in : track_col_in - 3'(COLUMNS);
    end
  end

  // Fail stream as lb_mbist_cmp delivers it within one analysis
  logic              cleared;
  logic [3:0]        since_clear;
  logic [3:0]        since_fail;
  logic [3:0]        since_spare;
  logic              spare_seen;
  logic              raw_seen;
  logic              verify_seen;
  logic              bira_clear;
  logic              fail_valid;
  lb_mbist_pass_e    fail_pass;
  lb_mbist_tag_t     fail_tag;
  logic [WIDTH-1:0]  fail_vector;
  logic              pass_legal;

  assign fail_pass  = lb_mbist_pass_e'(fail_pass_in);
  assign bira_clear = clear_in && rst_n && (since_fail >= 4'd6);

  always_comb begin
    case (fail_pass)
      PASS_SPARE:  pass_legal = (SPARE_ROWS > 0) && !raw_seen && !verify_seen;
      PASS_RAW:    pass_legal = !verify_seen && (!spare_seen || since_spare >= PASS_GAP);
      PASS_VERIFY: pass_legal = raw_seen && (verify_seen || since_fail >= VERIFY_GAP);
      default:     pass_legal = 1'b0;
    endcase
  end

  always_comb begin
    fail_tag      = '0;
    fail_tag.pass = fail_pass;
    fail_tag.addr = (fail_pass == PASS_SPARE)
        ? ADDR_W'(fail_addr_in[COL_BITS:0]) & ADDR_W'((SPARE_ROWS << COL_BITS) - 1)
        : ADDR_W'(fail_addr_in);
    fail_vector   = (fail_pass == PASS_VERIFY) ? WIDTH'(fail_vector_in[DATA_BITS-1:0])
        : WIDTH'(fail_vector_in);
  end

  assign fail_valid = fail_in && cleared && !bira_clear && (since_clear >= FIRST_FAIL)
      && pass_legal && (fail_vector != '0);

  always_ff @(posedge clk) begin
    if (!started || !rst_n) begin
      cleared     <= 1'b0;
      since_clear <= '0;
      since_fail  <= '1;
      since_spare <= '1;
      spare_seen  <= 1'b0;
      raw_seen    <= 1'b0;
      verify_seen <= 1'b0;
    end else if (bira_clear) begin
      cleared     <= 1'b1;
      since_clear <= 4'd1;
      since_fail  <= '1;
      since_spare <= '1;
      spare_seen  <= 1'b0;
      raw_seen    <= 1'b0;
      verify_seen <= 1'b0;
    end else begin
      if (since_clear != '1) since_clear <= since_clear + 1'b1;
      if (fail_valid) begin
        since_fail <= 4'd1;
      end else if (since_fail != '1) begin
        since_fail <= since_fail + 1'b1;
      end
      if (fail_valid && fail_pass == PASS_SPARE) begin
        since_spare <= 4'd1;
        spare_seen  <= 1'b1;
      end else if (since_spare != '1) begin
        since_spare <= since_spare + 1'b1;
      end
      if (fail_valid && fail_pass == PASS_RAW) raw_seen <= 1'b1;
      if (fail_valid && fail_pass == PASS_VERIFY) verify_seen <= 1'b1;
    end
  end

  logic                      bira_fail_seen;
  logic                      bira_repairable;
  lb_mbist_rec_t             bira_rec;
  logic [MAX_SPARE_ROWS-1:0] bira_bad_rows;

  lb_mbist_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk            (clk),
      .rst_n          (rst_n),
      .bira_clear     (bira_clear),
      .bira_mem       (MEM_W'(0)),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .fail_vector    (fail_vector),
      .bira_fail_seen (bira_fail_seen),
      .bira_repairable(bira_repairable),
      .bira_rec       (bira_rec),
      .bira_bad_rows  (bira_bad_rows)
  );

  // What the analysis has been shown
  logic                      cell_seen;
  logic [MAX_SPARE_ROWS-1:0] bad_rows;
  logic                      settled;

  always_ff @(posedge clk) begin
    if (!started || !rst_n || bira_clear) begin
      cell_seen <= 1'b0;
      bad_rows  <= '0;
    end else if (fail_valid) begin
      if (fail_pass == PASS_RAW && fail_tag.addr[3:COL_BITS] == track_row
          && fail_vector[track_col]) begin
        cell_seen <= 1'b1;
      end
      if (fail_pass == PASS_SPARE) bad_rows[fail_tag.addr[COL_BITS]] <= 1'b1;
    end
  end

  assign settled = started && rst_n && cleared && !bira_clear && (since_fail >= SETTLE)
      && (since_clear >= SETTLE);

  // Cover of the tracked cell, and use of spares that exist and passed
  logic covered;
  logic rows_in_range;
  logic rows_good;
  logic ios_in_range;

  always_comb begin
    covered       = 1'b0;
    rows_in_range = 1'b1;
    rows_good     = 1'b1;
    ios_in_range  = 1'b1;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (bira_rec.row_valid[k] && bira_rec.row[k] == ROW_W'(track_row)) covered = 1'b1;
      if (bira_rec.row_valid[k] && k >= SPARE_ROWS) rows_in_range = 1'b0;
      if (bira_rec.row_valid[k] && bad_rows[k]) rows_good = 1'b0;
    end
    for (int k = 0; k < MAX_SPARE_IOS; k++) begin
      if (bira_rec.io_valid[k] && bira_rec.io_col[k] == COL_W'(track_col)) covered = 1'b1;
      if (bira_rec.io_valid[k] && (k >= SPARE_IOS || bira_rec.io_col[k] >= COL_W'(COLUMNS))) begin
        ios_in_range = 1'b0;
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);

`ifdef FORMAL
    if (settled) begin
      assert (!(cell_seen && bira_repairable) || covered);
      assert (bira_bad_rows == bad_rows);
      assert (rows_good && rows_in_range && ios_in_range);
      assert (raw_seen || (bira_rec.row_valid == '0 && bira_rec.io_valid == '0));
    end
`endif
  end

`ifndef FORMAL
  property p_cover_tracked_cell;
    @(posedge clk) settled |-> !(cell_seen && bira_repairable) || covered;
  endproperty

  property p_bad_rows;
    @(posedge clk) settled |-> bira_bad_rows == bad_rows;
  endproperty

  property p_spares_used;
    @(posedge clk) settled |-> rows_good && rows_in_range && ios_in_range;
  endproperty

  property p_empty_without_fail;
    @(posedge clk) settled |-> raw_seen || (bira_rec.row_valid == '0 && bira_rec.io_valid == '0);
  endproperty

  a_cover_tracked_cell: assert property (p_cover_tracked_cell);
  a_bad_rows: assert property (p_bad_rows);
  a_spares_used: assert property (p_spares_used);
  a_empty_without_fail: assert property (p_empty_without_fail);
`endif

endmodule
