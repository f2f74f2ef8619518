// Field build on the testbench CUT's chains, with flat ports for the 4-state netlist run
module lb_xcheck_field
  import lb_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [    $bits(apb_req_t)-1:0] apb_req,
    output logic [    $bits(apb_rsp_t)-1:0] apb_rsp,
    output logic                          irq,
    output logic                          pmu_req,
    input  logic                          pmu_gnt,
    input  logic                          pmu_abort,
    output logic [    $bits(cut_req_t)-1:0] cut_req,
    input  logic [    $bits(cut_rsp_t)-1:0] cut_rsp,
    input  logic [lb_tb_cut_pkg::STIM_W-1:0] stim_in,
    output logic [lb_tb_cut_pkg::STIM_W-1:0] stim_out,
    output logic                          iso_active,
    output logic                          fail_lock
);

  `include "lb_xcheck_program.svh"

  function automatic logic [NUM_CHAINS-1:0][LEN_W-1:0] chain_lengths();
    logic [NUM_CHAINS-1:0][LEN_W-1:0] lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = LEN_W'(lb_tb_cut_pkg::chain_length(c));
    return lengths;
  endfunction

  // POST with the longest capture, the X sources masked in every interval and holding on
  function automatic lb_prog_t post_program();
    lb_prog_t prog;
    prog = LB_PROG_DEFAULT;
    prog.shift_len = LEN_W'(XCHECK_LEN);
    prog.shift_div = DIV_W'(XCHECK_DIV);
    prog.core_pulses = PULSE_W'(XCHECK_PULSES - 1);
    prog.half_pulses = PULSE_W'(XCHECK_PULSES - 1);
    prog.window = WINDOW_W'(XCHECK_WINDOW);
    prog.patterns = PATTERN_W'(XCHECK_PATTERNS);
    prog.intervals = 4'(XCHECK_INTERVALS);
    prog.hold_density = DENSITY_W'(XCHECK_DENSITY);
    prog.run_length[1] = 16'd2;
    for (int k = 0; k < NUM_INTERVALS; k++) prog.x_mask[k] = lb_tb_cut_pkg::X_SOURCE_CHAINS;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      prog.weight_plane[1][0][c] = c[0];
      prog.weight_plane[1][1][c] = c[1];
      prog.weight_plane[1][2][c] = c[2] & ~c[1] & ~c[0];
    end
    return prog;
  endfunction

  localparam lb_cfg_t CFG = '{
      mfg: 1'b0,
      post_enable: 1'b1,
      chain_length: chain_lengths(),
      x_source_chains: lb_tb_cut_pkg::X_SOURCE_CHAINS,
      stim_width: 8'(lb_tb_cut_pkg::STIM_W),
      stim_safe: '0,
      idcode: 32'h1B15_7A01,
      post: post_program()
  };

  lb_field #(
      .CFG(CFG)
  ) u_field (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq       (irq),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort),
      .cut_req   (cut_req),
      .cut_rsp   (cut_rsp),
      .stim_in   (stim_in),
      .stim_out  (stim_out),
      .iso_active(iso_active),
      .fail_lock (fail_lock)
  );

endmodule
