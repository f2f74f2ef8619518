// lb_acc unit testbench: the default configuration, one whose POST program
// differs in every field, so that reset values cannot match by accident, and
// that program again in the manufacturing build
`timescale 1ns / 1ps

module lb_acc_tb
  import lb_pkg::*;
;

  function automatic lb_cfg_t custom_cfg();
    lb_cfg_t cfg;
    cfg                     = LB_CFG_DEFAULT;
    cfg.post_enable         = 1'b0;
    cfg.post.shift_len      = 9'd137;
    cfg.post.shift_div      = 5'd11;
    cfg.post.window         = 8'd201;
    cfg.post.core_pulses    = 2'd3;
    cfg.post.half_pulses    = 2'd2;
    cfg.post.stagger        = 4'd9;
    cfg.post.se_lead        = 4'd7;
    cfg.post.se_trail       = 4'd5;
    cfg.post.se_settle      = 4'd3;
    cfg.post.so_release     = 4'd6;
    cfg.post.patterns       = 16'hA5C3;
    cfg.post.intervals      = 4'd5;
    cfg.post.hold_density   = 4'd13;
    cfg.post.hold_enable    = 32'h9E37_79B9;
    cfg.post.run_length     = {16'h1111, 16'h2222, 16'h0300, 16'h4004};
    cfg.post.rereset        = 8'd77;
    cfg.post.iso_hold       = 8'd200;
    cfg.post.grant_timeout  = 24'hABCDEF;
    cfg.post.retry_delay    = 24'h123456;
    cfg.post.timer_prescale = 16'hBEEF;
    cfg.post.timer_period   = 32'hCAFE_F00D;
    cfg.post.period_enable  = 1'b1;
    cfg.post.compactor_mask = 32'h0F0F_00FF;
    for (int k = 0; k < NUM_INTERVALS; k++) begin
      cfg.post.seed[k]      = {32'h1357_9BDF ^ 32'(k * 32'h0101_0101), 32'h2468_ACE0 + 32'(k)};
      cfg.post.hold_seed[k] = 16'h8000 | 16'(k * 16'h0123);
      cfg.post.x_mask[k]    = 32'h8421_0000 | 32'(k * 32'h11);
      cfg.post.golden[k]    = {32'hFEDC_BA98 - 32'(k), 32'h0F1E_2D3C ^ 32'(k << 8)};
    end
    for (int s = 0; s < NUM_WSETS; s++) begin
      for (int b = 0; b < WCODE_W; b++) begin
        cfg.post.weight_plane[s][b] = 32'h0100_0001 * 32'(s * 4 + b + 1);
      end
    end
    return cfg;
  endfunction

  function automatic lb_cfg_t mfg_cfg();
    lb_cfg_t cfg;
    cfg                 = custom_cfg();
    cfg.mfg             = 1'b1;
    cfg.post.compressed = 1'b1;
    return cfg;
  endfunction

  localparam lb_cfg_t CUSTOM_CFG = custom_cfg();
  localparam lb_cfg_t MFG_CFG = mfg_cfg();

  logic done_default;
  logic done_custom;
  logic done_mfg;
  int   errors_default;
  int   errors_custom;
  int   errors_mfg;
  int   checks_default;
  int   checks_custom;
  int   checks_mfg;

  lb_acc_bench #(
      .CFG (LB_CFG_DEFAULT),
      .NAME("default")
  ) u_default (
      .done  (done_default),
      .errors(errors_default),
      .checks(checks_default)
  );

  lb_acc_bench #(
      .CFG (CUSTOM_CFG),
      .NAME("custom")
  ) u_custom (
      .done  (done_custom),
      .errors(errors_custom),
      .checks(checks_custom)
  );

  lb_acc_bench #(
      .CFG (MFG_CFG),
      .NAME("mfg")
  ) u_mfg (
      .done  (done_mfg),
      .errors(errors_mfg),
      .checks(checks_mfg)
  );

  initial begin
    #1;
    wait (done_default && done_custom && done_mfg);
    $display("lb_acc_tb: %0d checks, %0d errors", checks_default + checks_custom + checks_mfg,
             errors_default + errors_custom + errors_mfg);
    if (errors_default + errors_custom + errors_mfg == 0 && checks_default > 0 && checks_custom > 0
        && checks_mfg > 0) begin
      $display("RESULT: ok");
      $finish;
    end else begin
      $display("RESULT: failed");
      $fatal(1);
    end
  end

  initial begin
    #20ms;
    $display("RESULT: time-out");
    $fatal(1);
  end

endmodule
