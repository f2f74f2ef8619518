// lb_fv_jtag with clk toggling on every solver step
module lb_fv_jtag_paced #(
    parameter CLK_PER_TCK = 10,
    parameter CLK_PER_TCK_MAX = 12,
    parameter PERIODIC = 0
) (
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
  // stalled far short of one access. read_slang has no $global_clock, so this
  // wrapper is plain Verilog.
  reg       clk = 1'b0;
  reg       tck_q = 1'b0;
  reg [4:0] clk_since_tck = 5'd0;
  wire      tck_rise = tck && !tck_q;

  (* anyconst *) reg [4:0] period;

  // clk edges since the last tck edge, that one counted and this one not
  always @($global_clock) begin
    clk   <= !clk;
    tck_q <= tck;
    if (tck_rise) begin
      clk_since_tck <= {4'd0, clk};
    end else if (clk && (clk_since_tck != 5'd31)) begin
      clk_since_tck <= clk_since_tck + 5'd1;
    end
  end

  // Free tck may pause for any time. Periodic tck rises after exactly period
  // clk edges, on the last of them or between it and the next, so its phase
  // against clk drifts by up to half a clk period at every edge.
  always @* begin
    if (tck_rise) assume (clk_since_tck >= CLK_PER_TCK);
    if (PERIODIC) begin
      assume ((period >= CLK_PER_TCK) && (period <= CLK_PER_TCK_MAX));
      if (tck_rise) assume (clk_since_tck >= period);
      if ((clk_since_tck >= period) && !clk) assume (tck_rise);
    end
  end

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
