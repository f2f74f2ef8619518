// Synthesized lb_lockstep_top from X: every control output known from the reset on, through
// traffic, an injected mismatch, a core reset and the second self-test
module lb_gls_lockstep_xreset;
  timeunit 1ns; timeprecision 10ps;

  localparam integer N = 2;
  localparam integer CHECK_CYCLES = 3000;
  localparam integer RESPONSE_LATENCY = 3;
  localparam integer INJECT_CYCLE = 1200;
  localparam integer CORE_RESET_CYCLE = 1500;
  localparam integer CORE_RESET_LENGTH = 10;

  // Registers
  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_INJECT = 12'h010;
  localparam [11:0] ADDR_SIZE = 12'h018;
  localparam [31:0] SIZE_VALUE = 32'h0000_054E;

  reg clk;
  reg rst_n;
  reg core_reset_req;
  wire main_rst_n;
  wire chk_rst_n;
  wire [69:0] main_req;
  wire [7:0] main_side;
  wire [42:0] main_rsp;
  wire [69:0] chk_req;
  wire [7:0] chk_side;
  wire [42:0] chk_rsp;
  wire [69:0] sys_req;
  wire [7:0] sys_side;
  reg [42:0] sys_rsp;
  wire err;
  wire err_n;
  reg [53:0] apb_req;
  wire [33:0] apb_rsp;

  integer cycle;
  integer checked;
  integer unknown;
  integer unknown_before;
  integer errors;
  integer handed;
  integer err_cycles;
  integer releases;
  reg reset_seen;
  reg main_rst_last;
  reg [RESPONSE_LATENCY-1:0] response_due;
  reg [15:0] lfsr;

  wire [10:0] control = {
    main_rst_n,
    chk_rst_n,
    main_rsp[42],
    main_rsp[41],
    chk_rsp[42],
    chk_rsp[41],
    sys_req[69],
    err,
    err_n,
    apb_rsp[1],
    apb_rsp[0]
  };

  lb_lockstep_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_reset_req(core_reset_req),
      .main_rst_n    (main_rst_n),
      .chk_rst_n     (chk_rst_n),
      .main_req      (main_req),
      .main_side     (main_side),
      .main_rsp      (main_rsp),
      .chk_req       (chk_req),
      .chk_side      (chk_side),
      .chk_rsp       (chk_rsp),
      .sys_req       (sys_req),
      .sys_side      (sys_side),
      .sys_rsp       (sys_rsp),
      .err           (err),
      .err_n         (err_n),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp)
  );

  lb_gls_lockstep_core u_main_core (
      .clk  (clk),
      .rst_n(main_rst_n),
      .rsp  (main_rsp),
      .req  (main_req),
      .side (main_side)
  );

  lb_gls_lockstep_core u_chk_core (
      .clk  (clk),
      .rst_n(chk_rst_n),
      .rsp  (chk_rsp),
      .req  (chk_req),
      .side (chk_side)
  );

  // 600 MHz
  initial clk = 1'b0;
  always #(0.84ns) clk = ~clk;

  // Inputs known from time 0 except the two resets, which start at X
  initial begin
    rst_n = 1'bx;
    core_reset_req = 1'bx;
    apb_req = 54'h0;
    sys_rsp = 43'h0;
    cycle = 0;
    checked = 0;
    unknown = 0;
    unknown_before = 0;
    errors = 0;
    handed = 0;
    err_cycles = 0;
    releases = 0;
    reset_seen = 1'b0;
    main_rst_last = 1'b0;
    response_due = 0;
    lfsr = 16'hACE1;
  end

  // System: ready from an LFSR, one response a fixed latency after each handover, and an
  // interrupt now and then
  always @(posedge clk) begin
    cycle <= cycle + 1;
    lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    response_due <= {response_due[RESPONSE_LATENCY-2:0], sys_req[69] === 1'b1 && sys_rsp[42]};
    sys_rsp[42] <= #(0.3ns) lfsr[1:0] != 2'b00;
    sys_rsp[41] <= #(0.3ns) response_due[RESPONSE_LATENCY-1];
    sys_rsp[40:9] <= #(0.3ns) {lfsr, ~lfsr};
    sys_rsp[8] <= #(0.3ns) 1'b0;
    sys_rsp[7:0] <= #(0.3ns) (lfsr[15:10] == 6'h2A) ? lfsr[7:0] : 8'h0;
  end

  // Control outputs, every falling edge. Before the reset they must show X, or the run did
  // not start from X.
  always @(negedge clk) begin
    if (!reset_seen) begin
      if ((^control) === 1'bx) unknown_before = unknown_before + 1;
    end else begin
      checked = checked + 1;
      if ((^control) === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display(
              "cycle %0d: unknown control output %b (main_rst_n chk_rst_n main ready rvalid chk ready rvalid sys valid err err_n pready pslverr)",
              cycle,
              control
          );
      end
      if (sys_req[69] === 1'b1 && sys_rsp[42]) handed = handed + 1;
      if (err === 1'b1) err_cycles = err_cycles + 1;
      if (main_rst_n === 1'b1 && main_rst_last !== 1'b1) releases = releases + 1;
      main_rst_last = main_rst_n;
    end
  end

  task automatic apb_access(input write, input [11:0] address, input [31:0] wdata, input refused,
                            output [31:0] rdata);
    @(posedge clk);
    #(0.3ns);
    apb_req = {1'b1, 1'b0, write, 3'b000, address, wdata, 4'hF};
    @(posedge clk);
    #(0.3ns);
    apb_req[52] = 1'b1;
    @(negedge clk);
    rdata = apb_rsp[33:2];
    if (apb_rsp[1:0] !== {1'b1, refused}) begin
      $display("cycle %0d: PREADY, PSLVERR %b on the access to %h", cycle, apb_rsp[1:0], address);
      errors = errors + 1;
    end
    @(posedge clk);
    #(0.3ns);
    apb_req = 54'h0;
  endtask

  initial begin : main
    reg [31:0] data;
    integer release_cycle;
    repeat (3) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    core_reset_req = 1'b0;
    reset_seen = 1'b1;
    repeat (4) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    release_cycle = cycle;

    // Reset values over APB, then traffic once the self-test has released the cores
    repeat (8) @(posedge clk);
    apb_access(1'b0, ADDR_SIZE, 32'h0, 1'b0, data);
    if (data !== SIZE_VALUE) begin
      $display("SIZE read %h, expected %h", data, SIZE_VALUE);
      errors = errors + 1;
    end

    // An injected mismatch contains the block, and a core reset runs the self-test again
    while (cycle < release_cycle + INJECT_CYCLE) @(posedge clk);
    apb_access(1'b1, ADDR_INJECT, 32'h0000_0005, 1'b0, data);
    while (cycle < release_cycle + CORE_RESET_CYCLE) @(posedge clk);
    #(0.3ns);
    core_reset_req = 1'b1;
    repeat (CORE_RESET_LENGTH) @(posedge clk);
    #(0.3ns);
    core_reset_req = 1'b0;
    apb_access(1'b1, ADDR_INJECT, 32'h0000_0005, 1'b1, data);

    while (checked < CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    apb_access(1'b0, ADDR_STATUS, 32'h0, 1'b0, data);
    $display("%0d cycles with an unknown control output before the reset", unknown_before);
    $display("%0d cycles checked from the reset on, %0d with an unknown control output", checked,
             unknown);
    $display("%0d requests handed to the system, %0d cycles with err high, %0d core releases",
             handed, err_cycles, releases);
    $display("STATUS at the end %h", data);
    if (unknown_before > 0 && unknown == 0 && errors == 0 && handed > 1000 && err_cycles > 0
        && releases == 2 && err === 1'b0 && data === 32'h0000_0201)
      $display("PASS");
    else $display("FAIL");
    $finish(0);
  end

endmodule
