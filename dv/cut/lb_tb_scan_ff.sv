// Mux-D scan flop with asynchronous active-low reset
module lb_tb_scan_ff #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    input  logic si,
    input  logic se,
    output logic q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= RESET_VALUE;
    end else begin
      q <= se ? si : d;
    end
  end

`ifndef SYNTHESIS
  import lb_tb_cut_pkg::cell_census;

  // Cell census, read by the self-test
  initial cell_census = cell_census + 1;
`endif

endmodule
