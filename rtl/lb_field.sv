// Field build: APB, PMU handshake, POST and periodic test
module lb_field
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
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
    output logic              fail_lock
);

  // Manufacturing ports, unused in this build
  logic                    tdo;
  logic                    tdo_en;
  logic [NUM_CHANNELS-1:0] chan_out;
  logic                    chan_strobe;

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
      .tck        (1'b0),
      .trst_n     (1'b0),
      .tms        (1'b0),
      .tdi        (1'b0),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .chan_in    ('0),
      .chan_out   (chan_out),
      .chan_strobe(chan_strobe)
  );

`ifndef SYNTHESIS
  initial begin
    assert (CFG.mfg == 1'b0)
    else $fatal(1, "lb_field takes a field configuration");
  end
`endif

endmodule
