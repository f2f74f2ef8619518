// Transaction-level reference model of the memory BIST
package lb_mbist_model_pkg;
  import lb_mbist_pkg::*;
  import lb_mbist_fault_pkg::*;

  localparam int unsigned NO_SPARE_ROW = 32'hFFFF_FFFF;

  typedef logic [MAX_DATA_W-1:0] data_t;

  typedef struct packed {
    logic            pause;
    logic [1:0]      order;
    logic [2:0]      count;
    logic [5:0]      write;
    logic [5:0]      invert;
    logic [23:0]     cycles;
  } element_t;

  // One failing read of the raw pass, as the analysis sees it
  typedef struct {
    int unsigned row;
    word_t       fail;
  } fail_word_t;

  // One operation at the pins of a RAM wrapper
  typedef struct {
    longint unsigned cycle;
    bit              spare;
    bit              write;
    int unsigned     addr;
    word_t           wdata;
  } pin_op_t;

  typedef struct {
    int unsigned     mem;
    int unsigned     pass;
    int unsigned     bg;
    int unsigned     element;
    int unsigned     op;
    int unsigned     addr;
    word_t           fail;
    longint unsigned slot;
  } entry_t;

  typedef struct {
    bit            failed;
    int unsigned   spares;
    lb_mbist_rec_t rec;
  } analyzer_t;

  // Geometry
  function automatic int unsigned data_bits(lb_mbist_mem_t mem);
    return int'(mem.data_bits);
  endfunction

  function automatic int unsigned columns(lb_mbist_mem_t mem);
    return int'(mem.data_bits) + int'(mem.spare_ios);
  endfunction

  function automatic int unsigned row_words(lb_mbist_mem_t mem);
    return 1 << mem.col_bits;
  endfunction

  function automatic int unsigned rows(lb_mbist_mem_t mem);
    return 1 << (int'(mem.addr_bits) - int'(mem.col_bits));
  endfunction

  function automatic int unsigned words(lb_mbist_mem_t mem);
    return 1 << mem.addr_bits;
  endfunction

  function automatic int unsigned spare_words(lb_mbist_mem_t mem);
    return int'(mem.spare_rows) << mem.col_bits;
  endfunction

  function automatic word_t low_mask(int unsigned width);
    return width >= MAX_MACRO_W ? '1 : (word_t'(1) << width) - 1;
  endfunction

  // Program
  function automatic element_t decode(logic [31:0] value);
    element_t element;
    element.pause = value[31];
    element.order = value[1:0];
    element.count = value[4:2];
    for (int k = 0; k < MAX_OPS; k++) begin
      element.write[k] = value[5+2*k];
      element.invert[k] = value[6+2*k];
    end
    element.cycles = value[23:0];
    return element;
  endfunction

  function automatic logic [31:0] march(lb_mbist_order_e order, string ops);
    logic [31:0] value;
    int unsigned count;
    value = '0;
    value[1:0] = order;
    count = 0;
    for (int i = 0; i + 1 < ops.len(); i += 2) begin
      value[5+2*count] = ops[i] == "w";
      value[6+2*count] = ops[i+1] == "1";
      count++;
    end
    value[4:2] = 3'(count);
    return value;
  endfunction

  function automatic logic [31:0] pause(int unsigned cycles);
    return {1'b1, 7'b0, 24'(cycles)};
  endfunction

  function automatic logic [31:0] prog_register(lb_mbist_prog_t prog);
    return {8'b0, prog.memories, 3'b0, prog.row_fast, prog.backgrounds, 3'b0, prog.elements};
  endfunction

  function automatic lb_mbist_err_e check_program(lb_mbist_cfg_t cfg, lb_mbist_prog_t prog);
    bit [7:0] errors;
    errors = '0;
    if (prog.elements == 0 || int'(prog.elements) > MAX_ELEMENTS) return ERR_ELEMENTS;
    for (int e = 0; e < int'(prog.elements); e++) begin
      element_t element;
      element = decode(prog.element[e]);
      if (element.pause) begin
        if (element.cycles == 0) errors[3'(ERR_PAUSE)] = 1'b1;
      end else begin
        if (element.count == 0) errors[3'(ERR_NO_OP)] = 1'b1;
        if (int'(element.count) > MAX_OPS) errors[3'(ERR_OP_COUNT)] = 1'b1;
        if (element.order == 2'd3) errors[3'(ERR_ORDER)] = 1'b1;
      end
    end
    if (prog.backgrounds == 0) errors[3'(ERR_BACKGROUND)] = 1'b1;
    if (prog.memories == 0 || (32'(prog.memories) >> cfg.num_mems) != 0) errors[3'(ERR_MEMORY)] = 1'b1;
    for (int code = 1; code < 8; code++) if (errors[code]) return lb_mbist_err_e'(code);
    return ERR_NONE;
  endfunction

  function automatic int unsigned num_backgrounds(lb_mbist_prog_t prog);
    return $countones(prog.backgrounds);
  endfunction

  // P(n) of the run-length formula
  function automatic longint unsigned pass_length(lb_mbist_prog_t prog, int unsigned n);
    longint unsigned per_background;
    per_background = 0;
    for (int e = 0; e < int'(prog.elements); e++) begin
      element_t element;
      element = decode(prog.element[e]);
      per_background += element.pause ? longint'(element.cycles) : longint'(element.count) * n;
    end
    return num_backgrounds(prog) * per_background;
  endfunction

  // T of the run-length formula, with V taken from verify
  function automatic longint unsigned run_length(lb_mbist_cfg_t cfg, lb_mbist_prog_t prog,
                                                 bit [MAX_MEMS-1:0] verify);
    longint unsigned total;
    total = longint'(T_START + T_END);
    for (int m = 0; m < int'(cfg.num_mems); m++) begin
      if (!prog.memories[m]) continue;
      total += T_TAKE + pass_length(prog, words(cfg.mem[m])) + T_ANALYSIS + T_GIVE;
      if (cfg.mem[m].spare_rows > 0) total += pass_length(prog, spare_words(cfg.mem[m])) + T_PASS;
      if (verify[m]) total += pass_length(prog, words(cfg.mem[m])) + T_PASS;
    end
    return total;
  endfunction

  // Background bit j of the word at row and column
  function automatic bit background_bit(int unsigned bg, int unsigned row, int unsigned column,
                                        int unsigned j);
    case (bg)
      int'(BG_CHECKER): return row[0] ^ column[0] ^ j[0];
      int'(BG_ROW_STRIPE): return row[0];
      int'(BG_COL_STRIPE): return column[0] ^ j[0];
      default: return 1'b0;
    endcase
  endfunction

  function automatic word_t background(int unsigned bg, int unsigned row, int unsigned column,
                                       int unsigned width, bit invert);
    word_t value;
    value = '0;
    for (int j = 0; j < int'(width); j++) value[j] = background_bit(bg, row, column, j) ^ invert;
    return value;
  endfunction

  // Words of a pass in up order. Column-fast walks the word address, row-fast the row first.
  function automatic void up_order(int unsigned num_rows, int unsigned num_columns, bit row_fast,
                                   ref int unsigned order_row[$], ref int unsigned order_column[$]);
    order_row.delete();
    order_column.delete();
    if (row_fast) begin
      for (int unsigned c = 0; c < num_columns; c++) begin
        for (int unsigned r = 0; r < num_rows; r++) begin
          order_row.push_back(r);
          order_column.push_back(c);
        end
      end
    end else begin
      for (int unsigned r = 0; r < num_rows; r++) begin
        for (int unsigned c = 0; c < num_columns; c++) begin
          order_row.push_back(r);
          order_column.push_back(c);
        end
      end
    end
  endfunction

  // Repair record as the collar applies it
  function automatic bit io_named(lb_mbist_rec_t rec, lb_mbist_mem_t mem, int unsigned column);
    for (int k = 0; k < int'(mem.spare_ios); k++) begin
      if (rec.io_valid[k] && int'(rec.io_col[k]) == column) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned spare_row_of(lb_mbist_rec_t rec, lb_mbist_mem_t mem,
                                               int unsigned row);
    for (int k = 0; k < int'(mem.spare_rows); k++) begin
      if (rec.row_valid[k] && int'(rec.row[k]) == row) return k;
    end
    return NO_SPARE_ROW;
  endfunction

  function automatic word_t place(lb_mbist_rec_t rec, lb_mbist_mem_t mem, data_t data);
    word_t value;
    int unsigned d;
    value = '0;
    d = 0;
    for (int p = 0; p < int'(columns(mem)); p++) begin
      if (io_named(rec, mem, p)) continue;
      if (d < data_bits(mem)) value[p] = data[d];
      d++;
    end
    return value;
  endfunction

  function automatic data_t extract(lb_mbist_rec_t rec, lb_mbist_mem_t mem, word_t value);
    data_t data;
    int unsigned d;
    data = '0;
    d = 0;
    for (int p = 0; p < int'(columns(mem)); p++) begin
      if (io_named(rec, mem, p)) continue;
      if (d < data_bits(mem)) data[d] = value[p];
      d++;
    end
    return data;
  endfunction

  // Wrapper and wrapper address of a word address with the record applied
  function automatic void locate(lb_mbist_rec_t rec, lb_mbist_mem_t mem, int unsigned addr,
                                 output bit spare, output int unsigned ram_addr);
    int unsigned row;
    int unsigned column;
    int unsigned spare_row;
    addr = addr & (words(mem) - 1);
    row = addr >> mem.col_bits;
    column = addr & (row_words(mem) - 1);
    spare_row = spare_row_of(rec, mem, row);
    spare = spare_row != NO_SPARE_ROW;
    ram_addr = spare ? spare_row * row_words(mem) + column : addr;
  endfunction

  // Sub-analyzer orders in lexicographic order, an IO step (0) before a row step (1).
  // Step 0 is the most significant of the n bits.
  function automatic void allocation_orders(int unsigned spare_rows, int unsigned spare_ios,
                                            ref logic [7:0] orders[$]);
    int unsigned n;
    n = spare_rows + spare_ios;
    orders.delete();
    for (int unsigned v = 0; v < (1 << n); v++) begin
      if ($countones(v) == spare_rows) orders.push_back(8'(v));
    end
  endfunction

  function automatic analyzer_t sub_analyze(lb_mbist_mem_t mem, logic [3:0] bad_rows,
                                            input fail_word_t fails[$], logic [7:0] order);
    analyzer_t analyzer;
    word_t named;
    int unsigned n;
    int unsigned step;
    int unsigned ios;
    n = int'(mem.spare_rows) + int'(mem.spare_ios);
    analyzer.failed = 1'b0;
    analyzer.spares = 0;
    analyzer.rec = '0;
    named = '0;
    step = 0;
    ios = 0;
    foreach (fails[i]) begin
      word_t remaining;
      if (spare_row_of(analyzer.rec, mem, fails[i].row) != NO_SPARE_ROW) continue;
      remaining = fails[i].fail & ~named;
      if (remaining == 0) continue;
      forever begin
        if (step == n) begin
          analyzer.failed = 1'b1;
          break;
        end
        if (order[n-1-step]) begin
          int unsigned spare_row;
          step++;
          spare_row = NO_SPARE_ROW;
          for (int k = int'(mem.spare_rows) - 1; k >= 0; k--) begin
            if (!bad_rows[k] && !analyzer.rec.row_valid[k]) spare_row = k;
          end
          if (spare_row == NO_SPARE_ROW) begin
            analyzer.failed = 1'b1;
            break;
          end
          analyzer.rec.row_valid[spare_row] = 1'b1;
          analyzer.rec.row[spare_row] = ROW_W'(fails[i].row);
          analyzer.spares++;
          break;
        end else begin
          int unsigned column;
          step++;
          column = 0;
          while (!remaining[column]) column++;
          analyzer.rec.io_valid[ios] = 1'b1;
          analyzer.rec.io_col[ios] = COL_W'(column);
          ios++;
          analyzer.spares++;
          named[column] = 1'b1;
          remaining[column] = 1'b0;
          if (remaining == 0) break;
        end
      end
      if (analyzer.failed) break;
    end
    return analyzer;
  endfunction

  // The analysis after the raw pass: the successful order with the fewest spares
  function automatic bit analyze(lb_mbist_mem_t mem, logic [3:0] bad_rows,
                                 input fail_word_t fails[$], output lb_mbist_rec_t rec,
                                 output int unsigned spares, output int unsigned order_index);
    logic [7:0] orders[$];
    bit found;
    found = 1'b0;
    rec = '0;
    spares = 0;
    order_index = 0;
    allocation_orders(int'(mem.spare_rows), int'(mem.spare_ios), orders);
    foreach (orders[i]) begin
      analyzer_t analyzer;
      analyzer = sub_analyze(mem, bad_rows, fails, orders[i]);
      if (!analyzer.failed && (!found || analyzer.spares < spares)) begin
        found = 1'b1;
        rec = analyzer.rec;
        spares = analyzer.spares;
        order_index = i;
      end
    end
    return found;
  endfunction

  // Independent check of the analysis: every failing cell must lie in a replaced row or a
  // named column. The search branches on the first uncovered cell, which any repair covers
  // by its row or by its column, so it visits every minimal choice of good spare rows and
  // spare IO columns.
  function automatic bit exhaustive_repair(lb_mbist_mem_t mem, logic [3:0] bad_rows,
                                           input fail_word_t fails[$],
                                           output int unsigned fewest);
    bit cell_seen[longint unsigned];
    int unsigned cell_row[$];
    int unsigned cell_column[$];
    int unsigned good_rows;
    int unsigned depth;
    bit found;
    for (int k = 0; k < int'(mem.spare_rows); k++) if (!bad_rows[k]) good_rows++;
    foreach (fails[i]) begin
      for (int j = 0; j < int'(columns(mem)); j++) begin
        longint unsigned cell_key;
        if (!fails[i].fail[j]) continue;
        cell_key = longint'(fails[i].row) * 128 + j;
        if (cell_seen.exists(cell_key)) continue;
        cell_seen[cell_key] = 1'b1;
        cell_row.push_back(fails[i].row);
        cell_column.push_back(j);
      end
    end
    depth = good_rows + int'(mem.spare_ios);
    found = 1'b0;
    fewest = 0;
    for (int unsigned choice = 0; choice < (1 << depth); choice++) begin
      bit row_taken[int unsigned];
      word_t named;
      int unsigned used_rows;
      int unsigned used_ios;
      bit ok;
      named = '0;
      used_rows = 0;
      used_ios = 0;
      ok = 1'b1;
      for (int unsigned step = 0; ; step++) begin
        int first;
        first = -1;
        foreach (cell_row[i]) begin
          if (!row_taken.exists(cell_row[i]) && !named[cell_column[i]]) begin
            first = i;
            break;
          end
        end
        if (first < 0) break;
        if (step == depth) begin
          ok = 1'b0;
          break;
        end
        if (!choice[step]) begin
          if (used_rows == good_rows) begin
            ok = 1'b0;
            break;
          end
          row_taken[cell_row[first]] = 1'b1;
          used_rows++;
        end else begin
          if (used_ios == int'(mem.spare_ios)) begin
            ok = 1'b0;
            break;
          end
          named[cell_column[first]] = 1'b1;
          used_ios++;
        end
      end
      if (ok && (!found || used_rows + used_ios < fewest)) begin
        found = 1'b1;
        fewest = used_rows + used_ios;
      end
    end
    return found;
  endfunction

  // Does a record cover every failing cell of the raw pass?
  function automatic bit record_covers(lb_mbist_rec_t rec, lb_mbist_mem_t mem,
                                       input fail_word_t fails[$]);
    foreach (fails[i]) begin
      if (spare_row_of(rec, mem, fails[i].row) != NO_SPARE_ROW) continue;
      for (int j = 0; j < int'(columns(mem)); j++) begin
        if (fails[i].fail[j] && !io_named(rec, mem, j)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Register views of a record, with entries beyond the memory's spares read as zero
  function automatic lb_mbist_rec_t visible(lb_mbist_rec_t rec, lb_mbist_mem_t mem);
    lb_mbist_rec_t shown;
    shown = '0;
    for (int k = 0; k < int'(mem.spare_rows); k++) begin
      shown.row_valid[k] = rec.row_valid[k];
      shown.row[k] = rec.row[k];
    end
    for (int k = 0; k < int'(mem.spare_ios); k++) begin
      shown.io_valid[k] = rec.io_valid[k];
      shown.io_col[k] = rec.io_col[k];
    end
    return shown;
  endfunction

  function automatic logic [31:0] rec_valid_register(lb_mbist_rec_t rec);
    return {20'b0, rec.io_valid, 4'b0, rec.row_valid};
  endfunction

  function automatic logic [31:0] rec_io_register(lb_mbist_rec_t rec);
    return {1'b0, rec.io_col[3], 1'b0, rec.io_col[2], 1'b0, rec.io_col[1], 1'b0, rec.io_col[0]};
  endfunction

  function automatic string rec_text(lb_mbist_rec_t rec);
    string text;
    text = "rows {";
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      text = {text, rec.row_valid[k] ? $sformatf(" %0d:%0d", k, rec.row[k]) : ""};
    end
    text = {text, " } ios {"};
    for (int k = 0; k < MAX_SPARE_IOS; k++) begin
      text = {text, rec.io_valid[k] ? $sformatf(" %0d", rec.io_col[k]) : ""};
    end
    return {text, " }"};
  endfunction

  // One run, predicted memory by memory as the testbench reaches each TAKE slot
  class lb_mbist_run_model;
    lb_mbist_cfg_t   cfg;
    lb_mbist_prog_t  prog;
    element_t        elements[MAX_ELEMENTS];
    longint unsigned start;
    bit              abort_set;
    longint unsigned abort_cycle;
    longint unsigned slot;
    bit              stopped;
    bit              aborted;
    bit              ended;
    longint unsigned finish;
    int              last_mem;

    // TAKE slot that an abort cancelled, and its memory (-1 for none)
    int              cancelled_mem;
    longint unsigned cancelled_take;

    longint unsigned take[MAX_MEMS];
    longint unsigned give[MAX_MEMS];
    longint unsigned first_op[MAX_MEMS];
    longint unsigned record_slot[MAX_MEMS];
    bit              taken[MAX_MEMS];
    bit              given[MAX_MEMS];
    lb_mbist_result_e result[MAX_MEMS];
    bit              verify[MAX_MEMS];
    bit              record_written[MAX_MEMS];
    lb_mbist_rec_t   record[MAX_MEMS];
    bit              found[MAX_MEMS];
    int unsigned     spares[MAX_MEMS];
    int unsigned     order_index[MAX_MEMS];
    logic [3:0]      spare_fail[MAX_MEMS];
    bit              fail_spare[MAX_MEMS];
    bit              fail_raw[MAX_MEMS];
    bit              fail_verify[MAX_MEMS];
    fail_word_t      raw_fails[MAX_MEMS][$];
    pin_op_t         ops[MAX_MEMS][$];
    entry_t          log[$];
    int unsigned     overflow;
    longint unsigned failing_reads;

    function new(lb_mbist_cfg_t cfg);
      this.cfg = cfg;
    endfunction

    // A start in cycle s. An abort write in cycle a (0 for none) stops the run when busy is
    // high in cycles a and a + 1.
    function void begin_run(lb_mbist_prog_t prog, longint unsigned start,
                            longint unsigned abort_cycle);
      this.prog = prog;
      this.start = start;
      this.abort_cycle = abort_cycle;
      abort_set = abort_cycle > start;
      foreach (elements[e]) elements[e] = decode(prog.element[e]);
      slot = start + 1 + T_START;
      stopped = 1'b0;
      aborted = 1'b0;
      ended = 1'b0;
      finish = 0;
      last_mem = -1;
      cancelled_mem = -1;
      cancelled_take = 0;
      for (int m = 0; m < MAX_MEMS; m++) begin
        take[m] = 0;
        give[m] = 0;
        first_op[m] = 0;
        record_slot[m] = 0;
        taken[m] = 1'b0;
        given[m] = 1'b0;
        result[m] = RESULT_NONE;
        verify[m] = 1'b0;
        record_written[m] = 1'b0;
        record[m] = '0;
        found[m] = 1'b0;
        spares[m] = 0;
        order_index[m] = 0;
        spare_fail[m] = '0;
        fail_spare[m] = 1'b0;
        fail_raw[m] = 1'b0;
        fail_verify[m] = 1'b0;
        raw_fails[m].delete();
        ops[m].delete();
      end
      log.delete();
      overflow = 0;
      failing_reads = 0;
    endfunction

    function bit cut(longint unsigned at);
      if (abort_set && at > abort_cycle) stopped = 1'b1;
      return stopped;
    endfunction

    // Next selected memory and its TAKE slot, -1 when the run has no more
    function int next_memory();
      if (stopped) return -1;
      for (int m = last_mem + 1; m < int'(cfg.num_mems); m++) begin
        if (!prog.memories[m]) continue;
        if (cut(slot)) begin
          cancelled_mem = m;
          cancelled_take = slot;
          return -1;
        end
        return m;
      end
      return -1;
    endfunction

    function void fail_read(int unsigned m, lb_mbist_pass_e pass, int unsigned bg, int unsigned e,
                            int unsigned k, int unsigned row, int unsigned addr, word_t fail);
      failing_reads++;
      case (pass)
        PASS_SPARE: begin
          fail_spare[m] = 1'b1;
          spare_fail[m][row] = 1'b1;
        end
        PASS_RAW: begin
          fail_raw[m] = 1'b1;
          raw_fails[m].push_back('{row: row, fail: fail});
        end
        default: fail_verify[m] = 1'b1;
      endcase
      if (log.size() < LOG_DEPTH) begin
        log.push_back('{mem: m, pass: pass, bg: bg, element: e, op: k, addr: addr, fail: fail,
                        slot: slot});
      end else if (overflow < 65535) begin
        overflow++;
      end
    endfunction

    // Every operation of one pass, applied to the mirror arrays in slot order
    function bit run_pass(int unsigned m, lb_mbist_pass_e pass, lb_mbist_fault_mem macro,
                          lb_mbist_fault_mem spare);
      lb_mbist_mem_t mem;
      int unsigned order_row[$];
      int unsigned order_column[$];
      int unsigned n;
      int unsigned width;
      mem = cfg.mem[m];
      up_order(pass == PASS_SPARE ? int'(mem.spare_rows) : rows(mem), row_words(mem), prog.row_fast,
               order_row, order_column);
      n = order_row.size();
      width = pass == PASS_VERIFY ? data_bits(mem) : columns(mem);
      for (int bg = 0; bg < NUM_BACKGROUNDS; bg++) begin
        if (!prog.backgrounds[bg]) continue;
        for (int e = 0; e < int'(prog.elements); e++) begin
          element_t element;
          element = elements[e];
          if (element.pause) begin
            slot += element.cycles;
            continue;
          end
          for (int unsigned i = 0; i < n; i++) begin
            int unsigned w;
            int unsigned row;
            int unsigned column;
            int unsigned addr;
            w = element.order == ORDER_DOWN ? n - 1 - i : i;
            row = order_row[w];
            column = order_column[w];
            addr = row * row_words(mem) + column;
            for (int k = 0; k < int'(element.count); k++) begin
              pin_op_t op;
              word_t expected;
              lb_mbist_fault_mem array;
              if (cut(slot)) return 1'b0;
              expected = background(bg, row, column, width, element.invert[k]);
              op.cycle = slot + 2;
              op.write = element.write[k];
              if (pass == PASS_VERIFY) begin
                locate(record[m], mem, addr, op.spare, op.addr);
                op.wdata = place(record[m], mem, data_t'(expected));
              end else begin
                op.spare = pass == PASS_SPARE;
                op.addr = addr;
                op.wdata = expected;
              end
              if (first_op[m] == 0) first_op[m] = op.cycle;
              array = op.spare ? spare : macro;
              if (op.write) begin
                array.write(op.addr, op.wdata, op.cycle);
              end else begin
                word_t got;
                word_t fail;
                got = array.read(op.addr, op.cycle);
                if (pass == PASS_VERIFY) got = word_t'(extract(record[m], mem, got));
                fail = (got ^ expected) & low_mask(width);
                if (fail != 0) fail_read(m, pass, bg, e, k, row, addr, fail);
                op.wdata = '0;
              end
              ops[m].push_back(op);
              slot++;
            end
          end
        end
      end
      return 1'b1;
    endfunction

    // Memory m from its TAKE slot to the end of its GIVE, on copies of its arrays taken
    // before the first operation can reach them
    function void run_memory(int unsigned m, lb_mbist_fault_mem macro, lb_mbist_fault_mem spare);
      lb_mbist_mem_t mem;
      longint unsigned analysis;
      mem = cfg.mem[m];
      last_mem = m;
      if (cut(slot)) return;
      take[m] = slot;
      taken[m] = 1'b1;
      slot += T_TAKE;

      if (mem.spare_rows > 0) begin
        if (!run_pass(m, PASS_SPARE, macro, spare)) return;
        slot += T_PASS;
      end
      if (!run_pass(m, PASS_RAW, macro, spare)) return;

      // Analysis
      analysis = slot;
      if (fail_raw[m]) begin
        found[m] = analyze(mem, spare_fail[m], raw_fails[m], record[m], spares[m], order_index[m]);
      end
      if (cut(analysis + REC_SLOT)) begin
        record[m] = '0;
        return;
      end
      record_written[m] = 1'b1;
      record_slot[m] = analysis + REC_SLOT;
      verify[m] = fail_raw[m] && found[m];
      if (!verify[m]) begin
        if (cut(analysis + T_ANALYSIS - 1)) return;
        result[m] = fail_raw[m] ? RESULT_UNREPAIRABLE : RESULT_PASS;
      end
      slot += T_ANALYSIS;

      if (verify[m]) begin
        if (!run_pass(m, PASS_VERIFY, macro, spare)) return;
        slot += T_PASS;
        if (cut(slot - 1)) return;
        result[m] = fail_verify[m] ? RESULT_UNREPAIRABLE : RESULT_REPAIRED;
      end
      give[m] = slot;
      given[m] = 1'b1;
      slot += T_GIVE;
    endfunction

    // After the last memory: the cycle in which busy falls
    function void end_run();
      longint unsigned length;
      length = slot + T_END - (start + 1);
      if (stopped || (abort_set && abort_cycle + 1 <= start + length)) begin
        aborted = 1'b1;
        finish = abort_cycle + T_ABORT + 1;
      end else begin
        finish = start + length + 1;
      end
      ended = 1'b1;
    endfunction

    function longint unsigned length();
      return finish - start - 1;
    endfunction

    function bit [MAX_MEMS-1:0] verify_mask();
      bit [MAX_MEMS-1:0] mask;
      for (int m = 0; m < MAX_MEMS; m++) mask[m] = verify[m];
      return mask;
    endfunction

    function bit passed();
      if (aborted) return 1'b0;
      for (int m = 0; m < int'(cfg.num_mems); m++) begin
        if (prog.memories[m] && result[m] != RESULT_PASS && result[m] != RESULT_REPAIRED) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Register values at the end of the run
    function logic [31:0] result_register();
      logic [31:0] value;
      value = '0;
      for (int m = 0; m < MAX_MEMS; m++) value[2*m+:2] = result[m];
      return value;
    endfunction

    function logic [31:0] spare_fail_register();
      logic [31:0] value;
      value = '0;
      for (int m = 0; m < MAX_MEMS; m++) value[4*m+:4] = spare_fail[m];
      return value;
    endfunction

    function logic [31:0] fail_map_register();
      logic [31:0] value;
      value = '0;
      for (int m = 0; m < MAX_MEMS; m++) begin
        value[m] = fail_spare[m];
        value[8+m] = fail_raw[m];
        value[16+m] = fail_verify[m];
      end
      return value;
    endfunction

    function logic [31:0] status_register();
      return {27'b0, aborted, !aborted && !passed(), !aborted && passed(), 1'b1, 1'b0};
    endfunction

    function logic [31:0] log_count_register();
      return {16'(overflow), 12'b0, 4'(log.size())};
    endfunction

    function logic [31:0] log_tag_register(int unsigned i);
      entry_t entry;
      entry = log[i];
      return {13'b0, 3'(entry.op), 4'(entry.element), 2'b0, 2'(entry.bg), 2'b0, 2'(entry.pass), 1'b0,
              3'(entry.mem)};
    endfunction
  endclass

endpackage
