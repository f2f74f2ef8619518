// Reference analysis and exhaustive repair search for the lb_mbist_bira testbench
package lb_tb_bira_model_pkg;
  import lb_mbist_pkg::*;

  typedef logic [MAX_MACRO_W-1:0] vector_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    vector_t          vector;
  } word_fail_t;

  class lb_tb_bira_model;
    int unsigned               spare_rows;
    int unsigned               spare_ios;
    logic [MAX_SPARE_ROWS-1:0] bad;
    word_fail_t                fails[$];

    bit                        repairable;
    lb_mbist_rec_t             rec;
    int unsigned               spares;
    int unsigned               order_chosen;

    function new(int unsigned spare_rows, int unsigned spare_ios);
      this.spare_rows = spare_rows;
      this.spare_ios  = spare_ios;
      bad             = '0;
    endfunction

    function void clear();
      bad = '0;
      fails.delete();
    endfunction

    function int unsigned good_rows();
      int unsigned count = 0;
      for (int k = 0; k < int'(spare_rows); k++) begin
        if (!bad[k]) count++;
      end
      return count;
    endfunction

    // One sub-analyzer. Step i of the order is bit (steps - 1 - i), 1 for a row step.
    function bit run_order(int unsigned order, output lb_mbist_rec_t order_rec,
                           output int unsigned used);
      int unsigned               steps;
      int unsigned               next_step;
      int unsigned               row_count;
      int unsigned               io_count;
      logic [ROW_W-1:0]          rows[MAX_SPARE_ROWS];
      logic [MAX_SPARE_ROWS-1:0] taken;
      vector_t                   named;

      steps     = spare_rows + spare_ios;
      next_step = 0;
      row_count = 0;
      io_count  = 0;
      taken     = '0;
      named     = '0;
      order_rec = '0;
      used      = 0;

      foreach (fails[i]) begin
        bit      row_hit;
        vector_t uncovered;

        row_hit = 1'b0;
        for (int k = 0; k < int'(row_count); k++) begin
          if (rows[k] == fails[i].row) row_hit = 1'b1;
        end
        uncovered = fails[i].vector & ~named;
        if (row_hit || uncovered == '0) continue;

        forever begin
          if (next_step == steps) return 1'b0;

          if (order[steps-1-next_step]) begin
            int spare = -1;
            next_step++;
            for (int k = 0; k < int'(spare_rows); k++) begin
              if (spare < 0 && !bad[k] && !taken[k]) spare = k;
            end
            if (spare < 0) return 1'b0;
            taken[spare]               = 1'b1;
            rows[row_count]            = fails[i].row;
            row_count++;
            order_rec.row_valid[spare] = 1'b1;
            order_rec.row[spare]       = fails[i].row;
            break;
          end

          next_step++;
          for (int j = 0; j < MAX_MACRO_W; j++) begin
            if (uncovered[j]) begin
              named[j]                    = 1'b1;
              uncovered[j]                = 1'b0;
              order_rec.io_valid[io_count] = 1'b1;
              order_rec.io_col[io_count]   = COL_W'(j);
              io_count++;
              break;
            end
          end
          if (uncovered == '0) break;
        end
      end

      used = row_count + io_count;
      return 1'b1;
    endfunction

    // Every order in turn, numbered in increasing value, which is the
    // lexicographic order with an IO step before a row step
    function void analyse();
      int unsigned   steps;
      int unsigned   number;
      lb_mbist_rec_t order_rec;
      int unsigned   used;

      steps        = spare_rows + spare_ios;
      number       = 0;
      repairable   = 1'b0;
      rec          = '0;
      spares       = 0;
      order_chosen = 0;
      if (fails.size() == 0) begin
        repairable = 1'b1;
        return;
      end

      for (int unsigned order = 0; order < (1 << steps); order++) begin
        if ($countones(order) != int'(spare_rows)) continue;
        if (run_order(order, order_rec, used) && (!repairable || used < spares)) begin
          repairable   = 1'b1;
          rec          = order_rec;
          spares       = used;
          order_chosen = number;
        end
        number++;
      end
    endfunction

    // Exhaustive search: some set of at most SIO failing columns leaves no
    // more failing rows than there are good spare rows
    function bit search();
      int unsigned columns[$];
      vector_t     any_fail;
      int unsigned total;
      int unsigned limit;

      any_fail = '0;
      foreach (fails[i]) any_fail |= fails[i].vector;
      for (int j = 0; j < MAX_MACRO_W; j++) begin
        if (any_fail[j]) columns.push_back(j);
      end
      total = columns.size();
      limit = (spare_ios < total) ? spare_ios : total;

      for (int unsigned size = 0; size <= limit; size++) begin
        int unsigned pick[MAX_SPARE_IOS];
        for (int unsigned i = 0; i < size; i++) pick[i] = i;

        forever begin
          vector_t chosen;
          int      i;

          chosen = '0;
          for (int unsigned k = 0; k < size; k++) chosen[columns[pick[k]]] = 1'b1;
          if (rows_left(chosen) <= good_rows()) return 1'b1;

          i = int'(size) - 1;
          while (i >= 0 && pick[i] == total - size + i) i--;
          if (i < 0) break;
          pick[i]++;
          for (int k = i + 1; k < int'(size); k++) pick[k] = pick[k-1] + 1;
        end
      end
      return 1'b0;
    endfunction

    function int unsigned rows_left(vector_t chosen);
      bit seen[logic [ROW_W-1:0]];
      foreach (fails[i]) begin
        if ((fails[i].vector & ~chosen) != '0) seen[fails[i].row] = 1'b1;
      end
      return seen.num();
    endfunction

    // Every failing cell lies on a valid row entry or a valid IO entry of the record
    function bit covers(lb_mbist_rec_t record);
      foreach (fails[i]) begin
        vector_t left;
        bit      row_hit;

        row_hit = 1'b0;
        for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
          if (record.row_valid[k] && record.row[k] == fails[i].row) row_hit = 1'b1;
        end
        left = fails[i].vector;
        for (int k = 0; k < MAX_SPARE_IOS; k++) begin
          if (record.io_valid[k] && int'(record.io_col[k]) < MAX_MACRO_W) left[record.io_col[k]] = 1'b0;
        end
        if (!row_hit && left != '0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

endpackage
