// Repair of random and directed fault maps on memories 0 and 1, and traffic through the repair
class lb_mbist_repair_random extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Random fault units: cells, cell pairs in one row, columns (spare columns included),
  // rows, spare-row flops and whole spare rows
  task random_faults(int unsigned m, int unsigned units);
    lb_mbist_mem_t mem;
    mem = cfg.mem[m];
    for (int u = 0; u < int'(units); u++) begin
      int unsigned row;
      int unsigned column;
      row = $urandom_range(0, rows(mem) - 1);
      column = $urandom_range(0, columns(mem) - 1);
      case ($urandom_range(0, 9))
        0, 1: inject(m, 1'b0, stuck(row * row_words(mem) + $urandom_range(0, row_words(mem) - 1), column,
                                    1'($urandom())));
        2: begin
          inject(m, 1'b0, stuck(row * row_words(mem), column, 1'b1));
          inject(m, 1'b0, stuck(row * row_words(mem) + row_words(mem) - 1,
                                $urandom_range(0, columns(mem) - 1), 1'b0));
        end
        3: inject(m, 1'b0, stuck_io(column, 1'($urandom())));
        4: begin
          if (mem.spare_ios > 0) inject(m, 1'b0, stuck_io(data_bits(mem) + $urandom_range(0, mem.spare_ios - 1),
                                                          1'($urandom())));
          else inject(m, 1'b0, stuck(row * row_words(mem), column, 1'($urandom())));
        end
        5, 6: inject(m, 1'b0, row_fault(row * row_words(mem), row_words(mem), 1'($urandom())));
        7, 8: inject(m, 1'b1, stuck($urandom_range(0, spare_words(mem) - 1), column, 1'($urandom())));
        default: begin
          int unsigned spare_row;
          spare_row = $urandom_range(0, mem.spare_rows - 1);
          inject(m, 1'b1, row_fault(spare_row * row_words(mem), row_words(mem), 1'($urandom())));
        end
      endcase
    end
  endtask

  // Functional traffic on memory m after a repair, half of it in the replaced rows
  task repaired_traffic(int unsigned m, int unsigned cycles);
    int unsigned extra[$];
    lb_mbist_mem_t mem;
    mem = cfg.mem[m];
    for (int k = 0; k < int'(mem.spare_rows); k++) begin
      if (!fn.record[m].row_valid[k]) continue;
      for (int c = 0; c < int'(row_words(mem)); c++) extra.push_back(fn.record[m].row[k] * row_words(mem) + c);
    end
    address_pool(m, 16 + extra.size(), extra);
    traffic_rate[m] = 70;
    wait_cycles(cycles);
    traffic_rate[m] = 0;
    wait_cycles(FN_READ_LAT + 3);
    traffic_pool[m].delete();
  endtask

  task repair_case(int unsigned m, string label, lb_mbist_result_e expected = RESULT_NONE);
    lb_mbist_prog_t prog;
    prog = m == 0 ? mats_plus(8'h01) : march_c(8'h02);
    run_checked(prog, label);
    if (expected != RESULT_NONE) begin
      lb_mbist_report::check(model.result[m] == expected, now(),
                             $sformatf("%s: model result %0d, expected %0d", label, model.result[m], expected));
    end
    if (model.result[m] == RESULT_REPAIRED || model.result[m] == RESULT_PASS) repaired_traffic(m, 400);
    clear_all_faults();
  endtask

  task body();
    lb_mbist_rec_t rec;
    data_t data;
    word_t placed;
    int unsigned iterations;
    watchdog_limit = 1_500_000;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 12;

    // The specification's placement example: memory 1 with columns 5 and 10 named
    rec = '0;
    rec.io_valid = 4'b0011;
    rec.io_col[0] = 7'd5;
    rec.io_col[1] = 7'd10;
    data = 64'h0000_0000_FFFF_FFFF;
    placed = place(rec, cfg.mem[1], data);
    lb_mbist_report::check(placed == 68'h3_FFFF_FBDF, 0, $sformatf("placement with columns 5 and 10 gives %h", placed));
    data = 64'h0000_0000_0000_0200;
    lb_mbist_report::check(place(rec, cfg.mem[1], data) == 68'h800, 0, "data bit 9 is not in column 11");
    lb_mbist_report::check(extract(rec, cfg.mem[1], place(rec, cfg.mem[1], 64'h1234_5678)) == 64'h1234_5678, 0,
                           "placement does not invert");

    power_on(5);
    clear_all_faults();

    // Design review MB2: two-IO repairs with adjacent and distant columns
    inject(1, 1'b0, stuck_io(5, 1'b0));
    inject(1, 1'b0, stuck_io(6, 1'b1));
    repair_case(1, "columns 5 and 6", RESULT_REPAIRED);
    inject(1, 1'b0, stuck_io(5, 1'b1));
    inject(1, 1'b0, stuck_io(10, 1'b0));
    repair_case(1, "columns 5 and 10", RESULT_REPAIRED);

    // Design review MB3: failing spare IO columns, used and unused, and failing spare rows
    inject(1, 1'b0, stuck_io(5, 1'b0));
    inject(1, 1'b0, stuck_io(32, 1'b1));
    repair_case(1, "column 5 and spare column 32", RESULT_REPAIRED);
    inject(1, 1'b0, stuck_io(33, 1'b0));
    repair_case(1, "spare column 33 alone", RESULT_REPAIRED);
    inject(1, 1'b0, stuck_io(7, 1'b1));
    inject(1, 1'b0, stuck_io(32, 1'b0));
    inject(1, 1'b0, stuck_io(33, 1'b1));
    repair_case(1, "column 7 and both spare columns", RESULT_UNREPAIRABLE);
    inject(1, 1'b1, stuck(2, 17, 1'b1));
    inject(1, 1'b0, row_fault(20 * 4, 4, 1'b0));
    repair_case(1, "spare row 0 failing, row 20", RESULT_REPAIRED);
    inject(1, 1'b1, stuck(1, 3, 1'b0));
    inject(1, 1'b1, stuck(6, 33, 1'b1));
    inject(1, 1'b0, row_fault(41 * 4, 4, 1'b1));
    repair_case(1, "both spare rows failing, row 41", RESULT_UNREPAIRABLE);
    inject(1, 1'b1, stuck(5, 0, 1'b0));
    inject(1, 1'b0, row_fault(3 * 4, 4, 1'b1));
    inject(1, 1'b0, row_fault(60 * 4, 4, 1'b0));
    repair_case(1, "spare row 1 failing, rows 3 and 60", RESULT_UNREPAIRABLE);

    // Design review MB1: a repair, then runs with a new fault in another row and without it
    inject(0, 1'b0, row_fault(100 * 8, 8, 1'b1));
    repair_case(0, "row 100", RESULT_REPAIRED);
    inject(0, 1'b0, row_fault(100 * 8, 8, 1'b1));
    inject(0, 1'b0, row_fault(200 * 8, 8, 1'b0));
    repair_case(0, "rows 100 and 200", RESULT_REPAIRED);
    inject(0, 1'b0, row_fault(100 * 8, 8, 1'b1));
    repair_case(0, "row 100 again", RESULT_REPAIRED);
    repair_case(0, "no fault", RESULT_PASS);

    // Random maps at and beyond the spare counts
    for (int i = 0; i < int'(iterations); i++) begin
      int unsigned m;
      m = i % 4 == 3 ? 0 : 1;
      random_faults(m, $urandom_range(1, cfg.mem[m].spare_rows + cfg.mem[m].spare_ios + 2));
      repair_case(m, $sformatf("random map %0d on memory %0d", i, m));
    end
  endtask
endclass
