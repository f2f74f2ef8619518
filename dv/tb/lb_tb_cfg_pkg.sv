// Configuration of the field build on the testbench CUT
package lb_tb_cfg_pkg;
  import lb_pkg::*;

  `include "post_golden.svh"
  `include "post_weights.svh"

  localparam logic [STIM_MAX_W-1:0] STIM_SAFE = 32'h0000_0000;

  // The other tests start from an idle block, so only post_default is built with POST
`ifdef LB_TB_NO_POST
  localparam bit POST_ENABLE = 1'b0;
`else
  localparam bit POST_ENABLE = 1'b1;
`endif

  // The short build declares one-cell chains, so that every L from 1 up passes the check.
  // The CUT still shifts its real chains, and only sample 0 of each unload is absorbed.
  function automatic logic [NUM_CHAINS-1:0][LEN_W-1:0] cut_chain_lengths();
    logic [NUM_CHAINS-1:0][LEN_W-1:0] lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = LEN_W'(lb_tb_cut_pkg::chain_length(c));
`ifdef LB_TB_SHORT_CHAINS
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = LEN_W'(1);
`endif
    return lengths;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] cut_x_sources();
    return lb_tb_cut_pkg::X_SOURCE_CHAINS;
  endfunction

  // Weight sets and schedule from dv/program/select_weights.py
  function automatic logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] post_weight_planes();
    logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] planes;
    for (int s = 0; s < NUM_WSETS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int b = 0; b < WCODE_W; b++) planes[s][b][c] = POST_WEIGHT_CODES[s][c][b];
      end
    end
    return planes;
  endfunction

  // POST: the default program of the specification with 4 core and 4 half pulses, which
  // fit the 24-cycle window with SE_LEAD 3 and SE_TRAIL 2 (W_min is 24). The schedule gives
  // every set a quarter of each interval, so the switch back to set 0 falls on a reseed.
  function automatic lb_prog_t post_program();
    lb_prog_t prog;
    prog = LB_PROG_DEFAULT;
    prog.shift_len = 9'd256;
    prog.shift_div = 5'd4;
    prog.window = 8'd24;
    prog.core_pulses = 2'd3;
    prog.half_pulses = 2'd3;
    prog.se_lead = 4'd3;
    prog.se_trail = 4'd2;
    prog.patterns = 16'd512;
    prog.intervals = 4'd8;
    prog.hold_density = 4'd13;
    prog.hold_enable = '1;
    prog.run_length = POST_RUN_LENGTH;
    prog.rereset = 8'd16;
    prog.iso_hold = 8'd16;
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = cut_x_sources();
    prog.weight_plane = post_weight_planes();
    prog.golden = POST_GOLDEN;
`ifdef LB_TB_POST_REFUSED
    prog.shift_div = 5'd1;
`endif
    return prog;
  endfunction

  localparam lb_cfg_t CFG = '{
      mfg: 1'b0,
      post_enable: POST_ENABLE,
      chain_length: cut_chain_lengths(),
      x_source_chains: cut_x_sources(),
      stim_width: 8'(lb_tb_cut_pkg::STIM_W),
      stim_safe: STIM_SAFE,
      idcode: 32'h1B15_7A01,
      post: post_program()
  };

endpackage
