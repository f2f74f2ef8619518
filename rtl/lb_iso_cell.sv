// Isolation clamp, behavioural stand-in for the library cell
module lb_iso_cell (
    input  logic data_in,
    input  logic isolate,
    input  logic safe,
    output logic data_out
);

  assign data_out = isolate ? safe : data_in;

endmodule
