// Two-flop synchronizer, behavioural stand-in for the library cell
module lb_sync #(
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic data_in,
    output logic data_out
);

  logic meta;

`ifndef SYNTHESIS
  // Metastability model, enabled by +lb_sync_random. An input that changed
  // since the last edge may leave the first flop at its old value for one
  // more edge, as a real flop that resolves late does. The draws come from
  // $urandom, so the simulation seed fixes them.
  bit   random_delay;
  logic previous_input;

  initial random_delay = $test$plusargs("lb_sync_random");

  always_ff @(posedge clk) begin
    previous_input <= data_in;
  end
`endif

  function automatic logic first_stage(input logic value);
`ifndef SYNTHESIS
    if (random_delay && value != previous_input && value != meta && $urandom_range(0, 1) == 1) begin
      return meta;
    end
`endif
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta     <= RESET_VALUE;
      data_out <= RESET_VALUE;
    end else begin
      meta     <= first_stage(data_in);
      data_out <= meta;
    end
  end

endmodule
