// APB4 requester with zero-wait-state expectations
module lb_tb_apb_bfm
  import lb_pkg::*;
(
    input  logic            clk,
    input  longint unsigned edge_count,
    output apb_req_t        apb_req,
    input  apb_rsp_t        apb_rsp
);
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned MAX_WAIT = 64;

  // Cycle of the last completed access phase
  longint unsigned access_cycle;
  int unsigned     wait_errors;

  initial begin
    apb_req = '0;
    wait_errors = 0;
  end

  // One transfer: setup in the next cycle, access in the one after. The response is
  // sampled at the falling edge of every access cycle.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int unsigned waits;
    @(posedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.pprot <= 3'b000;
    apb_req.paddr <= addr;
    apb_req.pwdata <= write ? wdata : '0;
    apb_req.pstrb <= write ? strb : '0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits == MAX_WAIT) begin
        $display("%0d: APB transfer to %h got no pready", edge_count, addr);
        wait_errors++;
        break;
      end
    end
    access_cycle = edge_count;
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(posedge clk);
    apb_req <= '0;
  endtask

endmodule
