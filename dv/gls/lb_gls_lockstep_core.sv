// Plain-Verilog core for the Icarus reset run of lb_lockstep_top, whose packages Icarus cannot read
module lb_gls_lockstep_core (
    input             clk,
    input             rst_n,
    input      [42:0] rsp,
    output reg [69:0] req,
    output reg [ 7:0] side
);
  reg [31:0] acc;
  reg [31:0] seq;
  wire [31:0] seq_a = seq ^ (seq << 13);
  wire [31:0] seq_b = seq_a ^ (seq_a >> 17);
  wire [31:0] seq_next = seq_b ^ (seq_b << 5);

  // Response fields: ready, rvalid, rdata, error, irq
  wire ready = rsp[42];
  wire rvalid = rsp[41];
  wire [31:0] rdata = rsp[40:9];
  wire [7:0] irq = rsp[7:0];

  // Request fields: valid, write, addr, wdata, be. The reset outputs are not zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc  <= 32'h1357_9BDF;
      seq  <= 32'h2468_ACE1;
      req  <= {1'b1, 1'b0, 32'h0000_0400, 32'h0, 4'hF};
      side <= 8'h3C;
    end else begin
      if (rvalid) acc <= {acc[26:0], acc[31:27]} ^ rdata;
      if (irq != 8'h0) side <= side ^ irq;
      if (!req[69] || ready) begin
        seq <= seq_next;
        req <= {
          seq_next[3:0] != 4'h0,
          seq_next[4],
          16'h0001,
          8'h0,
          seq_next[13:8] ^ acc[5:0],
          2'b00,
          acc ^ seq_next,
          4'hF
        };
      end
    end
  end
endmodule
