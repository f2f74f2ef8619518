// Self-test of the testbench CUT: chain stitching and lengths, clock domains,
// capture, the toggle counter and, in a 4-state simulator, X containment
module lb_tb_cut_selftest;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_cut_pkg::*;

  localparam realtime HALF_PERIOD = 0.833ns;
  localparam int unsigned FLUSH_SHIFTS = MAX_CHAIN_LEN;
  localparam int unsigned MARK_SHIFTS = 2 * MAX_CHAIN_LEN;
  localparam int unsigned TOGGLE_SHIFTS = 64;
  localparam int unsigned CAPTURE_LOADS = 8;
  localparam int unsigned X_LOADS = 16;
  localparam int unsigned X_UNLOADS = 2;
  localparam int unsigned X_PULSES = 4;
  localparam int unsigned STAGGER = 4;
  localparam logic [NUM_CHAINS-1:0] CORE_CHAINS = ~CHAIN_DOMAIN;

  logic                             clk;
  logic                             clk_half;
  longint unsigned                  edge_count;
  cut_req_t                         cut_req;
  logic            [NUM_CHAINS-1:0] cut_so;
  logic            [    STIM_W-1:0] stim;
  int unsigned                      errors;
  int unsigned                      checks;

  // Marker-run record: bit shifted in and so seen, per chain and shift
  logic            [NUM_CHAINS-1:0] shifted_in [MARK_SHIFTS+1];
  logic            [NUM_CHAINS-1:0] seen_out   [MARK_SHIFTS+1];

  // Both clocks come from one process, so their rising edges share a time step
  initial begin
    clk = 1'b0;
    clk_half = 1'b0;
    edge_count = '0;
    forever begin
      #(HALF_PERIOD);
      edge_count = edge_count + 1;
      clk_half = edge_count[0];
      clk = 1'b1;
      #(HALF_PERIOD);
      clk = 1'b0;
    end
  end

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %s", what);
    end
  endfunction

  // Shift and capture drivers. Each change is made with a non-blocking
  // assignment at a rising edge, like the flop outputs of the block.
  task automatic wait_half_phase();
    @(posedge clk);
    while (edge_count[0]) @(posedge clk);
  endtask

  task automatic shift(input logic [NUM_CHAINS-1:0] si, input logic core, input logic half);
    wait_half_phase();
    cut_req.si <= si;
    cut_req.clk_en_core <= core;
    cut_req.clk_en_half <= half;
    @(posedge clk);
    cut_req.clk_en_core <= 1'b0;
    cut_req.clk_en_half <= 1'b0;
    @(negedge clk);
  endtask

  task automatic shift_random(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) shift($urandom, 1'b1, 1'b1);
  endtask

  task automatic set_scan(input logic se, input logic so_gate);
    @(posedge clk);
    cut_req.se <= se;
    cut_req.so_gate <= so_gate;
    @(posedge clk);
  endtask

  // Launch-on-capture window: se and so_gate low, core pulses, then half pulses
  task automatic capture(input int unsigned core_pulses, input int unsigned half_pulses);
    set_scan(1'b0, 1'b0);
    for (int unsigned p = 0; p < core_pulses; p++) begin
      cut_req.clk_en_core <= 1'b1;
      @(posedge clk);
    end
    cut_req.clk_en_core <= 1'b0;
    repeat (STAGGER) @(posedge clk);
    for (int unsigned p = 0; p < half_pulses; p++) begin
      while (edge_count[0]) @(posedge clk);
      cut_req.clk_en_half <= 1'b1;
      @(posedge clk);
      cut_req.clk_en_half <= 1'b0;
      @(posedge clk);
    end
    set_scan(1'b1, 1'b1);
  endtask

  function automatic logic [MAX_CHAIN_LEN-1:0] cells(input int unsigned chain);
    return u_cut.cell_q[chain];
  endfunction

  function automatic bit domain_unchanged(input logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] previous,
                                          input logic [NUM_CHAINS-1:0] chains);
    bit same = 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (chains[c] && (u_cut.cell_q[c] !== previous[c])) same = 1'b0;
    end
    return same;
  endfunction

  function automatic bit domain_changed(input logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] previous,
                                        input logic [NUM_CHAINS-1:0] chains);
    bit changed = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (chains[c] && (u_cut.cell_q[c] !== previous[c])) changed = 1'b1;
    end
    return changed;
  endfunction

  // Every state bit on exactly one cell, and on a chain of its own domain
  task automatic check_plan();
    logic [NUM_CELLS-1:0] placed;
    int unsigned repeated = 0;
    int unsigned misplaced = 0;

    placed = '0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      for (int unsigned i = 0; i < chain_length(c); i++) begin
        if (plan_cell(c, i) >= NUM_CELLS || placed[plan_cell(c, i)]) begin
          repeated++;
        end else begin
          placed[plan_cell(c, i)] = 1'b1;
        end
        if ((plan_cell(c, i) >= NUM_CORE_CELLS) != CHAIN_DOMAIN[c]) misplaced++;
      end
    end
    check(repeated == 0 && &placed, $sformatf("plan: %0d cells repeated or out of range", repeated));
    check(misplaced == 0, $sformatf("plan: %0d cells on a chain of the other domain", misplaced));
  endtask

  // Package facts
  task automatic check_package();
    int unsigned total = 0;
    int unsigned longest = 0;
    int unsigned full = 0;

    for (int c = 0; c < NUM_CHAINS; c++) begin
      total += chain_length(c);
      if (chain_length(c) > longest) longest = chain_length(c);
      if (chain_length(c) == MAX_CHAIN_LEN) full++;
