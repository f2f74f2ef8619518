// RAM wrapper stand-in for the collar proofs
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

`ifdef LB_FV_RAM_ARRAY
  // Storage, so that data can be followed from a write to a read
  logic [WIDTH-1:0] array[WORDS];

  always_ff @(posedge clk) begin
    if (ce && we) array[addr] <= wdata;
    if (ce && !we) rdata <= array[addr];
  end
`else
  // Read data are free in every read. The proof script turns the undriven
  // noise into a free input, and simulation draws it at random.
  logic [WIDTH-1:0] noise;

`ifndef FORMAL
  always_ff @(posedge clk) noise <= WIDTH'({$urandom(), $urandom(), $urandom()});
`endif

  always_ff @(posedge clk) begin
    if (ce && !we) rdata <= noise;
  end
`endif

endmodule
