// Configuration of the manufacturing build on the testbench CUT
package lb_mfg_cfg_pkg;
  import lb_pkg::*;

  localparam logic [STIM_MAX_W-1:0] STIM_SAFE = 32'h0000_0000;
  localparam logic [31:0] IDCODE = 32'h2B15_7A03;

  // Only jtag_start, jtag_stopped_tck and gls_jtag are built with POST, the other tests
  // start from an idle block
`ifdef LB_MFG_POST
  localparam bit POST_ENABLE = 1'b1;
`else
  localparam bit POST_ENABLE = 1'b0;
`endif

  function automatic logic [NUM_CHAINS-1:0][LEN_W-1:0] cut_chain_lengths();
    logic [NUM_CHAINS-1:0][LEN_W-1:0] lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = LEN_W'(lb_tb_cut_pkg::chain_length(c));
    return lengths;
  endfunction

  function automatic logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] post_weight_planes();
    logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] planes;
    logic [WCODE_W-1:0] code;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int s = 0; s < NUM_WSETS; s++) begin
        code = s == 0 ? WEIGHT_1_2 : WCODE_W'((c + s) % 5);
        for (int b = 0; b < WCODE_W; b++) planes[s][b][c] = code[b];
      end
    end
    return planes;
  endfunction

  // A short POST (6 patterns in 2 intervals), so a reset is followed by a run of a few
  // thousand cycles. The grant timeout and retry delay are short for the retry cases.
  function automatic lb_prog_t post_program();
    lb_prog_t prog;
    prog = LB_PROG_DEFAULT;
    prog.shift_len = 9'd256;
    prog.shift_div = 5'd3;
    prog.window = 8'd24;
    prog.patterns = 16'd3;
    prog.intervals = 4'd2;
    prog.hold_density = 4'd6;
    prog.hold_enable = 32'h5A5A_F00F;
    prog.run_length[0] = 16'd1;
    prog.run_length[1] = 16'd2;
    prog.run_length[2] = 16'd0;
    prog.run_length[3] = 16'd1;
    prog.rereset = 8'd12;
    prog.iso_hold = 8'd10;
    prog.grant_timeout = 24'd3000;
    prog.retry_delay = 24'd8000;
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = lb_tb_cut_pkg::X_SOURCE_CHAINS;
    prog.weight_plane   = post_weight_planes();
    prog.compactor_mask = lb_tb_cut_pkg::X_SOURCE_CHAINS;
    return prog;
  endfunction

  localparam lb_cfg_t CFG = '{
      mfg: 1'b1,
      post_enable: POST_ENABLE,
      chain_length: cut_chain_lengths(),
      x_source_chains: lb_tb_cut_pkg::X_SOURCE_CHAINS,
      stim_width: 8'(lb_tb_cut_pkg::STIM_W),
      stim_safe: STIM_SAFE,
      idcode: IDCODE,
      post: post_program()
  };

endpackage