`ifndef __ICARUS__
      check(CHAIN_LENGTH[c] == chain_length(c), $sformatf("CHAIN_LENGTH[%0d]", c));
`endif
    end
    check(total == NUM_CELLS, "NUM_CELLS is the sum of the chain lengths");
    check(cell_census == NUM_CELLS, $sformatf("%0d scan cells instantiated", cell_census));
    check(longest == MAX_CHAIN_LEN && full >= 1, "a chain of exactly 256 cells");
    check(NUM_CELLS >= 7800 && NUM_CELLS <= 8192, "cell count in range");
    check(CHAIN_DOMAIN == ~NUM_CHAINS'((64'd1 << NUM_CORE_CHAINS) - 1), "core chains first");
    check(X_SOURCE_CHAINS != '0 && (X_SOURCE_CHAINS & CHAIN_DOMAIN) == '0, "X sources in the core");
    check_plan();
    check(STIM_W == 16, "STIM_W");
    $display("cells %0d in %0d chains", cell_census, NUM_CHAINS);
    for (int c = 0; c < NUM_CHAINS; c += 8) begin
      $display("  chains %2d-%2d: %0d %0d %0d %0d %0d %0d %0d %0d", c, c + 7, chain_length(c),
               chain_length(c + 1), chain_length(c + 2), chain_length(c + 3), chain_length(c + 4),
               chain_length(c + 5), chain_length(c + 6), chain_length(c + 7));
    end
  endtask

  // Flush zeros, then shift a one followed by random bits through every chain.
  // The one must reach cut_so after exactly the chain length, and every later
  // bit must follow it in order.
  task automatic check_stitching();
    int unsigned measured[NUM_CHAINS];

    shifted_in[0] = '0;
    seen_out[0]   = '0;
    for (int unsigned i = 0; i < FLUSH_SHIFTS; i++) shift('0, 1'b1, 1'b1);
    for (int unsigned k = 1; k <= MARK_SHIFTS; k++) begin
      shifted_in[k] = (k == 1) ? '1 : NUM_CHAINS'($urandom);
      shift(shifted_in[k], 1'b1, 1'b1);
      seen_out[k] = cut_so;
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      bit in_order = 1'b1;

      measured[c] = 0;
      for (int unsigned k = 1; k <= MARK_SHIFTS; k++) begin
        if (measured[c] == 0 && seen_out[k][c] === 1'b1) measured[c] = k;
      end
      for (int unsigned k = 1; k <= MARK_SHIFTS; k++) begin
        if (k < chain_length(c)) begin
          if (seen_out[k][c] !== 1'b0) in_order = 1'b0;
        end else if (seen_out[k][c] !== shifted_in[k-chain_length(c)+1][c]) begin
          in_order = 1'b0;
        end
      end
      check(measured[c] == chain_length(c), $sformatf(
            "chain %0d: marker after %0d shifts, length %0d", c, measured[c], chain_length(c)));
      check(in_order, $sformatf("chain %0d: bit order through %0d cells", c, chain_length(c)));
    end
  endtask

  // Shifting one domain alone must leave the other domain's cells untouched
  task automatic check_domains();
    logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] previous;

    shift_random(MAX_CHAIN_LEN);
    previous = u_cut.cell_q;
    for (int i = 0; i < 4; i++) shift($urandom, 1'b1, 1'b0);
    check(domain_unchanged(previous, CHAIN_DOMAIN), "core-only shift left the half chains alone");
    check(domain_changed(previous, CORE_CHAINS), "core-only shift moved the core chains");
    previous = u_cut.cell_q;
    for (int i = 0; i < 4; i++) shift($urandom, 1'b0, 1'b1);
    check(domain_unchanged(previous, CORE_CHAINS), "half-only shift left the core chains alone");
    check(domain_changed(previous, CHAIN_DOMAIN), "half-only shift moved the half chains");
  endtask

  // Toggle counter against shifts whose toggles are known. The counter is read at a
  // rising edge, because it counts at the falling edge where shift() returns.
  task automatic check_toggles();
    longint start;
    longint core_edges;
    longint half_edges;

    for (int unsigned i = 0; i < FLUSH_SHIFTS; i++) shift('0, 1'b1, 1'b1);
    @(posedge clk);
    start = toggle_count;
    for (int unsigned i = 0; i < MAX_CHAIN_LEN; i++) shift('1, 1'b1, 1'b1);
    @(posedge clk);
    check(toggle_count - start == longint'(NUM_CELLS), $sformatf(
          "ones into zeros: %0d toggles, expected %0d", toggle_count - start, NUM_CELLS));

    for (int unsigned i = 0; i < MAX_CHAIN_LEN; i++) shift({NUM_CHAINS{i[0]}}, 1'b1, 1'b1);
    @(posedge clk);
    start = toggle_count;
    core_edges = core_edge_count;
    half_edges = half_edge_count;
    for (int unsigned i = MAX_CHAIN_LEN; i < MAX_CHAIN_LEN + TOGGLE_SHIFTS; i++) begin
      shift({NUM_CHAINS{i[0]}}, 1'b1, 1'b1);
    end
    @(posedge clk);
    check(toggle_count - start == longint'(TOGGLE_SHIFTS) * longint'(NUM_CELLS), $sformatf(
          "alternating: %0d toggles, expected %0d",
          toggle_count - start,
          longint'(TOGGLE_SHIFTS) * longint'(NUM_CELLS)
          ));
    check(core_edge_count - core_edges == longint'(TOGGLE_SHIFTS), "core edges counted");
    check(half_edge_count - half_edges == longint'(TOGGLE_SHIFTS), "half edges counted");
  endtask

  // Each domain captures on its own pulse and only there
  task automatic check_capture();
    logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] previous;
    int unsigned core_captures = 0;
    int unsigned half_captures = 0;

    for (int unsigned load = 0; load < CAPTURE_LOADS; load++) begin
      shift_random(MAX_CHAIN_LEN);
      set_scan(1'b0, 1'b0);
      previous = u_cut.cell_q;
      cut_req.clk_en_core <= 1'b1;
      @(posedge clk);
      cut_req.clk_en_core <= 1'b0;
      @(negedge clk);
      check(domain_unchanged(previous, CHAIN_DOMAIN), "a core pulse left the half chains alone");
      if (domain_changed(previous, CORE_CHAINS)) core_captures++;
      previous = u_cut.cell_q;
      wait_half_phase();
      cut_req.clk_en_half <= 1'b1;
      @(posedge clk);
      cut_req.clk_en_half <= 1'b0;
      @(negedge clk);
      check(domain_unchanged(previous, CORE_CHAINS), "a half pulse left the core chains alone");
      if (domain_changed(previous, CHAIN_DOMAIN)) half_captures++;
      set_scan(1'b1, 1'b1);
    end
    check(core_captures == CAPTURE_LOADS, $sformatf(
          "core captured on %0d of %0d loads", core_captures, CAPTURE_LOADS));
    check(half_captures == CAPTURE_LOADS, $sformatf(
          "half captured on %0d of %0d loads", half_captures, CAPTURE_LOADS));
  endtask

  // X from the waveform RAM stays in the X-source chains after the longest
  // capture, on the cells and on the unload
  task automatic check_x();
    int unsigned x_loads[NUM_CHAINS];

    for (int c = 0; c < NUM_CHAINS; c++) x_loads[c] = 0;
    for (int unsigned load = 0; load < X_LOADS; load++) begin
      shift_random(MAX_CHAIN_LEN);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        check(!$isunknown(cells(c)), $sformatf("load %0d: chain %0d known after the load", load, c
              ));
      end
      capture(X_PULSES, X_PULSES);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if ($isunknown(cells(c))) x_loads[c]++;
      end
      // The first unloads are also checked at the chain outputs
      for (int unsigned s = 0; s < MAX_CHAIN_LEN && load < X_UNLOADS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (!X_SOURCE_CHAINS[c]) begin
            check(!$isunknown(cut_so[c]), $sformatf(
                  "load %0d: X on cut_so[%0d] at unload %0d", load, c, s));
          end
        end
        shift($urandom, 1'b1, 1'b1);
      end
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (X_SOURCE_CHAINS[c]) begin
        check(x_loads[c] > 0, $sformatf("chain %0d captured X on %0d loads", c, x_loads[c]));
        $display("chain %0d captured X on %0d of %0d loads", c, x_loads[c], X_LOADS);
      end else begin
        check(x_loads[c] == 0, $sformatf("chain %0d captured X on %0d loads", c, x_loads[c]));
      end
    end
  endtask

  // Shift throughput: divide 4, both domains, random scan data
  task automatic run_speed(input longint unsigned cycles);
    longint unsigned start;

    wait_half_phase();
    start = edge_count;
    while (edge_count - start < cycles) begin
      cut_req.si <= $urandom;
      cut_req.clk_en_core <= 1'b1;
      cut_req.clk_en_half <= 1'b1;
      @(posedge clk);
      cut_req.clk_en_core <= 1'b0;
      cut_req.clk_en_half <= 1'b0;
      repeat (3) @(posedge clk);
    end
    $display("speed run: %0d cycles, %0d toggles", edge_count - start, toggle_count);
  endtask

  initial begin
    longint unsigned speed_cycles;
    int unsigned     x_check;

    errors  = 0;
    checks  = 0;
    cut_req = '0;

    // Reset, then a short functional run with the clocks free
    repeat (4) @(posedge clk);
    cut_req.rst_n <= 1'b1;
    repeat (200) @(posedge clk);
    check(u_cut.system_q == system_reset(), "system configuration reset values");
    check(stim == '0, "stimulation outputs idle after reset");

    // Test mode, shift state
    cut_req.test_mode <= 1'b1;
    cut_req.se <= 1'b1;
    cut_req.so_gate <= 1'b1;
    repeat (4) @(posedge clk);

    if ($value$plusargs("speed=%d", speed_cycles)) begin
      run_speed(speed_cycles);
    end else begin
      check_package();
      // The 4-state run only checks X containment, the rest runs in the faster 2-state build
      if ($value$plusargs("xcheck=%d", x_check) && (x_check != 0)) begin
        check_x();
      end else begin
        check_stitching();
        check_domains();
        check_toggles();
        check_capture();
      end
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "self-test failed");
    end
  end

endmodule
