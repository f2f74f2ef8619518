// One lb_mbist_bira with its own fail stream, reference analysis and checks
module lb_tb_bira_agent
  import lb_mbist_pkg::*;
  import lb_tb_bira_model_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG      = LB_MBIST_CFG_DEFAULT,
    parameter int unsigned   SEED     = 1,
    parameter int unsigned   ANALYSES = 200
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned WIDTH = width(CFG);

  logic             rst_n;
  logic             bira_clear;
  logic [MEM_W-1:0] bira_mem;
  logic             fail_valid;
  lb_mbist_tag_t    fail_tag;
  logic [WIDTH-1:0] fail_vector;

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
      .bira_mem       (bira_mem),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .fail_vector    (fail_vector),
      .bira_fail_seen (bira_fail_seen),
      .bira_repairable(bira_repairable),
      .bira_rec       (bira_rec),
      .bira_bad_rows  (bira_bad_rows)
  );

  // Geometry of the memory under analysis
  int unsigned addr_bits;
  int unsigned col_bits;
  int unsigned data_bits;
  int unsigned spare_rows;
  int unsigned spare_ios;
  int unsigned columns;

  lb_tb_bira_model model;

  // Coverage of the stimulus
  int analyses_done;
  int repairable_count;
  int unrepairable_count;
  int beyond_count;
  int bad_row_count;
  int spare_column_count;
  int reset_count;
  int order_seen[int];

  // Result checks, armed from the cycle the result must be final
  logic settled;
  logic raw_failed;
  logic result_repairable;

  function automatic vector_t random_vector(int unsigned width);
    vector_t value;
    value = {$urandom(), $urandom(), $urandom()};
    value &= (vector_t'(1) << width) - 1;
    if (value == '0) value[$urandom_range(width - 1)] = 1'b1;
    return value;
  endfunction

  // fail_valid falls only when the stimulus goes idle, so it is never given 0 and
  // 1 in the same time step: Verilator 5.052 lets the earlier of two such
  // non-blocking assignments win, which dropped every back-to-back fail.
  task automatic idle(int unsigned cycles);
    if (cycles > 0) fail_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send(lb_mbist_pass_e pass, int unsigned addr, vector_t vector);
    fail_valid     <= 1'b1;
    fail_tag       <= lb_mbist_tag_t'({$urandom(), $urandom()});
    fail_tag.mem   <= bira_mem;
    fail_tag.pass  <= pass;
    fail_tag.addr  <= ADDR_W'(addr);
    fail_vector    <= WIDTH'(vector);
    @(posedge clk);
    if ($urandom_range(9) < 3) idle($urandom_range(3));
  endtask

  // Spare pass: every spare word read twice, with reads of bad rows failing now and then
  task automatic spare_pass();
    int unsigned words = spare_rows << col_bits;
    for (int unsigned k = 0; k < spare_rows; k++) begin
      model.bad[k] = ($urandom_range(3) == 0);
    end
    for (int unsigned read = 0; read < 2; read++) begin
      for (int unsigned word = 0; word < words; word++) begin
        int unsigned row = word >> col_bits;
        bit must = (read == 1) && (word == ((row + 1) << col_bits) - 1);
        if (model.bad[row] && (must || $urandom_range(2) == 0)) begin
          send(PASS_SPARE, word, random_vector(columns));
        end
      end
    end
  endtask

  // Raw pass: a fault map of faulty rows, columns and cells, read in up and
  // down order over a few elements
  task automatic raw_pass();
    int unsigned rows = 1 << (addr_bits - col_bits);
    int unsigned words = 1 << addr_bits;
    vector_t     map[int unsigned];
    int unsigned row_faults;
    int unsigned column_faults;
    int unsigned cell_faults;
    int unsigned reads;
    int unsigned addresses[$];

    row_faults    = $urandom_range(spare_rows + 1);
    column_faults = $urandom_range(spare_ios + 1);
    cell_faults   = $urandom_range(3);
    if ($urandom_range(7) == 0) begin
      row_faults    = 0;
      column_faults = 0;
      cell_faults   = 0;
    end

    for (int unsigned f = 0; f < row_faults; f++) begin
      int unsigned row = $urandom_range(rows - 1);
      repeat (1 + $urandom_range(3)) begin
        int unsigned addr = (row << col_bits) + $urandom_range((1 << col_bits) - 1);
        map[addr] |= random_vector(columns);
      end
    end

    for (int unsigned f = 0; f < column_faults; f++) begin
      int unsigned column;
      if (spare_ios > 0 && $urandom_range(3) == 0) begin
        column = data_bits + $urandom_range(spare_ios - 1);
        spare_column_count++;
      end else begin
        column = $urandom_range(columns - 1);
      end
      repeat (1 + $urandom_range(5)) begin
        map[$urandom_range(words - 1)][column] = 1'b1;
      end
    end

    repeat (cell_faults) begin
      map[$urandom_range(words - 1)][$urandom_range(columns - 1)] = 1'b1;
    end

    foreach (map[addr]) addresses.push_back(addr);
    reads = 1 + $urandom_range(2);
    for (int unsigned element = 0; element < reads; element++) begin
      int unsigned order[$] = addresses;
      if (element == 1) order.reverse();
      if (element == 2) order.shuffle();
      foreach (order[i]) begin
        vector_t vector = map[order[i]];
        if (element > 0 && $urandom_range(3) == 0) begin
          vector_t part = vector & random_vector(columns);
          if (part != '0) vector = part;
        end
        model.fails.push_back('{row: ROW_W'(order[i] >> col_bits), vector: vector});
        send(PASS_RAW, order[i], vector);
      end
    end
  endtask

  // Expected result, from the model, checked against the design and the search
  task automatic check_result(string when);
    bit            found;
    logic [MAX_SPARE_ROWS-1:0] bad_expected;

    found        = model.search();
    bad_expected = model.bad & MAX_SPARE_ROWS'((1 << spare_rows) - 1);

    if (bira_bad_rows !== bad_expected) begin
      $display("ERROR %m %s: bad rows %b, expected %b", when, bira_bad_rows, bad_expected);
      errors++;
    end
    if (model.fails.size() != 0 && model.repairable != found) begin
      $display("ERROR %m %s: reference analysis says %0d, exhaustive search %0d",
               when, model.repairable, found);
      errors++;
    end
    if (model.fails.size() != 0 && bira_repairable !== found) begin
      $display("ERROR %m %s: repairable %b, a repair %s", when, bira_repairable,
               found ? "exists" : "does not exist");
      show_fails();
      errors++;
    end
    if (model.fails.size() == 0 && (bira_rec.row_valid != '0 || bira_rec.io_valid != '0)) begin
      $display("ERROR %m %s: record not empty without a raw fail", when);
      errors++;
    end
    if (model.fails.size() != 0 && model.repairable && bira_repairable) begin
      if (!model.covers(bira_rec)) begin
        $display("ERROR %m %s: record %s does not cover every failing cell", when,
                 show_record(bira_rec));
        show_fails();
        errors++;
      end
      if (!same_record(bira_rec, model.rec)) begin
        $display("ERROR %m %s: record %s, expected %s (order %0d)", when,
                 show_record(bira_rec), show_record(model.rec), model.order_chosen);
        show_fails();
        errors++;
      end
    end
  endtask

  function automatic string show_record(lb_mbist_rec_t record);
    string text = "rows {";
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (record.row_valid[k]) text = {text, $sformatf(" %0d:%0d", k, record.row[k])};
    end
    text = {text, " } ios {"};
    for (int k = 0; k < MAX_SPARE_IOS; k++) begin
      if (record.io_valid[k]) text = {text, $sformatf(" %0d:%0d", k, record.io_col[k])};
    end
    return {text, " }"};
  endfunction

  function automatic void show_fails();
    $display("  SR %0d SIO %0d C %0d words a row %0d, bad spare rows %b, %0d failing reads:",
             spare_rows, spare_ios, columns, 1 << col_bits, model.bad, model.fails.size());
    foreach (model.fails[i]) begin
      string bits = "";
      for (int j = int'(columns) - 1; j >= 0; j--) bits = {bits, model.fails[i].vector[j] ? "1" : "0"};
      $display("    row %0d columns %s", model.fails[i].row, bits);
    end
  endfunction

  // Valid bits and the entries that they mark
  function automatic bit same_record(lb_mbist_rec_t got, lb_mbist_rec_t expected);
    if (got.row_valid != expected.row_valid || got.io_valid != expected.io_valid) return 1'b0;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (expected.row_valid[k] && got.row[k] != expected.row[k]) return 1'b0;
    end
    for (int k = 0; k < MAX_SPARE_IOS; k++) begin
      if (expected.io_valid[k] && got.io_col[k] != expected.io_col[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Until the next TAKE after a reset, no spare row is marked bad and no raw fail is seen,
  // because only the spare and raw passes that follow a TAKE mark them
  task automatic check_reset(string when);
    model.clear();
    if (bira_bad_rows !== model.bad || bira_fail_seen !== 1'b0) begin
      $display("ERROR %m %s: bad rows %b, fail seen %b, expected %b and 0", when, bira_bad_rows,
               bira_fail_seen, model.bad);
      errors++;
    end
  endtask

  // Verify pass fails over the data bits change nothing
  task automatic verify_pass();
    repeat ($urandom_range(4)) begin
      send(PASS_VERIFY, $urandom_range((1 << addr_bits) - 1), random_vector(data_bits));
    end
  endtask

  task automatic analysis(int unsigned mem);
    addr_bits  = int'(CFG.mem[mem].addr_bits);
    col_bits   = int'(CFG.mem[mem].col_bits);
    data_bits  = int'(CFG.mem[mem].data_bits);
    spare_rows = int'(CFG.mem[mem].spare_rows);
    spare_ios  = int'(CFG.mem[mem].spare_ios);
    columns    = data_bits + spare_ios;
    model      = new(spare_rows, spare_ios);

    // TAKE
    bira_clear <= 1'b1;
    bira_mem   <= MEM_W'(mem);
    @(posedge clk);
    bira_clear <= 1'b0;
    idle(T_TAKE + READ_LAT + 1 + $urandom_range(3));

    if (spare_rows > 0) begin
      spare_pass();
      idle(T_PASS + READ_LAT + 1);
    end
    if (model.bad != '0) bad_row_count++;

    // A controller reset now and then, with the analysis started again after it
    if ($urandom_range(24) == 0) begin
      raw_pass();
      rst_n <= 1'b0;
      idle(1 + $urandom_range(2));
      rst_n <= 1'b1;
      idle(2);
      check_reset("after a reset in the raw pass");
      reset_count++;
      return;
    end

    raw_pass();
    model.analyse();

    // The result is final five cycles after the last fail
    idle(4);
    settled           <= 1'b1;
    raw_failed        <= (model.fails.size() != 0);
    result_repairable <= model.search();
    @(negedge clk);
    check_result("after the raw pass");
    idle($urandom_range(6));
    verify_pass();
    idle(6);
    @(negedge clk);
    check_result("after the verify pass");
    settled <= 1'b0;
    @(posedge clk);

    analyses_done++;
    if (model.fails.size() != 0) begin
      if (model.repairable) begin
        repairable_count++;
        order_seen[model.order_chosen * 100 + int'(spare_rows) * 10 + int'(spare_ios)] = 1;
      end else begin
        unrepairable_count++;
      end
    end
  endtask

  initial begin
    done              = 1'b0;
    errors            = 0;
    rst_n             = 1'b0;
    bira_clear        = 1'b0;
    bira_mem          = '0;
    fail_valid        = 1'b0;
    fail_tag          = '0;
    fail_vector       = '0;
    settled           = 1'b0;
    raw_failed        = 1'b0;
    result_repairable = 1'b0;
    void'($urandom(SEED));
    idle(3);
    rst_n <= 1'b1;
    idle(2);
    model = new(0, 0);
    check_reset("after the first reset");

    while (analyses_done < int'(ANALYSES)) begin
      analysis($urandom_range(int'(CFG.num_mems) - 1));
    end

    $display("%m: %0d analyses, %0d repairable, %0d unrepairable, %0d with bad spare rows, %0d spare IO column faults, %0d resets, %0d distinct chosen orders",
             analyses_done, repairable_count, unrepairable_count, bad_row_count,
             spare_column_count, reset_count, order_seen.num());
    done = 1'b1;
  end

  // Concurrent twins of the formal analysis properties, on every failing cell
  // that the testbench has sent
  logic covered_now;

  always @(negedge clk) begin
    covered_now <= settled && model.covers(bira_rec);
  end

  a_cover_every_cell: assert property (@(posedge clk) disable iff (!rst_n)
    settled && raw_failed && bira_repairable |-> covered_now);

  a_repair_when_one_exists: assert property (@(posedge clk) disable iff (!rst_n)
    settled && raw_failed |-> bira_repairable == result_repairable);

endmodule
