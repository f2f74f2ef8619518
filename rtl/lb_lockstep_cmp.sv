// Lockstep compare. The main word is registered and delayed by DELAY more
// stages, and the checker word is registered twice beside it, once with the
// self-test's walk flip and once with an injection flip. Each copy is compared
// with the main word, and the group differences of both compares are ORed into
// registered flags, which set the two-rail error pair while armed. The walk
// copy is also kept beside the flags with the accept bit, for the queue.
module lb_lockstep_cmp
  import lb_lockstep_pkg::*;
#(
    parameter int unsigned WIDTH = 78,
    parameter int unsigned DELAY = 2,
    parameter int unsigned GROUP_BITS = 16,
    localparam int unsigned GROUPS = groups(WIDTH, GROUP_BITS)
) (
    input logic clk,
    input logic rst_n,

    // Core words
    input logic [WIDTH-1:0] main_word,
    input logic [WIDTH-1:0] chk_word,
    input logic             main_accept,
    input logic [WIDTH-1:0] walk_flip,
    input logic [WIDTH-1:0] inject_flip,

    // Error control
    input logic armed,
    input logic fault,
    input logic clear,

    // Compare result
    output logic [GROUPS-1:0] flags,
    output logic              accept_cmp,
    output logic [ WIDTH-1:0] word_cmp,
    output logic              err,
    output logic              err_n
);

  typedef logic [WIDTH-1:0] word_t;

  // Main side input register
  word_t main_in_q;
  logic  accept_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_in_q   <= '0;
      accept_in_q <= 1'b0;
    end else begin
      main_in_q   <= main_word;
      accept_in_q <= main_accept;
    end
  end

  // Main side delay
  word_t main_cmp;
  logic  accept_delayed;

  lb_lockstep_delay #(
      .data_t(word_t),
      .DEPTH(DELAY),
      .RESET_VALUE('0)
  ) u_main_delay (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(main_in_q),
      .data_out(main_cmp)
  );

  lb_lockstep_delay #(
      .data_t(logic),
      .DEPTH(DELAY),
      .RESET_VALUE(1'b0)
  ) u_accept_delay (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(accept_in_q),
      .data_out(accept_delayed)
  );

  // Checker side input registers
  // An injection flips its own copy of the checker word. A flip cancels a real
  // difference on the same bit, so the walk copy, which the queue takes, must
  // stay free of injections to keep that difference visible.
  word_t chk_word_q;
  word_t inject_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_word_q    <= '0;
      inject_word_q <= '0;
    end else begin
      chk_word_q    <= chk_word ^ walk_flip;
      inject_word_q <= chk_word ^ inject_flip;
    end
  end

  // Grouped compares
  // The injection compare counts only while armed, so the walk sees the flags
  // of its own compare alone.
  word_t              diff;
  word_t              inject_diff;
  logic  [GROUPS-1:0] group_diff;

  assign diff        = main_cmp ^ chk_word_q;
  assign inject_diff = main_cmp ^ inject_word_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LSB = g * GROUP_BITS;
    localparam int unsigned MSB = (g + 1) * GROUP_BITS > WIDTH ? WIDTH - 1 : (g + 1) * GROUP_BITS - 1;

    assign group_diff[g] = (|diff[MSB:LSB]) || (armed && (|inject_diff[MSB:LSB]));
  end

  // Flags with the checker word and accept bit of the same compare
  logic  [GROUPS-1:0] flags_q;
  word_t              word_cmp_q;
  logic               accept_cmp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q      <= '0;
      word_cmp_q   <= '0;
      accept_cmp_q <= 1'b0;
    end else begin
      flags_q      <= group_diff;
      word_cmp_q   <= chk_word_q;
      accept_cmp_q <= accept_delayed;
    end
  end

  assign flags      = flags_q;
  assign word_cmp   = word_cmp_q;
  assign accept_cmp = accept_cmp_q;

  // Two-rail error pair
  // The err_n rail reduces its own inverted copy of the flags, because logic
  // optimization merges equal OR trees fed by the same flops. A set in the
  // cycle of a clear wins, so an error seen as a self-test starts is kept.
  logic [GROUPS-1:0] flags_n_q;
  logic              err_set;
  logic              err_n_hold;
  logic              err_q;
  logic              err_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_n_q <= '1;
    end else begin
      flags_n_q <= ~group_diff;
    end
  end

  assign err_set    = (armed && (|flags_q)) || fault;
  assign err_n_hold = (!armed || (&flags_n_q)) && !fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (err_set) begin
      err_q <= 1'b1;
    end else if (clear) begin
      err_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_n_q <= 1'b1;
    end else if (!err_n_hold) begin
      err_n_q <= 1'b0;
    end else if (clear) begin
      err_n_q <= 1'b1;
    end
  end

  assign err   = err_q;
  assign err_n = err_n_q;

