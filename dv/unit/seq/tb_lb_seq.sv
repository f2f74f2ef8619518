// Unit testbench of lb_seq: POST, manufacturing and failing-POST builds side by side

// The clock and the cycle count start from declaration values
/* verilator lint_off PROCASSINIT */
module tb_lb_seq;
  import lb_pkg::*;

  localparam longint MAX_CYCLES = 3_000_000;

  // Unequal chains, the longest sets the shortest legal shift
  function automatic lb_cfg_t make_cfg(input bit mfg);
    lb_cfg_t cfg = LB_CFG_DEFAULT;
    cfg.mfg = mfg;
    cfg.post_enable = !mfg;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cfg.chain_length[c] = mfg ? ((c == 3) ? 9'd9 : 9'd7) : LEN_W'(4 + (c * 5) % 9);
    end
    cfg.x_source_chains = mfg ? 32'h8000_0001 : 32'h0000_0F00;
    cfg.post.shift_len = mfg ? 9'd9 : 9'd12;
    cfg.post.shift_div = mfg ? 5'd4 : 5'd2;
    cfg.post.window = mfg ? 8'd15 : 8'd12;
    cfg.post.core_pulses = 2'd0;
    cfg.post.half_pulses = 2'd0;
    cfg.post.se_lead = 4'd2;
    cfg.post.se_trail = 4'd1;
    cfg.post.se_settle = 4'd1;
    cfg.post.so_release = 4'd1;
    cfg.post.patterns = 16'd2;
    cfg.post.intervals = 4'd3;
    cfg.post.run_length = {16'd0, 16'd0, 16'd1, 16'd2};
    cfg.post.rereset = 8'd4;
    cfg.post.iso_hold = 8'd3;
    cfg.post.retry_delay = 24'd37;
    cfg.post.timer_prescale = mfg ? 16'd2 : 16'd3;
    cfg.post.timer_period = mfg ? 32'd4 : 32'd5;
    cfg.post.period_enable = mfg;
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      cfg.post.x_mask[k] = cfg.x_source_chains;
      cfg.post.golden[k] = {32'h600D_0000 + 32'(k), 32'h5160_0000 + 32'(k)};
    end
    return cfg;
  endfunction

  localparam lb_cfg_t CFG_POST = make_cfg(1'b0);
  localparam lb_cfg_t CFG_MFG = make_cfg(1'b1);

  // A POST program that fails its check is not retried
  function automatic lb_cfg_t make_bad_post();
    lb_cfg_t cfg = make_cfg(1'b0);
    cfg.post.compressed = 1'b1;
    return cfg;
  endfunction

  localparam lb_cfg_t CFG_BAD_POST = make_bad_post();

  logic   clk = 1'b0;
  logic   post_finished;
  logic   mfg_finished;
  logic   bad_post_finished;
  int     post_errors;
  int     mfg_errors;
  int     bad_post_errors;
  longint cycles = 0;

  always #5 clk = ~clk;

  lb_seq_env #(
      .CFG (CFG_POST),
      .SEED(11),
      .NAME("post")
  ) u_env_post (
      .clk     (clk),
      .finished(post_finished),
      .errors  (post_errors)
  );

  lb_seq_env #(
      .CFG (CFG_MFG),
      .SEED(23),
      .NAME("mfg")
  ) u_env_mfg (
      .clk     (clk),
      .finished(mfg_finished),
      .errors  (mfg_errors)
  );

  lb_seq_env #(
      .CFG        (CFG_BAD_POST),
      .SEED       (37),
      .RANDOM_RUNS(300),
      .NAME       ("bad_post")
  ) u_env_bad_post (
      .clk     (clk),
      .finished(bad_post_finished),
      .errors  (bad_post_errors)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (post_finished && mfg_finished && bad_post_finished) begin
      if (post_errors == 0 && mfg_errors == 0 && bad_post_errors == 0) $display("PASS");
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
