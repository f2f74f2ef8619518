// lb_cmp unit testbench: random unloads against a MISR model of the Response rules,
// and the masked samples that lb_cmp gives the compactor in both modes
`timescale 1ns / 1ps
`include "lb_cmp_lengths.svh"

module lb_cmp_tb;

  localparam int NUM_CHAINS = 32;
  localparam int NUM_INTERVALS = 8;
  localparam int MISR_W = 64;
  localparam int LEN_W = 9;
  localparam int PAT_W = 13;
  localparam logic [MISR_W-1:0] MISR_POLY = `LB_MISR_POLY;
  localparam logic [NUM_CHAINS*LEN_W-1:0] CHAIN_LENGTHS = `LB_CMP_TEST_LENGTHS;

  logic                         clk;
  logic                         rst_n;
  logic        [NUM_CHAINS-1:0] cut_so;
  logic                         shift_load;
  logic                         prep;
  logic        [     PAT_W-1:0] pat_bits;
  logic        [NUM_CHAINS-1:0] unload_mask;
  logic        [     LEN_W-1:0] shift_len;
  logic                         sig_valid;
  logic        [           2:0] sig_interval;
  logic        [    MISR_W-1:0] sig_value;
  logic                         compressed;
  logic        [NUM_CHAINS-1:0] comp_mask;
  logic                         sample_valid;
  logic        [NUM_CHAINS-1:0] sample_kept;

  int unsigned                  cycle;
  int unsigned                  expected_cycle   [$];
  logic        [           2:0] expected_interval[$];
  logic        [    MISR_W-1:0] expected_value   [$];
  int unsigned                  sample_cycle     [$];
  logic        [NUM_CHAINS-1:0] sample_value     [$];
  bit                           sample_any       [$];
  int                           samples;
  int                           compressed_runs;
  int                           errors;
  int                           signatures;
  int                           runs;
  bit                           x_mode;
  bit                           expect_x;
  bit                           saw_x;

  lb_cmp_flat dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut_so      (cut_so),
      .shift_load  (shift_load),
      .prep        (prep),
      .pat_bits    (pat_bits),
      .unload_mask (unload_mask),
      .shift_len   (shift_len),
      .compressed  (compressed),
      .comp_mask   (comp_mask),
      .sig_valid   (sig_valid),
      .sig_interval(sig_interval),
      .sig_value   (sig_value),
      .sample_valid(sample_valid),
      .sample_kept (sample_kept)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int chain_length(int chain);
    return int'(CHAIN_LENGTHS[chain*LEN_W+:LEN_W]);
  endfunction

  // MISR step as written in the specification
  function automatic logic [MISR_W-1:0] misr_step(logic [MISR_W-1:0] state,
                                                  logic [NUM_CHAINS-1:0] sample);
    logic [MISR_W-1:0] v;
    v = '0;
    for (int c = 0; c < NUM_CHAINS; c++) v[2*c] = sample[c];
    return {state[MISR_W-2:0], 1'b0} ^ (state[MISR_W-1] ? MISR_POLY : '0) ^ v;
  endfunction

  function automatic logic [PAT_W-1:0] pack_pat(bit valid, bit first, bit last, int interval);
    logic [PAT_W-1:0] bits;
    bits = PAT_W'($urandom);  // load fields are not used by lb_cmp
    bits[5] = valid;
    bits[4] = first;
    bits[3] = last;
    bits[2:0] = 3'(interval);
    return bits;
  endfunction

  function automatic logic garbage_bit();
    return x_mode ? 1'bx : 1'($urandom);
  endfunction

  function automatic logic [31:0] garbage_word();
    return x_mode ? 'x : $urandom;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_mask();
    case ($urandom_range(
        0, 4
    ))
      0: return '0;
      1: return '1;
      2: return $urandom & $urandom & $urandom;
      3: return ~($urandom & $urandom);
      default: return $urandom;
    endcase
  endfunction

  // Advance to the next cycle with idle strobes and junk on the other inputs
  task automatic next_cycle();
    @(negedge clk);
    prep        = 1'b0;
    shift_load  = 1'b0;
    cut_so      = garbage_word();
    pat_bits    = x_mode ? 'x : PAT_W'($urandom);
    unload_mask = garbage_word();
  endtask

  task automatic pop_expected();
    void'(expected_cycle.pop_front());
    void'(expected_interval.pop_front());
    void'(expected_value.pop_front());
  endtask

  task automatic drop_expected();
    expected_cycle.delete();
    expected_interval.delete();
    expected_value.delete();
    sample_cycle.delete();
    sample_value.delete();
    sample_any.delete();
  endtask

  task automatic pop_sample();
    void'(sample_cycle.pop_front());
    void'(sample_value.pop_front());
    void'(sample_any.pop_front());
  endtask

  task automatic error(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Output monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(sig_valid) || $isunknown(sig_interval)) error("unknown signature strobe");
      if ($isunknown(sig_value)) begin
        saw_x = 1'b1;
        if (!expect_x) error("X in the MISR");
      end
      if (sig_valid === 1'b1) begin
        if (expected_cycle.size() == 0) begin
          if (!expect_x) error("unexpected sig_valid");
        end else if (expected_cycle[0] != cycle) begin
          error($sformatf("sig_valid expected in cycle %0d", expected_cycle[0]));
          pop_expected();
        end else begin
          if (sig_interval !== expected_interval[0] || sig_value !== expected_value[0])
            error($sformatf(
                  "interval %0d signature %h, expected interval %0d signature %h",
                  sig_interval,
                  sig_value,
                  expected_interval[0],
                  expected_value[0]
                  ));
          signatures++;
          pop_expected();
        end
      end else if (expected_cycle.size() != 0 && expected_cycle[0] <= cycle) begin
        error($sformatf("missing sig_valid for interval %0d", expected_interval[0]));
        pop_expected();
      end

      // Masked samples, one cycle after each shift_load of an unload
      if ($isunknown(sample_valid)) error("unknown sample_valid");
      if (sample_valid === 1'b1) begin
        if (sample_cycle.size() == 0 || sample_cycle[0] != cycle) begin
          error("unexpected sample_valid");
        end else begin
          if (!sample_any[0] && sample_kept !== sample_value[0]) begin
            error($sformatf("masked sample %h, expected %h", sample_kept, sample_value[0]));
          end
          samples++;
          pop_sample();
        end
      end else if (sample_cycle.size() != 0 && sample_cycle[0] <= cycle) begin
        error("missing sample_valid");
        pop_sample();
      end
    end
  end

  // One run: load 0, then N loads each unloading the previous pattern. A stop
  // after a given number of shift_load strobes models a kill, and a reset after
  // a given number models a reset in mid-run.
  // In compressed mode every load is sampled, and the compactor mask replaces
  // the X masks while the descriptor and XMASK inputs carry junk.
  task automatic run(int intervals, int patterns, int len, int div, int window, int stop_after,
                     bit reset_at_stop, int x_chain, bit comp = 1'b0);
    logic [NUM_CHAINS-1:0] masks[NUM_INTERVALS];
    logic [MISR_W-1:0] model;
    logic [NUM_CHAINS-1:0] sample;
    int total;
    int taken;
    int unload;
    int interval;
    bit first;
    bit last;

    total = intervals * patterns;
    taken = 0;
    model = '0;
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      masks[k] = random_mask();
      if (x_chain >= 0) masks[k][x_chain] = 1'b0;
    end
    if (comp) begin
      for (int k = 1; k < NUM_INTERVALS; k++) masks[k] = masks[0];
    end
    next_cycle();
    shift_len  = LEN_W'(len);
    compressed = comp;
    comp_mask  = masks[0];
    repeat (4) next_cycle();
    runs++;
    if (comp) compressed_runs++;

    for (int p = 0; p <= total; p++) begin
      unload   = p - 1;
      interval = (p == 0) ? $urandom_range(0, 7) : unload / patterns;
      first    = (p != 0) ? (unload % patterns == 0) : 1'($urandom);
      last     = (p != 0) ? (unload % patterns == patterns - 1) : 1'($urandom);

      // Prep, two cycles ahead of the first shift_load
      next_cycle();
      prep        = 1'b1;
      pat_bits    = comp ? PAT_W'($urandom) : pack_pat(p != 0, first, last, interval);
      unload_mask = (p == 0 || comp) ? garbage_word() : masks[interval];
      next_cycle();

      for (int s = 0; s < len; s++) begin
        next_cycle();
        shift_load = 1'b1;
        sample = '0;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if ((p == 0 && !comp) || masks[interval][c] || s >= chain_length(c)) begin
            cut_so[c] = garbage_bit();
          end else begin
            sample[c] = 1'($urandom);
            cut_so[c] = sample[c];
          end
        end
        if (p != 0 && s == len - 1 && x_chain >= 0) begin
          cut_so[x_chain] = 1'bx;
          expect_x = 1'b1;
        end
        if (p != 0 || comp) begin
          sample_cycle.push_back(cycle + 1);
          sample_value.push_back(sample);
          sample_any.push_back(p != 0 && s == len - 1 && x_chain >= 0);
        end
        if (p != 0 && !comp) begin
          if (s == 0 && first) model = '0;
          model = misr_step(model, sample);
          if (s == len - 1 && last && x_chain < 0) begin
            expected_cycle.push_back(cycle + 2);
            expected_interval.push_back(3'(interval));
            expected_value.push_back(model);
          end
        end
        taken++;
        if (taken == stop_after) begin
          if (reset_at_stop) begin
            next_cycle();
            #2 rst_n = 1'b0;
            drop_expected();
            repeat (3) begin
              next_cycle();
              if (sig_valid !== 1'b0 || sig_value !== '0) error("outputs not cleared in reset");
            end
            rst_n = 1'b1;
          end
          repeat (12) next_cycle();
          return;
        end
        if (s < len - 1) repeat (div - 1) next_cycle();
      end
      if (p < total) repeat (div + window - 3) next_cycle();
    end
    repeat (12) next_cycle();
  endtask

  function automatic int random_len();
    case ($urandom_range(
        0, 5
    ))
      0: return 1;
      1: return 256;
      2: return $urandom_range(1, 8);
      3: return $urandom_range(250, 256);
      default: return $urandom_range(1, 256);
    endcase
  endfunction

  task automatic random_run(int stop_mode, bit comp);
    int intervals;
    int patterns;
    int len;
    int div;
    int stop_after;
    intervals = $urandom_range(1, 8);
    patterns = $urandom_range(1, 4);
    len = random_len();
    div = ($urandom_range(0, 7) == 0) ? $urandom_range(2, 16) : $urandom_range(2, 4);
    if (len * intervals * patterns * div > 40000) intervals = 1;
    stop_after = -1;
    if (stop_mode != 0) stop_after = $urandom_range(1, (intervals * patterns + 1) * len);
    run(intervals, patterns, len, div, $urandom_range(9, 30), stop_after, stop_mode == 2, -1, comp);
  endtask

  initial begin
    int num_runs;
    int seed;
    x_mode = 1'b0;
`ifdef LB_X_MODE
    x_mode = 1'b1;
`endif
    if (!$value$plusargs("runs=%d", num_runs)) num_runs = 60;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    signatures = 0;
    samples = 0;
    compressed_runs = 0;
    runs = 0;
    compressed = 1'b0;
    comp_mask = '0;
    expect_x = 1'b0;
    saw_x = 1'b0;
    rst_n = 1'b0;
    prep = 1'b0;
    shift_load = 1'b0;
    cut_so = '0;
    pat_bits = '0;
    unload_mask = '0;
    shift_len = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Shortest and longest unloads
    for (int k = 1; k <= 8; k++) run(k, 1, 1, 2, 9, -1, 1'b0, -1);
    run(8, 2, 256, 2, 24, -1, 1'b0, -1);
    run(3, 3, 2, 3, 9, -1, 1'b0, -1);

    // Kill right after the last sample of an interval, then a clean restart
    run(2, 2, 10, 2, 12, 30, 1'b0, -1);
    run(2, 2, 10, 2, 12, 29, 1'b0, -1);
    run(3, 1, 7, 4, 12, -1, 1'b0, -1);

    // Reset in the cycle after the last sample drops the pending signature
    run(2, 1, 5, 2, 12, 10, 1'b1, -1);
    run(2, 2, 16, 3, 12, -1, 1'b0, -1);

    for (int r = 0; r < num_runs; r++) begin
      random_run((r % 5 == 3) ? 1 : (r % 7 == 5) ? 2 : 0, r % 3 == 1);
    end

    // Compressed runs, then a weighted run with an interval that starts clean
    run(2, 2, 9, 3, 12, -1, 1'b0, -1, 1'b1);
    run(1, 1, 256, 3, 12, -1, 1'b0, -1, 1'b1);
    run(2, 2, 5, 4, 12, -1, 1'b0, -1);

    // An unmasked X must reach the MISR, which shows that the X checks bite
    if (x_mode) begin
      run(1, 1, 4, 2, 12, -1, 1'b0, 0);
      if (!saw_x) error("an unmasked X did not reach the MISR");
    end

    repeat (10) next_cycle();
    if (expected_cycle.size() != 0)
      error($sformatf("%0d signatures missing", expected_cycle.size()));
    if (sample_cycle.size() != 0) error($sformatf("%0d samples missing", sample_cycle.size()));
    $display(
        "lb_cmp_tb: %0d runs (%0d compressed), %0d signatures and %0d samples checked, %0d errors",
        runs, compressed_runs, signatures, samples, errors);
    if (errors == 0 && signatures > 0 && compressed_runs > 0) begin
      $display("RESULT: ok");
      $finish;
    end else begin
      $display("RESULT: failed");
      $fatal(1);
    end
  end

endmodule
