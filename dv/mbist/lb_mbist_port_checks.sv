// Port rules of lb_mbist_top as concurrent assertions
module lb_mbist_port_checks
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    localparam int unsigned NUM_MEMS = int'(CFG.num_mems)
) (
    input logic                                   clk,
    input longint unsigned                        edge_count,
    input logic                                   rst_n,
    input logic              [      NUM_MEMS-1:0] fn_rst_n,
    input lb_mbist_apb_req_t                      apb_req,
    input lb_mbist_apb_rsp_t                      apb_rsp,
    input logic                                   busy,
    input logic                                   irq,
    input lb_mbist_fn_req_t  [      NUM_MEMS-1:0] fn_req,
    input lb_mbist_fn_rsp_t  [      NUM_MEMS-1:0] fn_rsp
);
  import lb_mbist_tb_pkg::lb_mbist_report;

  bit armed;

  initial armed = 1'b0;

  // The block starts unreset, so the rules hold from the first reset on
  always @(negedge rst_n) armed <= 1'b1;

  // PREADY is high except while rst_n is asserted
  pready_high :
  assert property (@(posedge clk) disable iff (!armed) apb_rsp.pready == rst_n)
  else lb_mbist_report::error(edge_count, "PREADY differs from rst_n");

  no_busy_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !busy)
  else lb_mbist_report::error(edge_count, "busy high while rst_n is asserted");

  // A start clears DONE before busy rises, so irq never shows while busy
  no_irq_while_busy :
  assert property (@(posedge clk) disable iff (!armed) busy |-> !irq)
  else lb_mbist_report::error(edge_count, "irq high while busy");

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    not_ready_in_reset :
    assert property (@(posedge clk) disable iff (!armed) !fn_rst_n[m] |-> !fn_rsp[m].ready)
    else lb_mbist_report::error(edge_count, $sformatf("memory %0d ready while in reset", m));

    not_ready_after_reset :
    assert property (@(posedge clk) disable iff (!armed)
        !(fn_rst_n[m] && $past(fn_rst_n[m], 1) && $past(fn_rst_n[m], 2) && $past(fn_rst_n[m], 3))
        |-> !fn_rsp[m].ready)
    else lb_mbist_report::error(edge_count, $sformatf("memory %0d ready in the first three cycles after its reset",
                                                      m));

    rvalid_after_read :
    assert property (@(posedge clk) disable iff (!armed)
        fn_rsp[m].rvalid |-> $past(fn_req[m].valid && fn_rsp[m].ready && !fn_req[m].write, FN_READ_LAT))
    else lb_mbist_report::error(edge_count, $sformatf("memory %0d rvalid without a read %0d cycles before",
                                                      m, FN_READ_LAT));
  end

endmodule
