// Functional clock, half-rate clock and the CUT's half_phase flop
module lb_tb_clock #(
    parameter realtime HALF_PERIOD = 1.0ns
) (
    output logic            clk,
    output logic            clk_half,
    output logic            half_phase,
    output longint unsigned edge_count
);
  timeunit 1ns; timeprecision 10ps;

  // Both clocks come from this one process with blocking assignments, so their rising
  // edges fall in the active region of the same time step. The edge counter is updated
  // before clk rises, so every process woken by the edge reads the new count.
  initial begin
    clk = 1'b0;
    clk_half = 1'b0;
    edge_count = '0;
    forever begin
      #(HALF_PERIOD);
      edge_count = edge_count + 1;
      clk_half = edge_count[0];
      clk = 1'b1;
      #(HALF_PERIOD);
      clk = 1'b0;
    end
  end

  // High in the cycle that ends on a rising edge of clk_half
  always_ff @(posedge clk) begin
    half_phase <= !edge_count[0];
  end

endmodule
