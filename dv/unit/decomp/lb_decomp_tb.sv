// Unit testbench of compressed scan: three chips with different chain lengths side by side

// The clock and the cycle count start from declaration values
/* verilator lint_off PROCASSINIT */
module lb_decomp_tb;
  import lb_pkg::*;

  localparam longint MAX_CYCLES = 2_000_000;

  // Chain lengths from a fixed linear congruential sequence, between low and high
  function automatic lb_cfg_t make_cfg(input int unsigned seed, input int low, input int high);
    lb_cfg_t cfg = LB_CFG_DEFAULT;
    int unsigned state = seed;
    cfg.mfg = 1'b1;
    cfg.post_enable = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      cfg.chain_length[c] = LEN_W'(low + int'((state >> 8) % unsigned'(high - low + 1)));
    end
    cfg.chain_length[seed%NUM_CHAINS] = LEN_W'(high);
    cfg.chain_length[(seed+7)%NUM_CHAINS] = LEN_W'(low);
    return cfg;
  endfunction

  localparam lb_cfg_t CFG_SHORT = make_cfg(5, 1, 9);
  localparam lb_cfg_t CFG_MIXED = make_cfg(17, 2, 40);
  localparam lb_cfg_t CFG_LONG = make_cfg(29, 200, 256);

  logic   clk = 1'b0;
  logic   short_finished;
  logic   mixed_finished;
  logic   long_finished;
  int     short_errors;
  int     mixed_errors;
  int     long_errors;
  longint cycles = 0;

  always #5 clk = ~clk;

  lb_decomp_env #(
      .CFG (CFG_SHORT),
      .SEED(3),
      .RUNS(120),
      .NAME("short")
  ) u_env_short (
      .clk     (clk),
      .finished(short_finished),
      .errors  (short_errors)
  );

  lb_decomp_env #(
      .CFG (CFG_MIXED),
      .SEED(41),
      .RUNS(60),
      .NAME("mixed")
  ) u_env_mixed (
      .clk     (clk),
      .finished(mixed_finished),
      .errors  (mixed_errors)
  );

  lb_decomp_env #(
      .CFG         (CFG_LONG),
      .SEED        (77),
      .RUNS        (12),
      .MAX_PATTERNS(2),
      .NAME        ("long")
  ) u_env_long (
      .clk     (clk),
      .finished(long_finished),
      .errors  (long_errors)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (short_finished && mixed_finished && long_finished) begin
      if (short_errors == 0 && mixed_errors == 0 && long_errors == 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end else if (cycles > MAX_CYCLES) begin
      $display("time-out after %0d cycles", cycles);
      $display("FAIL");
      $finish;
    end
  end

endmodule
/* verilator lint_on PROCASSINIT */
