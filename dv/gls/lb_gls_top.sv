// Synthesized lb_field on the CUT model: the POST program of the netlist, checked by the model
module lb_gls_top;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;

  // make synth builds lb_field with its default configuration, so that is what the model gets
  localparam lb_cfg_t CFG = LB_CFG_DEFAULT;
  localparam int unsigned STIM_W = int'(CFG.stim_width);

  `include "lb_tb_harness.svh"

  // Netlist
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

  // Signature strobe of lb_cmp, read from its flops by their synthesized names. The flops
  // have inverted outputs only.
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

  `include "lb_gls_post.svh"

endmodule
