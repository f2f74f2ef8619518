// Synthesized lb_mfg under the module name that the manufacturing testbench instantiates
module lb_mfg
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    localparam int unsigned STIM_W = int'(CFG.stim_width)
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output logic     irq,

    output logic pmu_req,
    input  logic pmu_gnt,
    input  logic pmu_abort,

    output cut_req_t cut_req,
    input  cut_rsp_t cut_rsp,

    input  logic [STIM_W-1:0] stim_in,
    output logic [STIM_W-1:0] stim_out,
    output logic              iso_active,
    output logic              fail_lock,

    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    input  logic [NUM_CHANNELS-1:0] chan_in,
    output logic [NUM_CHANNELS-1:0] chan_out,
    output logic                    chan_strobe
);

  // The run script renames the netlist's module to lb_mfg_netlist
  lb_mfg_netlist u_netlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .irq        (irq),
      .pmu_req    (pmu_req),
      .pmu_gnt    (pmu_gnt),
      .pmu_abort  (pmu_abort),
      .cut_req    (cut_req),
      .cut_rsp    (cut_rsp),
      .stim_in    (stim_in),
      .stim_out   (stim_out),
      .iso_active (iso_active),
      .fail_lock  (fail_lock),
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .chan_in    (chan_in),
      .chan_out   (chan_out),
      .chan_strobe(chan_strobe)
  );

  // Signature strobe of lb_cmp where the testbench looks for it, read from the flops by
  // their synthesized names. The flops have inverted outputs only.
  if (1) begin : u_core
    logic                  sig_valid;
    logic [INTERVAL_W-1:0] sig_interval;
    logic [    MISR_W-1:0] sig_value;

    assign sig_valid = ~u_netlist.\u_core.u_cmp.sig_valid$_DFF_PN0_ .QN;
    assign sig_interval[0] = ~u_netlist.\u_core.u_cmp.sig_interval[0]$_DFFE_PN0P_ .QN;
    assign sig_interval[1] = ~u_netlist.\u_core.u_cmp.sig_interval[1]$_DFFE_PN0P_ .QN;
    assign sig_interval[2] = ~u_netlist.\u_core.u_cmp.sig_interval[2]$_DFFE_PN0P_ .QN;
    assign sig_value[0] = ~u_netlist.\u_core.u_cmp.sig_value[0]$_DFFE_PN0P_ .QN;
    assign sig_value[1] = ~u_netlist.\u_core.u_cmp.sig_value[1]$_DFFE_PN0P_ .QN;
    assign sig_value[2] = ~u_netlist.\u_core.u_cmp.sig_value[2]$_DFFE_PN0P_ .QN;
    assign sig_value[3] = ~u_netlist.\u_core.u_cmp.sig_value[3]$_DFFE_PN0P_ .QN;
    assign sig_value[4] = ~u_netlist.\u_core.u_cmp.sig_value[4]$_DFFE_PN0P_ .QN;
    assign sig_value[5] = ~u_netlist.\u_core.u_cmp.sig_value[5]$_DFFE_PN0P_ .QN;
    assign sig_value[6] = ~u_netlist.\u_core.u_cmp.sig_value[6]$_DFFE_PN0P_ .QN;
    assign sig_value[7] = ~u_netlist.\u_core.u_cmp.sig_value[7]$_DFFE_PN0P_ .QN;
    assign sig_value[8] = ~u_netlist.\u_core.u_cmp.sig_value[8]$_DFFE_PN0P_ .QN;
    assign sig_value[9] = ~u_netlist.\u_core.u_cmp.sig_value[9]$_DFFE_PN0P_ .QN;
    assign sig_value[10] = ~u_netlist.\u_core.u_cmp.sig_value[10]$_DFFE_PN0P_ .QN;
    assign sig_value[11] = ~u_netlist.\u_core.u_cmp.sig_value[11]$_DFFE_PN0P_ .QN;
    assign sig_value[12] = ~u_netlist.\u_core.u_cmp.sig_value[12]$_DFFE_PN0P_ .QN;
    assign sig_value[13] = ~u_netlist.\u_core.u_cmp.sig_value[13]$_DFFE_PN0P_ .QN;
    assign sig_value[14] = ~u_netlist.\u_core.u_cmp.sig_value[14]$_DFFE_PN0P_ .QN;
    assign sig_value[15] = ~u_netlist.\u_core.u_cmp.sig_value[15]$_DFFE_PN0P_ .QN;
    assign sig_value[16] = ~u_netlist.\u_core.u_cmp.sig_value[16]$_DFFE_PN0P_ .QN;
    assign sig_value[17] = ~u_netlist.\u_core.u_cmp.sig_value[17]$_DFFE_PN0P_ .QN;
    assign sig_value[18] = ~u_netlist.\u_core.u_cmp.sig_value[18]$_DFFE_PN0P_ .QN;
    assign sig_value[19] = ~u_netlist.\u_core.u_cmp.sig_value[19]$_DFFE_PN0P_ .QN;
    assign sig_value[20] = ~u_netlist.\u_core.u_cmp.sig_value[20]$_DFFE_PN0P_ .QN;
    assign sig_value[21] = ~u_netlist.\u_core.u_cmp.sig_value[21]$_DFFE_PN0P_ .QN;
    assign sig_value[22] = ~u_netlist.\u_core.u_cmp.sig_value[22]$_DFFE_PN0P_ .QN;
    assign sig_value[23] = ~u_netlist.\u_core.u_cmp.sig_value[23]$_DFFE_PN0P_ .QN;
    assign sig_value[24] = ~u_netlist.\u_core.u_cmp.sig_value[24]$_DFFE_PN0P_ .QN;
    assign sig_value[25] = ~u_netlist.\u_core.u_cmp.sig_value[25]$_DFFE_PN0P_ .QN;
    assign sig_value[26] = ~u_netlist.\u_core.u_cmp.sig_value[26]$_DFFE_PN0P_ .QN;
    assign sig_value[27] = ~u_netlist.\u_core.u_cmp.sig_value[27]$_DFFE_PN0P_ .QN;
    assign sig_value[28] = ~u_netlist.\u_core.u_cmp.sig_value[28]$_DFFE_PN0P_ .QN;
    assign sig_value[29] = ~u_netlist.\u_core.u_cmp.sig_value[29]$_DFFE_PN0P_ .QN;
    assign sig_value[30] = ~u_netlist.\u_core.u_cmp.sig_value[30]$_DFFE_PN0P_ .QN;
    assign sig_value[31] = ~u_netlist.\u_core.u_cmp.sig_value[31]$_DFFE_PN0P_ .QN;
    assign sig_value[32] = ~u_netlist.\u_core.u_cmp.sig_value[32]$_DFFE_PN0P_ .QN;
    assign sig_value[33] = ~u_netlist.\u_core.u_cmp.sig_value[33]$_DFFE_PN0P_ .QN;
    assign sig_value[34] = ~u_netlist.\u_core.u_cmp.sig_value[34]$_DFFE_PN0P_ .QN;
    assign sig_value[35] = ~u_netlist.\u_core.u_cmp.sig_value[35]$_DFFE_PN0P_ .QN;
    assign sig_value[36] = ~u_netlist.\u_core.u_cmp.sig_value[36]$_DFFE_PN0P_ .QN;
    assign sig_value[37] = ~u_netlist.\u_core.u_cmp.sig_value[37]$_DFFE_PN0P_ .QN;
    assign sig_value[38] = ~u_netlist.\u_core.u_cmp.sig_value[38]$_DFFE_PN0P_ .QN;
    assign sig_value[39] = ~u_netlist.\u_core.u_cmp.sig_value[39]$_DFFE_PN0P_ .QN;
    assign sig_value[40] = ~u_netlist.\u_core.u_cmp.sig_value[40]$_DFFE_PN0P_ .QN;
    assign sig_value[41] = ~u_netlist.\u_core.u_cmp.sig_value[41]$_DFFE_PN0P_ .QN;
    assign sig_value[42] = ~u_netlist.\u_core.u_cmp.sig_value[42]$_DFFE_PN0P_ .QN;
    assign sig_value[43] = ~u_netlist.\u_core.u_cmp.sig_value[43]$_DFFE_PN0P_ .QN;
    assign sig_value[44] = ~u_netlist.\u_core.u_cmp.sig_value[44]$_DFFE_PN0P_ .QN;
    assign sig_value[45] = ~u_netlist.\u_core.u_cmp.sig_value[45]$_DFFE_PN0P_ .QN;
    assign sig_value[46] = ~u_netlist.\u_core.u_cmp.sig_value[46]$_DFFE_PN0P_ .QN;
    assign sig_value[47] = ~u_netlist.\u_core.u_cmp.sig_value[47]$_DFFE_PN0P_ .QN;
    assign sig_value[48] = ~u_netlist.\u_core.u_cmp.sig_value[48]$_DFFE_PN0P_ .QN;
    assign sig_value[49] = ~u_netlist.\u_core.u_cmp.sig_value[49]$_DFFE_PN0P_ .QN;
    assign sig_value[50] = ~u_netlist.\u_core.u_cmp.sig_value[50]$_DFFE_PN0P_ .QN;
    assign sig_value[51] = ~u_netlist.\u_core.u_cmp.sig_value[51]$_DFFE_PN0P_ .QN;
    assign sig_value[52] = ~u_netlist.\u_core.u_cmp.sig_value[52]$_DFFE_PN0P_ .QN;
    assign sig_value[53] = ~u_netlist.\u_core.u_cmp.sig_value[53]$_DFFE_PN0P_ .QN;
    assign sig_value[54] = ~u_netlist.\u_core.u_cmp.sig_value[54]$_DFFE_PN0P_ .QN;
    assign sig_value[55] = ~u_netlist.\u_core.u_cmp.sig_value[55]$_DFFE_PN0P_ .QN;
    assign sig_value[56] = ~u_netlist.\u_core.u_cmp.sig_value[56]$_DFFE_PN0P_ .QN;
    assign sig_value[57] = ~u_netlist.\u_core.u_cmp.sig_value[57]$_DFFE_PN0P_ .QN;
    assign sig_value[58] = ~u_netlist.\u_core.u_cmp.sig_value[58]$_DFFE_PN0P_ .QN;
    assign sig_value[59] = ~u_netlist.\u_core.u_cmp.sig_value[59]$_DFFE_PN0P_ .QN;
    assign sig_value[60] = ~u_netlist.\u_core.u_cmp.sig_value[60]$_DFFE_PN0P_ .QN;
    assign sig_value[61] = ~u_netlist.\u_core.u_cmp.sig_value[61]$_DFFE_PN0P_ .QN;
    assign sig_value[62] = ~u_netlist.\u_core.u_cmp.sig_value[62]$_DFFE_PN0P_ .QN;
    assign sig_value[63] = ~u_netlist.\u_core.u_cmp.sig_value[63]$_DFFE_PN0P_ .QN;
  end

endmodule
