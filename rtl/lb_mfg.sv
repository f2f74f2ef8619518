// Manufacturing build: the field build plus the TAP, compressed scan and the
// interval signature store
module lb_mfg
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = '{
        1'b1,  // mfg
        LB_CFG_DEFAULT.post_enable,
        LB_CFG_DEFAULT.chain_length,
        LB_CFG_DEFAULT.x_source_chains,
        LB_CFG_DEFAULT.stim_width,
        LB_CFG_DEFAULT.stim_safe,
        LB_CFG_DEFAULT.idcode,
        LB_CFG_DEFAULT.post
    },
    parameter type apb_req_t = lb_pkg::apb_req_t,
    parameter type apb_rsp_t = lb_pkg::apb_rsp_t,
    parameter type cut_req_t = lb_pkg::cut_req_t,
    parameter type cut_rsp_t = lb_pkg::cut_rsp_t,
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

  if (!CFG.mfg) begin : g_cfg_check
    $fatal(1, "lb_mfg takes a manufacturing configuration (CFG.mfg = 1)");
  end

  lb_core #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .cut_req_t(cut_req_t),
      .cut_rsp_t(cut_rsp_t)
  ) u_core (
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

endmodule
