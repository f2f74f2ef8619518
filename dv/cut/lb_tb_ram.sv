// Waveform table RAM, no reset and no initial contents. Synthesis keeps it
// as a blackbox, so its read data become free inputs of the gate netlist.
`ifdef SYNTHESIS (* blackbox *)
`endif
module lb_tb_ram
  import lb_tb_cut_pkg::*;
(
    input  logic                   clk,
    input  logic                   write_enable,
    input  logic [WAVE_ADDR_W-1:0] write_addr,
    input  logic [WAVE_DATA_W-1:0] write_data,
    input  logic [WAVE_ADDR_W-1:0] read_addr,
    output logic [WAVE_DATA_W-1:0] read_data
);

`ifndef SYNTHESIS
  // Never initialized, so a read before the first write returns X in a 4-state simulator
  logic [WAVE_DATA_W-1:0] mem[WAVE_DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_addr] <= write_data;
    end
  end

  assign read_data = mem[read_addr];
`endif

endmodule
