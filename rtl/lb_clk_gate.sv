// Latch-based clock gate, behavioural stand-in for the library cell
module lb_clk_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_en,
    output logic clk_out
);

  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable | test_en;
  end

  assign clk_out = clk & enable_latched;

endmodule
