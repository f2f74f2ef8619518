// Synthesized lb_field on the CUT model: the POST program of the netlist, checked by the model
module lb_gls_top;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;

  // make synth builds lb_field with its default configuration, so that is what the model gets
  localparam lb_cfg_t CFG = LB_CFG_DEFAULT;
  localparam int unsigned STIM_W = int'(CFG.stim_width);

  logic                         clk;
  logic                         clk_half;
  logic                         half_phase;
  longint unsigned              edge_count;
  logic                         rst_n;
  logic                         reset_applied;

  apb_req_t                     apb_req;
  apb_rsp_t                     apb_rsp;
  logic                         irq;
  logic                         pmu_req;
  logic                         pmu_gnt;
  logic                         pmu_abort;
  cut_req_t                     cut_req;
  cut_rsp_t                     cut_rsp;
  logic            [      31:0] cut_so;
  logic            [STIM_W-1:0] stim_in;
  logic            [STIM_W-1:0] stim_out;
  logic                         iso_active;
  logic                         fail_lock;
  int unsigned                  window_pulses;

  lb_tb_clock u_clock (
      .clk       (clk),
      .clk_half  (clk_half),
      .half_phase(half_phase),
      .edge_count(edge_count)
  );

  initial begin
    rst_n = 1'b1;
    reset_applied = 1'b0;
  end

  // Netlist
  assign cut_rsp.half_phase = half_phase;
  assign cut_rsp.so = cut_so;

  lb_field dut (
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

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim_in)
  );

  lb_tb_apb_bfm u_apb (
      .clk       (clk),
      .edge_count(edge_count),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp)
  );

  lb_tb_pmu u_pmu (
      .clk       (clk),
      .edge_count(edge_count),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort)
  );

  // Invariants
  lb_tb_checks #(
      .STIM_W   (STIM_W),
      .STIM_SAFE(CFG.stim_safe[STIM_W-1:0])
  ) u_checks (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (reset_applied),
      .cut_req      (cut_req),
      .half_phase   (half_phase),
      .iso_active   (iso_active),
      .stim_in      (stim_in),
      .stim_out     (stim_out),
      .window_pulses(window_pulses),
      .pmu_req      (pmu_req)
  );

  lb_prog_t timing_prog;
  logic     timing_active;

  initial begin
    timing_prog = '0;
    timing_active = 1'b0;
  end

  always @(negedge clk) begin
    if (sb != null) begin
      timing_prog = sb.armed_program();
      timing_active = reset_applied && sb.state == SB_RUN;
    end
  end

  lb_tb_timing_checks u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (timing_active),
      .kill      (pmu_abort || !pmu_gnt),
      .cut_req   (cut_req),
      .half_phase(half_phase),
      .prog      (timing_prog)
  );

  // Signature strobe of lb_cmp, read from its flops by their synthesized names. The flops
  // have inverted outputs only.
  logic                  sig_valid;
  logic [INTERVAL_W-1:0] sig_interval;
  logic [    MISR_W-1:0] sig_value;

  assign sig_valid = ~dut.\u_core.u_cmp.sig_valid$_DFF_PN0_ .QN;
  assign sig_interval[0] = ~dut.\u_core.u_cmp.sig_interval[0]$_DFFE_PN0P_ .QN;
  assign sig_interval[1] = ~dut.\u_core.u_cmp.sig_interval[1]$_DFFE_PN0P_ .QN;
  assign sig_interval[2] = ~dut.\u_core.u_cmp.sig_interval[2]$_DFFE_PN0P_ .QN;
  assign sig_value[0] = ~dut.\u_core.u_cmp.sig_value[0]$_DFFE_PN0P_ .QN;
  assign sig_value[1] = ~dut.\u_core.u_cmp.sig_value[1]$_DFFE_PN0P_ .QN;
  assign sig_value[2] = ~dut.\u_core.u_cmp.sig_value[2]$_DFFE_PN0P_ .QN;
  assign sig_value[3] = ~dut.\u_core.u_cmp.sig_value[3]$_DFFE_PN0P_ .QN;
  assign sig_value[4] = ~dut.\u_core.u_cmp.sig_value[4]$_DFFE_PN0P_ .QN;
  assign sig_value[5] = ~dut.\u_core.u_cmp.sig_value[5]$_DFFE_PN0P_ .QN;
  assign sig_value[6] = ~dut.\u_core.u_cmp.sig_value[6]$_DFFE_PN0P_ .QN;
  assign sig_value[7] = ~dut.\u_core.u_cmp.sig_value[7]$_DFFE_PN0P_ .QN;
  assign sig_value[8] = ~dut.\u_core.u_cmp.sig_value[8]$_DFFE_PN0P_ .QN;
  assign sig_value[9] = ~dut.\u_core.u_cmp.sig_value[9]$_DFFE_PN0P_ .QN;
  assign sig_value[10] = ~dut.\u_core.u_cmp.sig_value[10]$_DFFE_PN0P_ .QN;
  assign sig_value[11] = ~dut.\u_core.u_cmp.sig_value[11]$_DFFE_PN0P_ .QN;
  assign sig_value[12] = ~dut.\u_core.u_cmp.sig_value[12]$_DFFE_PN0P_ .QN;
  assign sig_value[13] = ~dut.\u_core.u_cmp.sig_value[13]$_DFFE_PN0P_ .QN;
  assign sig_value[14] = ~dut.\u_core.u_cmp.sig_value[14]$_DFFE_PN0P_ .QN;
  assign sig_value[15] = ~dut.\u_core.u_cmp.sig_value[15]$_DFFE_PN0P_ .QN;
  assign sig_value[16] = ~dut.\u_core.u_cmp.sig_value[16]$_DFFE_PN0P_ .QN;
  assign sig_value[17] = ~dut.\u_core.u_cmp.sig_value[17]$_DFFE_PN0P_ .QN;
  assign sig_value[18] = ~dut.\u_core.u_cmp.sig_value[18]$_DFFE_PN0P_ .QN;
  assign sig_value[19] = ~dut.\u_core.u_cmp.sig_value[19]$_DFFE_PN0P_ .QN;
  assign sig_value[20] = ~dut.\u_core.u_cmp.sig_value[20]$_DFFE_PN0P_ .QN;
  assign sig_value[21] = ~dut.\u_core.u_cmp.sig_value[21]$_DFFE_PN0P_ .QN;
  assign sig_value[22] = ~dut.\u_core.u_cmp.sig_value[22]$_DFFE_PN0P_ .QN;
  assign sig_value[23] = ~dut.\u_core.u_cmp.sig_value[23]$_DFFE_PN0P_ .QN;
  assign sig_value[24] = ~dut.\u_core.u_cmp.sig_value[24]$_DFFE_PN0P_ .QN;
  assign sig_value[25] = ~dut.\u_core.u_cmp.sig_value[25]$_DFFE_PN0P_ .QN;
  assign sig_value[26] = ~dut.\u_core.u_cmp.sig_value[26]$_DFFE_PN0P_ .QN;
  assign sig_value[27] = ~dut.\u_core.u_cmp.sig_value[27]$_DFFE_PN0P_ .QN;
  assign sig_value[28] = ~dut.\u_core.u_cmp.sig_value[28]$_DFFE_PN0P_ .QN;
  assign sig_value[29] = ~dut.\u_core.u_cmp.sig_value[29]$_DFFE_PN0P_ .QN;
  assign sig_value[30] = ~dut.\u_core.u_cmp.sig_value[30]$_DFFE_PN0P_ .QN;
  assign sig_value[31] = ~dut.\u_core.u_cmp.sig_value[31]$_DFFE_PN0P_ .QN;
  assign sig_value[32] = ~dut.\u_core.u_cmp.sig_value[32]$_DFFE_PN0P_ .QN;
  assign sig_value[33] = ~dut.\u_core.u_cmp.sig_value[33]$_DFFE_PN0P_ .QN;
  assign sig_value[34] = ~dut.\u_core.u_cmp.sig_value[34]$_DFFE_PN0P_ .QN;
  assign sig_value[35] = ~dut.\u_core.u_cmp.sig_value[35]$_DFFE_PN0P_ .QN;
  assign sig_value[36] = ~dut.\u_core.u_cmp.sig_value[36]$_DFFE_PN0P_ .QN;
  assign sig_value[37] = ~dut.\u_core.u_cmp.sig_value[37]$_DFFE_PN0P_ .QN;
  assign sig_value[38] = ~dut.\u_core.u_cmp.sig_value[38]$_DFFE_PN0P_ .QN;
  assign sig_value[39] = ~dut.\u_core.u_cmp.sig_value[39]$_DFFE_PN0P_ .QN;
  assign sig_value[40] = ~dut.\u_core.u_cmp.sig_value[40]$_DFFE_PN0P_ .QN;
  assign sig_value[41] = ~dut.\u_core.u_cmp.sig_value[41]$_DFFE_PN0P_ .QN;
  assign sig_value[42] = ~dut.\u_core.u_cmp.sig_value[42]$_DFFE_PN0P_ .QN;
  assign sig_value[43] = ~dut.\u_core.u_cmp.sig_value[43]$_DFFE_PN0P_ .QN;
  assign sig_value[44] = ~dut.\u_core.u_cmp.sig_value[44]$_DFFE_PN0P_ .QN;
  assign sig_value[45] = ~dut.\u_core.u_cmp.sig_value[45]$_DFFE_PN0P_ .QN;
  assign sig_value[46] = ~dut.\u_core.u_cmp.sig_value[46]$_DFFE_PN0P_ .QN;
  assign sig_value[47] = ~dut.\u_core.u_cmp.sig_value[47]$_DFFE_PN0P_ .QN;
  assign sig_value[48] = ~dut.\u_core.u_cmp.sig_value[48]$_DFFE_PN0P_ .QN;
  assign sig_value[49] = ~dut.\u_core.u_cmp.sig_value[49]$_DFFE_PN0P_ .QN;
  assign sig_value[50] = ~dut.\u_core.u_cmp.sig_value[50]$_DFFE_PN0P_ .QN;
  assign sig_value[51] = ~dut.\u_core.u_cmp.sig_value[51]$_DFFE_PN0P_ .QN;
  assign sig_value[52] = ~dut.\u_core.u_cmp.sig_value[52]$_DFFE_PN0P_ .QN;
  assign sig_value[53] = ~dut.\u_core.u_cmp.sig_value[53]$_DFFE_PN0P_ .QN;
  assign sig_value[54] = ~dut.\u_core.u_cmp.sig_value[54]$_DFFE_PN0P_ .QN;
  assign sig_value[55] = ~dut.\u_core.u_cmp.sig_value[55]$_DFFE_PN0P_ .QN;
  assign sig_value[56] = ~dut.\u_core.u_cmp.sig_value[56]$_DFFE_PN0P_ .QN;
  assign sig_value[57] = ~dut.\u_core.u_cmp.sig_value[57]$_DFFE_PN0P_ .QN;
  assign sig_value[58] = ~dut.\u_core.u_cmp.sig_value[58]$_DFFE_PN0P_ .QN;
  assign sig_value[59] = ~dut.\u_core.u_cmp.sig_value[59]$_DFFE_PN0P_ .QN;
  assign sig_value[60] = ~dut.\u_core.u_cmp.sig_value[60]$_DFFE_PN0P_ .QN;
  assign sig_value[61] = ~dut.\u_core.u_cmp.sig_value[61]$_DFFE_PN0P_ .QN;
  assign sig_value[62] = ~dut.\u_core.u_cmp.sig_value[62]$_DFFE_PN0P_ .QN;
  assign sig_value[63] = ~dut.\u_core.u_cmp.sig_value[63]$_DFFE_PN0P_ .QN;

  // Monitor into the scoreboard
  lb_tb_scoreboard sb;
  lb_tb_obs_t      obs;

  initial begin
    sb = new(CFG);
    window_pulses = 0;
  end

  always @(negedge clk) begin
    obs.rst_n = rst_n;
    obs.cut = cut_req;
    obs.half_phase = half_phase;
    obs.so = cut_so;
    obs.pmu_req = pmu_req;
    obs.pmu_gnt = pmu_gnt;
    obs.pmu_abort = pmu_abort;
    obs.iso_active = iso_active;
    obs.fail_lock = fail_lock;
    obs.irq = irq;
    obs.sig_valid = sig_valid;
    obs.sig_interval = sig_interval;
    obs.sig_value = sig_value;
    if (reset_applied) sb.sample(edge_count, obs);
  end

  `include "lb_gls_post.svh"

endmodule
