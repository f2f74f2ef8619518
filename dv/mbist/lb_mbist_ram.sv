// Testbench RAM wrapper with fault injection, compiled in place of the behavioural one
module lb_mbist_ram #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned INDEX = 0,
    parameter int unsigned SPARE = 0,
    localparam int unsigned ADDR_BITS = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);
  import lb_mbist_fault_pkg::*;

  lb_mbist_fault_mem array;

  initial begin
    array = attach(INDEX, SPARE != 0, WORDS, WIDTH);
    rdata = '0;
  end

  // The clock process sets the cycle number before the edge, so the inputs seen here
  // belong to the cycle before it
  always @(posedge clk) begin
    if (ce) begin
      word_t value;
      value = array.access(we, int'(addr), word_t'(wdata), cycle - 1);
      if (!we) rdata <= value[WIDTH-1:0];
    end
  end

endmodule
