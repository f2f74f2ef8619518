// Synthesized lb_mfg from X: every control output known from reset on, through an IDCODE scan
// and the POST start
module lb_gls_mfg_xreset;
  timeunit 1ns; timeprecision 10ps;

  localparam integer CHECK_CYCLES = 3000;
  localparam logic [31:0] ID_VALUE = 32'h4C42_0101;

  // IDCODE of the default configuration that make synth builds
  localparam logic [31:0] IDCODE = 32'h1B15_7A01;

  reg            clk;
  reg            rst_n;
  reg     [53:0] apb_req;
  wire    [33:0] apb_rsp;
  wire           irq;
  wire           pmu_req;
  reg            pmu_gnt;
  reg            pmu_abort;
  wire    [37:0] cut_req;
  reg     [32:0] cut_rsp;
  reg     [15:0] stim_in;
  wire    [15:0] stim_out;
  wire           iso_active;
  wire           fail_lock;
  reg            tck;
  reg            trst_n;
  reg            tms;
  reg            tdi;
  wire           tdo;
  wire           tdo_en;
  reg     [ 3:0] chan_in;
  wire    [ 3:0] chan_out;
  wire           chan_strobe;

  integer        cycle;
  integer        checked;
  integer        unknown;
  integer        test_mode_cycles;
  integer        unknown_before;
  integer        tap_step;
  integer        shifted;
  reg     [31:0] idcode;

  lb_mfg dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .irq        (irq),
      .pmu_req    (pmu_req),
      .pmu_gnt    (pmu_gnt),
      .pmu_abort  (pmu_abort),
      .cut_req    (cut_req),
      .cut_rsp    (cut_rsp),
      .stim_in    (stim_in),
      .stim_out   (stim_out),
      .iso_active (iso_active),
      .fail_lock  (fail_lock),
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .chan_in    (chan_in),
      .chan_out   (chan_out),
      .chan_strobe(chan_strobe)
  );

  // clk at 600 MHz in whole picoseconds, tck at 25 MHz
  initial clk = 1'b0;
  always #(0.84ns) clk = ~clk;

  initial tck = 1'b0;
  always #(20ns) tck = ~tck;

  // Inputs known from time 0 except both reset pins, which start at X
  initial begin
    rst_n = 1'bx;
    trst_n = 1'bx;
    tms = 1'b1;
    tdi = 1'b0;
    apb_req = '0;
    pmu_gnt = 1'b0;
    pmu_abort = 1'b0;
    cut_rsp = '0;
    stim_in = 16'hA5C3;
    chan_in = 4'h0;
    cycle = 0;
    checked = 0;
    unknown = 0;
    test_mode_cycles = 0;
    unknown_before = 0;
    tap_step = 0;
    shifted = 0;
    idcode = '0;
  end

  // Half-rate phase, a scan response and tester data that move
  always @(posedge clk) begin
    cycle <= cycle + 1;
    cut_rsp[32] <= ~cut_rsp[32];
    cut_rsp[31:0] <= {cut_rsp[30:0], cut_rsp[31] ^ cut_rsp[21] ^ cut_rsp[1] ^ cut_rsp[0] ^ 1'b1};
    chan_in <= #(0.3ns) cut_rsp[3:0] ^ cut_rsp[7:4];
  end

  // The PMU grants the POST request after a few cycles
  always @(posedge clk) pmu_gnt <= #(0.3ns) pmu_req;

  // After trst_n: Run-Test/Idle, then Select-DR, Capture-DR and 32 shifts of IDCODE, then
  // Exit1-DR, Update-DR and back to Run-Test/Idle
  always @(negedge tck) begin
    if (trst_n === 1'b1) begin
      tms <= tap_step == 1 || tap_step == 35 || tap_step == 36;
      tap_step <= tap_step + 1;
    end
  end

  always @(posedge tck) begin
    if (tdo_en === 1'b1) begin
      idcode  <= {tdo, idcode[31:1]};
      shifted <= shifted + 1;
    end
  end

  // Every control output, at every falling edge of clk once the resets have been applied.
  // Before them, the outputs must show X, or the run did not start from X.
  always @(negedge clk) begin
    if (rst_n !== 1'b0 && checked == 0) begin
      if ((^{pmu_req, iso_active, fail_lock, irq, cut_req, apb_rsp, stim_out, tdo, tdo_en,
             chan_out, chan_strobe}) === 1'bx)
        unknown_before = unknown_before + 1;
    end else begin
      checked = checked + 1;
      if (cut_req[37]) test_mode_cycles = test_mode_cycles + 1;
      if ((^{pmu_req, iso_active, fail_lock, irq, cut_req, apb_rsp, stim_out, tdo, tdo_en,
             chan_out, chan_strobe}) === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display(
              {
                "cycle %0d: unknown output pmu_req %b iso %b lock %b irq %b cut_req %b",
                " apb_rsp %b stim_out %b tdo %b tdo_en %b chan_out %b chan_strobe %b"
              },
              cycle,
              pmu_req,
              iso_active,
              fail_lock,
              irq,
              cut_req,
              apb_rsp,
              stim_out,
              tdo,
              tdo_en,
              chan_out,
              chan_strobe
          );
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

  // Both resets together, trst_n held over two tck periods
  initial begin
    reg [31:0] id;
    repeat (3) @(posedge clk);
    #(0.3ns);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    repeat (2) @(posedge tck);
    #(5ns);
    trst_n = 1'b1;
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
    $display("IDCODE %h in %0d shifts, expected %h in 32", idcode, shifted, IDCODE);
    if (unknown_before > 0 && unknown == 0 && test_mode_cycles > 0 && shifted == 32 &&
        idcode === IDCODE)
      $display("PASS");
    else $display("FAIL");
    $finish(0);
  end

endmodule
