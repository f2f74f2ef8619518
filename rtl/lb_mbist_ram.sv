// One-port RAM wrapper of a memory BIST collar, the ASAP7 macro or spare-row flops
module lb_mbist_ram #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 21,
    // The macro choice and the testbench's fault model read these
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned INDEX = 0,
    parameter bit SPARE = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_BITS = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
`ifndef FORMAL
  `define LB_MBIST_RAM_MACRO
`endif
`endif

`ifdef LB_MBIST_RAM_MACRO
  localparam bit USE_MACRO = !SPARE;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // ASAP7 macro of the same size
`ifdef LB_MBIST_RAM_MACRO
  if (USE_MACRO) begin : g_macro
    if (WORDS == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 256 && WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 64 && WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_no_macro
      $error("lb_mbist_ram: memory %0d has no ASAP7 macro of %0d x %0d", INDEX, WORDS, WIDTH);
    end
  end
`endif

  // Flop array, and the behavioural model in simulation
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] array[WORDS];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        array[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= array[addr];
      end
    end
  end

  `undef LB_MBIST_RAM_MACRO

endmodule