`ifndef SYNTHESIS
  // Edges since the reset, up to the depth of the accept path
  localparam int unsigned EDGES_MAX = DELAY + 2;
  localparam int unsigned EDGES_W = $clog2(EDGES_MAX + 1);

  logic [EDGES_W-1:0] edges;
  logic               started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges <= '0;
    end else if (edges != EDGES_W'(EDGES_MAX)) begin
      edges <= edges + EDGES_W'(1);
    end
  end

  assign started = edges != '0;

  // A fault-injection run plants upsets in the word and flag registers on
  // purpose, so it turns the checks of what they carry off with
  // +lb_lockstep_upsets. An upset flag also leaves the rails equal.
  bit upsets;

  initial upsets = $test$plusargs("lb_lockstep_upsets");

  // Injected groups, for the check that an injection always flags its group
  logic [GROUPS-1:0] inject_groups;

  for (genvar g = 0; g < GROUPS; g++) begin : g_inject_group
    localparam int unsigned LSB = g * GROUP_BITS;
    localparam int unsigned MSB = (g + 1) * GROUP_BITS > WIDTH ? WIDTH - 1 : (g + 1) * GROUP_BITS - 1;

    assign inject_groups[g] = |inject_flip[MSB:LSB];
  end

  property p_one_flip;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {walk_flip, inject_flip}
    );
  endproperty
  a_one_flip :
  assert property (p_one_flip);

  property p_main_aligned;
    @(posedge clk) disable iff (!rst_n || upsets) edges >= EDGES_W'(DELAY + 1) |-> main_cmp == $past(
        main_word, DELAY + 1
    );
  endproperty
  a_main_aligned :
  assert property (p_main_aligned);

  property p_main_reset_word;
    @(posedge clk) disable iff (!rst_n || upsets) edges < EDGES_W'(DELAY + 1) |-> main_cmp == '0;
  endproperty
  a_main_reset_word :
  assert property (p_main_reset_word);

  property p_chk_aligned;
    @(posedge clk) disable iff (!rst_n || upsets) started |-> chk_word_q == $past(
        chk_word ^ walk_flip
    );
  endproperty
  a_chk_aligned :
  assert property (p_chk_aligned);

  property p_inject_aligned;
    @(posedge clk) disable iff (!rst_n || upsets) started |-> inject_word_q == $past(
        chk_word ^ inject_flip
    );
  endproperty
  a_inject_aligned :
  assert property (p_inject_aligned);

  property p_accept_aligned;
    @(posedge clk) disable iff (!rst_n || upsets) edges == EDGES_W'(EDGES_MAX) |-> accept_cmp == $past(
        main_accept, DELAY + 2
    );
  endproperty
  a_accept_aligned :
  assert property (p_accept_aligned);

  property p_word_cmp_aligned;
    @(posedge clk) disable iff (!rst_n || upsets) started |-> word_cmp == $past(
        chk_word_q
    );
  endproperty
  a_word_cmp_aligned :
  assert property (p_word_cmp_aligned);

  property p_flag_needs_diff;
    @(posedge clk) disable iff (!rst_n || upsets) started |-> (flags_q & ~$past(
        group_diff
    )) == '0;
  endproperty
  a_flag_needs_diff :
  assert property (p_flag_needs_diff);

  property p_diff_sets_flag;
    @(posedge clk) disable iff (!rst_n || upsets) started |-> ($past(
        group_diff
    ) & ~flags_q) == '0;
  endproperty
  a_diff_sets_flag :
  assert property (p_diff_sets_flag);

  // An injection flags its group whatever the cores give
  property p_inject_flagged;
    @(posedge clk) disable iff (!rst_n || upsets) edges >= EDGES_W'(2) && $past(
        armed
    ) |-> (flags_q & $past(
        inject_groups, 2
    )) == $past(
        inject_groups, 2
    );
  endproperty
  a_inject_flagged :
  assert property (p_inject_flagged);

  property p_flag_copies_agree;
    @(posedge clk) disable iff (!rst_n || upsets) flags_n_q == ~flags_q;
  endproperty
  a_flag_copies_agree :
  assert property (p_flag_copies_agree);

  property p_rails_complementary;
    @(posedge clk) disable iff (!rst_n || upsets) err != err_n;
  endproperty
  a_rails_complementary :
  assert property (p_rails_complementary);

  property p_err_set;
    @(posedge clk) disable iff (!rst_n) started && $past(
        (armed && (|flags_q)) || fault
    ) |-> err;
  endproperty
  a_err_set :
  assert property (p_err_set);

  property p_err_cleared;
    @(posedge clk) disable iff (!rst_n) started && $past(
        clear && !fault && !(armed && (|flags_q))
    ) |-> !err;
  endproperty
  a_err_cleared :
  assert property (p_err_cleared);

  property p_err_kept;
    @(posedge clk) disable iff (!rst_n) started && $past(
        !clear && !fault && !(armed && (|flags_q))
    ) |-> err == $past(
        err
    );
  endproperty
  a_err_kept :
  assert property (p_err_kept);
`endif

endmodule
