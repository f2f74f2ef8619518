// Pins of lb_mbist_top as the testbench classes see them, sized for the largest configuration
interface lb_mbist_tb_if;
  import lb_mbist_pkg::*;
  import lb_mbist_tb_pkg::*;

  logic                                  clk;
  longint unsigned                       edge_count;
  logic                                  rst_n;
  logic              [MAX_MEMS-1:0]      fn_rst_n;
  lb_mbist_apb_req_t                     apb_req;
  lb_mbist_apb_rsp_t                     apb_rsp;
  logic                                  start;
  logic                                  busy;
  logic                                  irq;
  lb_mbist_fn_req_t  [MAX_MEMS-1:0]      fn_req;
  lb_mbist_fn_rsp_t  [MAX_MEMS-1:0]      fn_rsp;

  // Counts of the testbench's own run events
  int unsigned                           notes[NUM_NOTES];
endinterface
