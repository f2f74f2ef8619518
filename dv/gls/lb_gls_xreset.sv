// Synthesized lb_field from X: every control output known from reset on, through the POST start
module lb_gls_xreset;
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned CHECK_CYCLES = 3000;
  localparam logic [31:0] ID_VALUE = 32'h4C42_0100;

  reg         clk;
  reg         rst_n;
  reg  [53:0] apb_req;
  wire [33:0] apb_rsp;
  wire        irq;
  wire        pmu_req;
  reg         pmu_gnt;
  reg         pmu_abort;
  wire [37:0] cut_req;
  reg  [32:0] cut_rsp;
  reg  [15:0] stim_in;
  wire [15:0] stim_out;
  wire        iso_active;
  wire        fail_lock;

  integer     cycle;
  integer     checked;
  integer     unknown;
  integer     test_mode_cycles;
  integer     unknown_before;

  lb_field dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq       (irq),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort),
      .cut_req   (cut_req),
      .cut_rsp   (cut_rsp),
      .stim_in   (stim_in),
      .stim_out  (stim_out),
      .iso_active(iso_active),
      .fail_lock (fail_lock)
  );

  // 600 MHz, in whole picoseconds
  initial clk = 1'b0;
  always #(0.84ns) clk = ~clk;

  // Inputs known from time 0 except the reset pin, which starts at X
  initial begin
    rst_n = 1'bx;
    apb_req = '0;
    pmu_gnt = 1'b0;
    pmu_abort = 1'b0;
    cut_rsp = '0;
    stim_in = 16'hA5C3;
    cycle = 0;
    checked = 0;
    unknown = 0;
    test_mode_cycles = 0;
    unknown_before = 0;
  end

  // Half-rate phase and a scan response that moves
  always @(posedge clk) begin
    cycle <= cycle + 1;
    cut_rsp[32] <= ~cut_rsp[32];
    cut_rsp[31:0] <= {cut_rsp[30:0], cut_rsp[31] ^ cut_rsp[21] ^ cut_rsp[1] ^ cut_rsp[0] ^ 1'b1};
  end

  // The PMU grants the POST request after a few cycles
  always @(posedge clk) pmu_gnt <= #(0.3ns) pmu_req;

  // Every control output, at every falling edge once the reset has been applied. Before it,
  // the outputs must show X, or the run did not start from X.
  always @(negedge clk) begin
    if (rst_n !== 1'b0 && checked == 0) begin
      if ((^{pmu_req, iso_active, fail_lock, irq, cut_req, apb_rsp, stim_out}) === 1'bx)
        unknown_before = unknown_before + 1;
    end else begin
      checked = checked + 1;
      if (cut_req[37]) test_mode_cycles = test_mode_cycles + 1;
      if ((^{pmu_req, iso_active, fail_lock, irq, cut_req, apb_rsp, stim_out}) === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display("cycle %0d: unknown output pmu_req %b iso %b lock %b irq %b cut_req %b apb_rsp %b stim_out %b",
                   cycle, pmu_req, iso_active, fail_lock, irq, cut_req, apb_rsp, stim_out);
      end
    end
  end

  task automatic apb_read(input [11:0] addr, output [31:0] data);
    @(posedge clk);
    apb_req <= #(0.3ns) {1'b1, 1'b0, 1'b0, 3'b000, addr, 32'h0, 4'h0};
    @(posedge clk);
    apb_req[52] <= #(0.3ns) 1'b1;
    @(negedge clk);
    data = apb_rsp[33:2];
    @(posedge clk);
    apb_req <= #(0.3ns) '0;
  endtask

  initial begin
    reg [31:0] id;
    repeat (3) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    apb_read(12'h008, id);
    if (id !== ID_VALUE) begin
      $display("ID read %h, expected %h", id, ID_VALUE);
      unknown = unknown + 1;
    end
    while (checked < CHECK_CYCLES) @(posedge clk);
    $display("%0d cycles with an unknown output before the reset", unknown_before);
    $display("%0d cycles checked, %0d in test mode, %0d with an unknown output", checked,
             test_mode_cycles, unknown);
    if (unknown_before > 0 && unknown == 0 && test_mode_cycles > 0) $display("PASS");
    else $display("FAIL");
    $finish(0);
  end

endmodule
