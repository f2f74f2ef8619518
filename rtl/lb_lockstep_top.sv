// Reference integration of the lockstep comparator on a 32-bit data port
module lb_lockstep_top
  import lb_lockstep_pkg::*;
#(
    parameter lb_lockstep_cfg_t CFG = LB_LOCKSTEP_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Core resets
    input  logic core_reset_req,
    output logic main_rst_n,
    output logic chk_rst_n,

    // Main and checker cores
    input  lb_lockstep_bus_req_t main_req,
    input  lb_lockstep_side_t    main_side,
    output lb_lockstep_bus_rsp_t main_rsp,
    input  lb_lockstep_bus_req_t chk_req,
    input  lb_lockstep_side_t    chk_side,
    output lb_lockstep_bus_rsp_t chk_rsp,

    // System
    output lb_lockstep_bus_req_t sys_req,
    output lb_lockstep_side_t    sys_side,
    input  lb_lockstep_bus_rsp_t sys_rsp,

    // Error pair
    output logic err,
    output logic err_n,

    input  lb_lockstep_apb_req_t apb_req,
    output lb_lockstep_apb_rsp_t apb_rsp
);

  lb_lockstep #(
      .CFG      (CFG),
      .req_t    (lb_lockstep_bus_req_t),
      .rsp_t    (lb_lockstep_bus_rsp_t),
      .side_t   (lb_lockstep_side_t),
      .apb_req_t(lb_lockstep_apb_req_t),
      .apb_rsp_t(lb_lockstep_apb_rsp_t)
  ) u_lockstep (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_reset_req(core_reset_req),
      .main_rst_n    (main_rst_n),
      .chk_rst_n     (chk_rst_n),
      .main_req      (main_req),
      .main_side     (main_side),
      .main_rsp      (main_rsp),
      .chk_req       (chk_req),
      .chk_side      (chk_side),
      .chk_rsp       (chk_rsp),
      .sys_req       (sys_req),
      .sys_side      (sys_side),
      .sys_rsp       (sys_rsp),
      .err           (err),
      .err_n         (err_n),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp)
  );

endmodule
