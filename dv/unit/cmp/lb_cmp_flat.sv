// lb_cmp with the testbench chain lengths and flat ports, so that the same
// testbench drives the RTL in Verilator and its Yosys netlist in Icarus
`include "lb_cmp_lengths.svh"

module lb_cmp_flat
  import lb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [     NUM_CHAINS-1:0] cut_so,
    input  logic                       shift_load,
    input  logic                       prep,
    input  logic [$bits(lb_pat_t)-1:0] pat_bits,
    input  logic [     NUM_CHAINS-1:0] unload_mask,
    input  logic [          LEN_W-1:0] shift_len,
    input  logic                       compressed,
    input  logic [     NUM_CHAINS-1:0] comp_mask,
    output logic                       sig_valid,
    output logic [     INTERVAL_W-1:0] sig_interval,
    output logic [         MISR_W-1:0] sig_value,
    output logic                       sample_valid,
    output logic [     NUM_CHAINS-1:0] sample_kept
);

  function automatic lb_cfg_t test_cfg();
    lb_cfg_t cfg;
    cfg              = LB_CFG_DEFAULT;
    cfg.chain_length = `LB_CMP_TEST_LENGTHS;
    return cfg;
  endfunction

  localparam lb_cfg_t TEST_CFG = test_cfg();

  lb_cmp #(
      .CFG(TEST_CFG)
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut_so      (cut_so),
      .shift_load  (shift_load),
      .prep        (prep),
      .pat         (lb_pat_t'(pat_bits)),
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

endmodule
