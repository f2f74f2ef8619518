// Latch-based clock gate
module lb_tb_clk_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

  logic enable_latch;

  // Transparent while the clock is low, so the enable settles before the rising edge
  always_latch begin
    if (!clk) begin
      enable_latch = enable;
    end
  end

  assign gated_clk = clk & enable_latch;

endmodule
