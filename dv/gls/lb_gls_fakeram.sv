// Behavioural models of the ASAP7 SRAM macros of lb_mbist_top, with stuck-at cells

module lb_gls_fakeram #(
    parameter integer WORDS = 64,
    parameter integer WIDTH = 21,
    parameter integer ADDR_BITS = 6
) (
    input                      clk,
    input                      ce_in,
    input                      we_in,
    input      [ADDR_BITS-1:0] addr_in,
    input      [    WIDTH-1:0] wd_in,
    output reg [    WIDTH-1:0] rd_out
);
  timeunit 1ns; timeprecision 10ps;

  reg     [WIDTH-1:0] array      [WORDS];

  // Stuck-at cells, set by the testbench. A read returns stuck_value where stuck_mask is set.
  reg     [WIDTH-1:0] stuck_mask [WORDS];
  reg     [WIDTH-1:0] stuck_value[WORDS];

  integer             word;

  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      stuck_mask[word]  = {WIDTH{1'b0}};
      stuck_value[word] = {WIDTH{1'b0}};
    end
  end

  // An access with an unknown enable, write enable or address corrupts the whole array, since
  // there is no telling which word the macro would write. After a write the output is left
  // unknown rather than held, so that the collar is caught if it samples anything but the cycle
  // after a read.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (^{we_in, addr_in} === 1'bx))) begin
      for (word = 0; word < WORDS; word = word + 1) array[word] <= {WIDTH{1'bx}};
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      array[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in === 1'b1) begin
      rd_out <= (array[addr_in] & ~stuck_mask[addr_in]) | (stuck_value[addr_in] & stuck_mask[addr_in]);
    end
  end

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  lb_gls_fakeram #(
      .WORDS    (2048),
      .WIDTH    (39),
      .ADDR_BITS(11)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);
  lb_gls_fakeram #(
      .WORDS    (256),
      .WIDTH    (34),
      .ADDR_BITS(8)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x21 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [20:0] wd_in,
    output [20:0] rd_out
);
  lb_gls_fakeram #(
      .WORDS    (64),
      .WIDTH    (21),
      .ADDR_BITS(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
