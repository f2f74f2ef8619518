// Records written over APB and committed in mid-traffic, with the entries the collar drops

class lb_mbist_record_restore extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Stage a record, commit it to memory m while its traffic runs, and read it back
  task restore(int unsigned m, lb_mbist_rec_t rec, string label);
    int unsigned extra[$];
    $display("restore %s on memory %0d: %s", label, m, rec_text(rec));
    apb_write(ADDR_REC_VALID, rec_valid_register(rec));
    apb_write(ADDR_REC_ROW01, {rec.row[1], rec.row[0]});
    apb_write(ADDR_REC_ROW23, {rec.row[3], rec.row[2]});
    apb_write(ADDR_REC_IO, rec_io_register(rec));
    apb_write(ADDR_REC_SEL, m);
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (rec.row[k] < rows(cfg.mem[m])) begin
        for (int c = 0; c < int'(row_words(cfg.mem[m])); c++) extra.push_back(rec.row[k] * row_words(cfg.mem[m]) + c);
      end
    end
    address_pool(m, 16, extra);
    traffic_rate[m] = 100;
    wait_cycles(20);
    apb_write(ADDR_REC_COMMIT, 32'h1);
    fn.set_record(m, visible(rec, cfg.mem[m]), access_cycle + 2);
    wait_cycles(400);
    traffic_rate[m] = 0;
    wait_cycles(FN_READ_LAT + 3);
    check_records();
  endtask

  task body();
    lb_mbist_rec_t rec;
    watchdog_limit = 100_000;
    power_on(5);
    for (int m = 0; m < int'(num_mems); m++) address_pool(m, 16);
    traffic(200);

    // Two spare rows and two IOs on memory 1
    rec = '0;
    rec.row_valid = 4'b0011;
    rec.row[0] = 16'd5;
    rec.row[1] = 16'd40;
    rec.io_valid = 4'b0011;
    rec.io_col[0] = 7'd3;
    rec.io_col[1] = 7'd17;
    restore(1, rec, "rows 5 and 40, columns 3 and 17");

    // Two entries of one row use the lower one, a column above C names nothing, entries past
    // the spares are dropped, and a row entry with bits above the row bits never matches
    rec = '0;
    rec.row_valid = 4'b1111;
    rec.row[0] = 16'd7;
    rec.row[1] = 16'd7;
    rec.row[2] = 16'd9;
    rec.row[3] = 16'd11;
    rec.io_valid = 4'b1111;
    rec.io_col[0] = 7'd40;
    rec.io_col[1] = 7'd2;
    rec.io_col[2] = 7'd4;
    rec.io_col[3] = 7'd6;
    restore(1, rec, "one row twice, column 40, entries past the spares");
    rec = '0;
    rec.row_valid = 4'b0001;
    rec.row[0] = 16'h0045;
    restore(1, rec, "row entry with bits above the row bits");

    // A column named by both IO entries is skipped once, and the top spare column carries no
    // data bit
    rec = '0;
    rec.io_valid = 4'b0011;
    rec.io_col[0] = 7'd5;
    rec.io_col[1] = 7'd5;
    restore(1, rec, "column 5 named twice");

    // Memory 0 has no spare IO and memory 2 no spare at all
    rec = '0;
    rec.row_valid = 4'b0011;
    rec.row[0] = 16'd100;
    rec.row[1] = 16'd200;
    rec.io_valid = 4'b0001;
    rec.io_col[0] = 7'd1;
    restore(0, rec, "rows 100 and 200");
    rec.row_valid = 4'b0001;
    rec.row[0] = 16'd3;
    restore(2, rec, "entries on a memory without spares");

    // A run writes the whole record, empty without a fail
    run_checked(march_c(8'h03), "run after the restores");
    traffic(400);
  endtask
endclass
