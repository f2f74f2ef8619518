// lb_fv_jtag with clk toggling on every solver step
module lb_fv_jtag_paced (
    input         tck,
    input         trst_in,
    input         rst_in,
    input         tms,
    input         tdi,
    input  [22:0] status,
    input         access_done,
    input         access_error,
    input  [31:0] access_rdata
);

  // With clk free as well, most solver steps moved neither clock, and BMC
  // stalled far short of one access. Every order of clk and tck edges is
  // still open, because tck stays free. read_slang has no $global_clock, so
  // this wrapper is plain Verilog.
  reg clk = 1'b0;

  always @($global_clock) clk <= !clk;

  lb_fv_jtag u_harness (
      .tck         (tck),
      .clk         (clk),
      .trst_in     (trst_in),
      .rst_in      (rst_in),
      .tms         (tms),
      .tdi         (tdi),
      .status      (status),
      .access_done (access_done),
      .access_error(access_error),
      .access_rdata(access_rdata)
  );

endmodule
