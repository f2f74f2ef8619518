// Redundancy analysis of one memory at a time, from its TAKE to the record
// write. Failing spare-pass reads mark spare rows bad, and failing raw reads
// feed one sub-analyzer per allocation order, one word a cycle. Two stages
// ahead of the loop reduce the fail vector to its lowest LIST failing columns,
// so the loop compares a few column numbers instead of scanning the vector, and
// two stages after it pick the successful order with the fewest spares.
module lb_mbist_bira
  import lb_mbist_pkg::*;
#(
    parameter  lb_mbist_cfg_t CFG   = LB_MBIST_CFG_DEFAULT,
    localparam int unsigned   WIDTH = width(CFG)
) (
    input logic clk,
    input logic rst_n,

    input logic             bira_clear,
    input logic [MEM_W-1:0] bira_mem,

    input logic                      fail_valid,
    // Only the pass and the address of a fail are analysed
    /* verilator lint_off UNUSEDSIGNAL */
    input lb_mbist_tag_t             fail_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [WIDTH-1:0] fail_vector,

    output logic                               bira_fail_seen,
    output logic                               bira_repairable,
    output lb_mbist_rec_t                      bira_rec,
    output logic          [MAX_SPARE_ROWS-1:0] bira_bad_rows
);

  // Sizes from the configuration, which read only its spare counts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned most_spare_rows(input lb_mbist_cfg_t cfg);
    int unsigned most = 1;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && int'(cfg.mem[m].spare_rows) > most) begin
        most = int'(cfg.mem[m].spare_rows);
      end
    end
    return most;
  endfunction

  function automatic int unsigned most_spare_ios(input lb_mbist_cfg_t cfg);
    int unsigned most = 1;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && int'(cfg.mem[m].spare_ios) > most) begin
        most = int'(cfg.mem[m].spare_ios);
      end
    end
    return most;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NUM_MEMS = int'(CFG.num_mems);
  localparam int unsigned ROWS = most_spare_rows(CFG);
  localparam int unsigned IOS = most_spare_ios(CFG);
  localparam int unsigned LIST = 2 * IOS;
  localparam int unsigned STEPS = ROWS + IOS;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned SUBS = max_orders(CFG);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int unsigned LOCAL = LIST < GROUP ? LIST : GROUP;
  localparam int unsigned RANK_W = $clog2(MAX_SPARE_ROWS);

  // Allocation orders, numbered in lexicographic order with an IO step (0)
  // before a row step (1). Bit t of the result is step t.
  function automatic logic [STEPS-1:0] order_steps(input int unsigned rows, input int unsigned ios,
                                                   input int unsigned n);
    int unsigned length = rows + ios;
    int unsigned found = 0;
    logic [STEPS-1:0] steps = '0;
    for (int unsigned v = 0; v < (1 << length); v++) begin
      if ($countones(v) == rows) begin
        if (found == n) begin
          for (int unsigned t = 0; t < length; t++) steps[t] = v[length-1-t];
        end
        found++;
      end
    end
    return steps;
  endfunction

  // Saturating counts as thermometers, bit k set when the count is above k
  typedef logic [LIST:0] count_t;

  function automatic logic at_least(input count_t count, input int unsigned value);
    return value == 0 || count[value-1];
  endfunction

  function automatic count_t count_add(input count_t a, input count_t b);
    count_t sum = '0;
    for (int unsigned k = 0; k <= LIST; k++) begin
      for (int unsigned i = 0; i <= k + 1; i++) begin
        if (at_least(a, i) && at_least(b, k + 1 - i)) sum[k] = 1'b1;
      end
    end
    return sum;
  endfunction

  // Memory under analysis
  logic [        2:0] col_bits;
  logic [SPARE_W-1:0] spare_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_bits   <= '0;
      spare_rows <= '0;
    end else if (bira_clear) begin
      col_bits   <= '0;
      spare_rows <= '0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (bira_mem == MEM_W'(m)) begin
          col_bits   <= CFG.mem[m].col_bits;
          spare_rows <= CFG.mem[m].spare_rows;
        end
      end
    end
  end

  logic             spare_fail;
  logic             raw_fail;
  logic [ROW_W-1:0] fail_row;

  assign spare_fail = fail_valid && fail_tag.pass == PASS_SPARE && !bira_clear;
  assign raw_fail   = fail_valid && fail_tag.pass == PASS_RAW && !bira_clear;
  assign fail_row   = fail_tag.addr >> col_bits;

  // Bad spare rows
  logic [MAX_SPARE_ROWS-1:0] bad_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_rows <= '0;
    end else if (bira_clear) begin
      bad_rows <= '0;
    end else if (spare_fail) begin
      bad_rows[RANK_W'(fail_row)] <= 1'b1;
    end
  end

  // Good spare rows in increasing index, and the allocation rank of each
  logic [MAX_SPARE_ROWS-1:0]             good_next;
  logic [MAX_SPARE_ROWS-1:0][RANK_W-1:0] rank_next;
  logic [MAX_SPARE_ROWS-1:0]             slot_good;
  logic [MAX_SPARE_ROWS-1:0][RANK_W-1:0] slot_rank;
  logic [       SPARE_W-1:0]             good_rows;

  always_comb begin
    for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
      good_next[s] = SPARE_W'(s) < spare_rows && !bad_rows[s];
      rank_next[s] = '0;
      for (int b = 0; b < s; b++) begin
        rank_next[s] = rank_next[s] + RANK_W'(good_next[b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_good <= '0;
      slot_rank <= '0;
      good_rows <= '0;
    end else begin
      slot_good <= good_next;
      slot_rank <= rank_next;
      good_rows <= SPARE_W'($countones(good_next));
    end
  end

  // Failing columns per group of GROUP bits
  logic   [GROUPS*GROUP-1:0]                         padded_vector;
  count_t [      GROUPS-1:0]                         group_count;
  logic   [      GROUPS-1:0][LOCAL-1:0][GROUP_W-1:0] group_col;
  count_t [      GROUPS-1:0]                         group_below;
  count_t                                            total;

  assign padded_vector = (GROUPS * GROUP)'(fail_vector);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      int unsigned seen;
      seen           = 0;
      group_count[g] = '0;
      group_col[g]   = '0;
      for (int b = 0; b < GROUP; b++) begin
        if (padded_vector[g*GROUP+b]) begin
          if (seen < LOCAL) group_col[g][seen] = GROUP_W'(b);
          if (seen <= LIST) group_count[g][seen] = 1'b1;
          seen++;
        end
      end
    end
  end

  // Failing columns below each group, as a prefix scan over the groups
  localparam int unsigned SCAN_LEVELS = $clog2(GROUPS) > 0 ? $clog2(GROUPS) : 1;
  count_t [SCAN_LEVELS:0][GROUPS-1:0] group_scan;

  assign group_scan[0] = group_count;

  for (genvar l = 0; l < SCAN_LEVELS; l++) begin : g_scan_level
    for (genvar g = 0; g < GROUPS; g++) begin : g_scan
      if (g >= (1 << l)) begin : g_add
        assign group_scan[l+1][g] = count_add(group_scan[l][g], group_scan[l][g-(1<<l)]);
      end else begin : g_pass
        assign group_scan[l+1][g] = group_scan[l][g];
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_below
    if (g == 0) begin : g_first
      assign group_below[g] = '0;
    end else begin : g_rest
      assign group_below[g] = group_scan[SCAN_LEVELS][g-1];
    end
  end

  assign total = group_scan[SCAN_LEVELS][GROUPS-1];

  // First stage register
  logic                                        pre_valid;
  logic   [ ROW_W-1:0]                         pre_row;
  count_t [GROUPS-1:0]                         pre_count;
  logic   [GROUPS-1:0][LOCAL-1:0][GROUP_W-1:0] pre_col;
  count_t [GROUPS-1:0]                         pre_below;
  count_t                                      pre_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else begin
      pre_valid <= raw_fail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_row   <= '0;
      pre_count <= '0;
      pre_col   <= '0;
      pre_below <= '0;
      pre_total <= '0;
    end else if (raw_fail) begin
      pre_row   <= fail_row;
      pre_count <= group_count;
      pre_col   <= group_col;
      pre_below <= group_below;
      pre_total <= total;
    end
  end

  // Lowest LIST failing columns. Entry i comes from local entry l of the group
  // with exactly i - l failing columns below it.
  logic [LIST-1:0][COL_W-1:0] lowest_col;

  always_comb begin
    lowest_col = '0;
    for (int i = 0; i < LIST; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int l = 0; l < LOCAL && l <= i; l++) begin
          if (at_least(pre_below[g], i - l) && !pre_below[g][i-l] && pre_count[g][l]) begin
            lowest_col[i] = lowest_col[i] | COL_W'(g * GROUP + int'(pre_col[g][l]));
          end
        end
      end
    end
  end

  // Second stage register, the word for the sub-analyzers
  logic                        word_valid;
  logic [ROW_W-1:0]            word_row;
  logic [ LIST-1:0][COL_W-1:0] word_col;
  logic [ LIST-1:0]            word_col_valid;
  logic                        word_many;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= pre_valid && !bira_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_row       <= '0;
      word_col       <= '0;
      word_col_valid <= '0;
      word_many      <= 1'b0;
    end else if (pre_valid) begin
      word_row       <= pre_row;
      word_col       <= lowest_col;
      word_col_valid <= pre_total[LIST-1:0];
      word_many      <= pre_total[LIST];
    end
  end

  // Sub-analyzers
  logic [STEPS-1:0] order_table[NUM_MEMS][SUBS];

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_table
    for (genvar n = 0; n < SUBS; n++) begin : g_order
      assign order_table[m][n] = order_steps(
          int'(CFG.mem[m].spare_rows), int'(CFG.mem[m].spare_ios), n
      );
    end
  end

  logic [SUBS-1:0]                      sub_failed;
  logic [SUBS-1:0][ROWS-1:0]            sub_row_used;
  logic [SUBS-1:0][ROWS-1:0][ROW_W-1:0] sub_row;
  logic [SUBS-1:0][ IOS-1:0]            sub_io_used;
  logic [SUBS-1:0][ IOS-1:0][COL_W-1:0] sub_io_col;

  for (genvar n = 0; n < SUBS; n++) begin : g_sub
    logic              active;
    logic [ STEPS-1:0] steps;
    logic [STEP_W-1:0] length;

    always_comb begin
      active = 1'b0;
      steps  = '0;
      length = '0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (bira_mem == MEM_W'(m)) begin
          active = n < orders(CFG.mem[m]);
          steps  = order_table[m][n];
          length = STEP_W'(int'(CFG.mem[m].spare_rows) + int'(CFG.mem[m].spare_ios));
        end
      end
    end

    lb_mbist_bira_sub #(
        .ROWS(ROWS),
        .IOS (IOS)
    ) u_sub (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (bira_clear),
        .active        (active),
        .order_steps   (steps),
        .order_length  (length),
        .good_rows     (good_rows),
        .word_valid    (word_valid),
        .word_row      (word_row),
        .word_col      (word_col),
        .word_col_valid(word_col_valid),
        .word_many     (word_many),
        .failed        (sub_failed[n]),
        .row_used      (sub_row_used[n]),
        .row           (sub_row[n]),
        .io_used       (sub_io_used[n]),
        .io_col        (sub_io_col[n])
    );
  end

  // Fewest spares, then the lowest order number
  logic [SUBS-1:0][STEPS:0] spares_used;
  logic [ STEPS:0]          spares_seen;
  logic [ STEPS:0]          spares_least;
  logic [SUBS-1:0]          candidate;

  always_comb begin
    spares_used = '0;
    spares_seen = '0;
    for (int n = 0; n < SUBS; n++) begin
      spares_used[n][$countones(sub_row_used[n])+$countones(sub_io_used[n])] = 1'b1;
      if (!sub_failed[n]) spares_seen = spares_seen | spares_used[n];
    end
  end

  always_comb begin
    spares_least = '0;
    for (int v = STEPS; v >= 0; v--) begin
      if (spares_seen[v]) spares_least = (STEPS + 1)'(1) << v;
    end
  end

  for (genvar n = 0; n < SUBS; n++) begin : g_candidate
    assign candidate[n] = !sub_failed[n] && |(spares_used[n] & spares_least);
  end

  localparam int unsigned PICK_LEVELS = $clog2(SUBS) > 0 ? $clog2(SUBS) : 1;
  logic [PICK_LEVELS:0][SUBS-1:0] candidate_scan;
  logic [SUBS-1:0] chosen_next;

  assign candidate_scan[0] = candidate;

  for (genvar l = 0; l < PICK_LEVELS; l++) begin : g_pick_level
    for (genvar n = 0; n < SUBS; n++) begin : g_pick
      if (n >= (1 << l)) begin : g_or
        assign candidate_scan[l+1][n] = candidate_scan[l][n] || candidate_scan[l][n-(1<<l)];
      end else begin : g_pass
        assign candidate_scan[l+1][n] = candidate_scan[l][n];
      end
    end
  end

  assign chosen_next = candidate & ~(candidate_scan[PICK_LEVELS] << 1);

  logic [SUBS-1:0] chosen;
  logic            repairable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen     <= '0;
      repairable <= 1'b0;
    end else begin
      chosen     <= chosen_next;
      repairable <= !(&sub_failed);
    end
  end

  // Record of the chosen sub-analyzer
  logic          [ROWS-1:0]            pick_row_used;
  logic          [ROWS-1:0][ROW_W-1:0] pick_row;
  logic          [ IOS-1:0]            pick_io_used;
  logic          [ IOS-1:0][COL_W-1:0] pick_io_col;
  lb_mbist_rec_t                       rec_next;

  always_comb begin
    pick_row_used = '0;
    pick_row      = '0;
    pick_io_used  = '0;
    pick_io_col   = '0;
    for (int n = 0; n < SUBS; n++) begin
      if (chosen[n]) begin
        pick_row_used = pick_row_used | sub_row_used[n];
        pick_row      = pick_row | sub_row[n];
        pick_io_used  = pick_io_used | sub_io_used[n];
        pick_io_col   = pick_io_col | sub_io_col[n];
      end
    end
  end

  always_comb begin
    rec_next = '0;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
      for (int k = 0; k < ROWS; k++) begin
        if (slot_good[s] && int'(slot_rank[s]) == k && pick_row_used[k]) begin
          rec_next.row_valid[s] = 1'b1;
          rec_next.row[s]       = pick_row[k];
        end
      end
    end
    for (int k = 0; k < IOS; k++) begin
      rec_next.io_valid[k] = pick_io_used[k];
      rec_next.io_col[k]   = pick_io_used[k] ? pick_io_col[k] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_rec        <= '0;
      bira_repairable <= 1'b0;
    end else begin
      bira_rec        <= rec_next;
      bira_repairable <= repairable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_fail_seen <= 1'b0;
    end else if (bira_clear) begin
      bira_fail_seen <= 1'b0;
    end else if (raw_fail) begin
      bira_fail_seen <= 1'b1;
    end
  end

  assign bira_bad_rows = bad_rows;

`ifndef SYNTHESIS
  property p_spare_row_present;
    @(posedge clk) disable iff (!rst_n) spare_fail |-> fail_row < ROW_W'(spare_rows);
  endproperty
  a_spare_row_present :
  assert property (p_spare_row_present);

  property p_mem_present;
    @(posedge clk) disable iff (!rst_n) bira_clear |-> int'(bira_mem) < NUM_MEMS;
  endproperty
  a_mem_present :
  assert property (p_mem_present);

  property p_chosen_one_hot;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        chosen
    );
  endproperty
  a_chosen_one_hot :
  assert property (p_chosen_one_hot);

  property p_chosen_when_repairable;
    @(posedge clk) disable iff (!rst_n) repairable |-> chosen != '0;
  endproperty
  a_chosen_when_repairable :
  assert property (p_chosen_when_repairable);
`endif

endmodule
