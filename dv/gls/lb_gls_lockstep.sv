// Synthesized lb_lockstep_top: self-test, traffic, and a main-core mismatch with its containment
module lb_gls_lockstep;
  timeunit 1ns; timeprecision 10ps;

  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;

  // make synth builds the default configuration
  localparam int N = 2;
  localparam int Q = 8;
  localparam int GROUP_BITS = 16;
  localparam int MAX_OUTSTANDING = 16;
  localparam int W = 78;
  localparam int G = 5;

  // Self-test length from the block reset, and the release latency
  localparam int RELEASE_AFTER_RESET = N + W + 5;
  localparam int RELEASE_LATENCY = N + 3;

  // Scenario
  localparam int FULL_RATE_START = 20;
  localparam int FULL_RATE_CYCLES = 400;
  localparam int FULL_RATE_LATENCY = 4;
  localparam int RANDOM_CYCLES = 3000;
  localparam int MAX_LATENCY = 12;
  localparam int STALL_CYCLES = 8;
  localparam int DRAIN_CYCLES = 300;
  localparam int SEED = 24602;
  localparam int HISTORY = 16384;

  // The fault: address bit 10 of a request the main core presents, compare bit 46 in group 2
  localparam int FAULT_BIT = 46;
  localparam logic [31:0] FAULT_SYNDROME = 32'h0000_0004;

  // Expected register values
  localparam logic [31:0] STATUS_RUNNING_ONLY = 32'h0000_0200;
  localparam logic [31:0] STATUS_AFTER_FAULT = 32'h0000_0B01;
  localparam logic [31:0] STATUS_AFTER_CLEAR = 32'h0000_0B00;
  localparam logic [31:0] SELFTEST_PASSED = 32'h0000_0003;
  localparam logic [31:0] CONFIG_VALUE = {
    8'(MAX_OUTSTANDING), 2'b00, 6'(GROUP_BITS), 3'b000, 5'(Q), 5'b00000, 3'(N)
  };
  localparam logic [31:0] SIZE_VALUE = {18'd0, 6'(G), 8'(W)};

  typedef enum int {
    PHASE_RESET,
    PHASE_FULL_RATE,
    PHASE_RANDOM,
    PHASE_STALL
  } phase_e;

  logic                 clk;
  logic                 rst_n;
  logic                 core_reset_req;
  logic                 main_rst_n;
  logic                 chk_rst_n;
  lb_lockstep_bus_req_t main_core_req;
  lb_lockstep_bus_req_t main_req;
  lb_lockstep_side_t    main_side;
  lb_lockstep_bus_rsp_t main_rsp;
  lb_lockstep_bus_req_t chk_req;
  lb_lockstep_side_t    chk_side;
  lb_lockstep_bus_rsp_t chk_rsp;
  lb_lockstep_bus_req_t sys_req;
  lb_lockstep_side_t    sys_side;
  lb_lockstep_bus_rsp_t sys_rsp;
  logic                 err;
  logic                 err_n;
  lb_lockstep_apb_req_t apb_req;
  lb_lockstep_apb_rsp_t apb_rsp;
  word_t                main_flip;
  lb_ls_program_t       core_program;

  int                   cycle;
  int                   errors;
  longint               checks;
  phase_e               phase;
  int                   reset_release;
  int                   fault_cycle;

  // Monitor state
  int                   main_release;
  int                   chk_release;
  int                   first_err;
  int                   accepted;
  int                   dropped;
  int                   released;
  int                   released_late;
  int                   delivered;
  int                   full_rate_accepts;
  int                   full_rate_released;
  int                   handed_count;
  int                   handed_cycle       [HISTORY];
  req_t                 expected_req       [HISTORY];
  int                   expected_cycle     [HISTORY];
  int                   expected_head;
  int                   expected_tail;
  side_t                main_side_history  [HISTORY];
  rsp_t                 main_rsp_history   [HISTORY];
  rsp_t                 sys_rsp_last;

  // System state
  int                   answered_count;
  int                   current_due;
  integer               system_seed;

  // Netlist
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

  // Two copies of the testbench's behavioural core. The main core's fault is an output flip,
  // because the netlist has no internal names to force.
  lb_ls_tb_core u_main_core (
      .clk        (clk),
      .rst_n      (main_rst_n),
      .program_in (core_program),
      .rsp        (main_rsp),
      .req        (main_core_req),
      .side       (main_side),
      .state_flip ('0),
      .output_flip('0)
  );

  lb_ls_tb_core u_chk_core (
      .clk        (clk),
      .rst_n      (chk_rst_n),
      .program_in (core_program),
      .rsp        (chk_rsp),
      .req        (chk_req),
      .side       (chk_side),
      .state_flip ('0),
      .output_flip('0)
  );

  assign main_req = main_core_req ^ main_flip[REQ_W-1:0];

  task automatic fail(input string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic check(input bit ok, input string text);
    checks++;
    if (!ok) fail(text);
  endtask

  // 600 MHz
  initial clk = 1'b0;
  always #(0.84ns) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // System: one response a cycle at most, in order, each at least its drawn latency after
  // its request was handed over. Ready, read data and interrupts are random outside the
  // full-rate phase, and low in a stall.
  always @(posedge clk) begin : system
    int latency;
    #(0.3ns);
    sys_rsp = '0;
    if (phase == PHASE_FULL_RATE) begin
      sys_rsp.ready = 1'b1;
    end else if (phase == PHASE_RANDOM) begin
      sys_rsp.ready = ($unsigned($random(system_seed)) % 4) != 0;
      if ($unsigned($random(system_seed)) % 64 == 0)
        sys_rsp.irq = 8'($unsigned($random(system_seed)));
    end
    if (answered_count < handed_count && current_due < 0) begin
      latency = (phase == PHASE_RANDOM) ? 1 + int'($unsigned($random(system_seed)) % MAX_LATENCY) :
          FULL_RATE_LATENCY;
      current_due = handed_cycle[answered_count] + latency;
    end
    if (current_due >= 0 && cycle >= current_due) begin
      sys_rsp.rvalid = 1'b1;
      sys_rsp.rdata  = $unsigned($random(system_seed));
      sys_rsp.error  = ($unsigned($random(system_seed)) % 32) == 0;
      answered_count++;
      current_due = -1;
    end
  end

  // Every output, at every falling edge from the release of the block reset on. The
  // expected values follow the interface specification's cycle rules.
  always @(negedge clk) begin : monitor
    int t;
    side_t expected_side;
    bit contained;
    if (reset_release >= 0 && cycle >= reset_release) begin
      contained = fault_cycle >= 0 && cycle >= fault_cycle + N + 3;
      main_side_history[cycle] = main_side;
      main_rsp_history[cycle] = main_rsp;

      // Core resets
      if (main_release < 0 && main_rst_n) main_release = cycle;
      if (chk_release < 0 && chk_rst_n) chk_release = cycle;
      if (main_release < 0) begin
        check(!main_rsp.ready, "main_rsp.ready high with the main core in reset");
        check(!sys_req.valid, "sys_req.valid high before the cores run");
      end else begin
        check(main_rst_n, "main_rst_n fell without a reset request");
      end
      if (chk_release >= 0) check(chk_rst_n, "chk_rst_n fell without a reset request");

      // Error pair, exactly from cycle t + N + 3 of the mismatching output
      if (err && first_err < 0) first_err = cycle;
      if (contained) begin
        check(err && !err_n, "error pair shows no error after the mismatch");
        check(!main_rsp.ready, "main_rsp.ready high while contained");
      end else begin
        check(!err && err_n, "error pair shows an error without a mismatch");
      end

      // Acceptance. Requests from the mismatching one on are dropped at their compare.
      if (main_rst_n && main_req.valid && main_rsp.ready) begin
        accepted++;
        if (fault_cycle >= 0 && cycle >= fault_cycle) begin
          dropped++;
        end else begin
          expected_req[expected_tail]   = main_req;
          expected_cycle[expected_tail] = cycle;
          expected_tail++;
        end
      end
      if (phase == PHASE_FULL_RATE && main_release >= 0 && cycle >= main_release + FULL_RATE_START
          && cycle < main_release + FULL_RATE_START + FULL_RATE_CYCLES) begin
        check(main_req.valid && main_rsp.ready, "no request accepted in a full-rate cycle");
        if (main_req.valid && main_rsp.ready) full_rate_accepts++;
      end

      // Release, in order and with the payload accepted. Full-rate requests take exactly
      // the release latency.
      if (sys_req.valid) begin
        if (expected_head == expected_tail) begin
          fail("sys_req.valid with no clean request awaiting release");
        end else begin
          check(sys_req == expected_req[expected_head], $sformatf(
                "sys_req %h, expected %h accepted in cycle %0d",
                sys_req,
                expected_req[expected_head],
                expected_cycle[expected_head]
                ));
          if (sys_rsp.ready) begin
            t = expected_cycle[expected_head];
            if (main_release >= 0 && t >= main_release + FULL_RATE_START
                && t < main_release + FULL_RATE_START + FULL_RATE_CYCLES) begin
              check(cycle == t + RELEASE_LATENCY, $sformatf(
                    "request accepted in cycle %0d handed over in cycle %0d", t, cycle));
              full_rate_released++;
            end
            expected_head++;
            released++;
            if (contained) released_late++;
            handed_cycle[handed_count] = cycle;
            handed_count++;
          end
        end
      end

      // Side band: main cycle t in cycle t + N + 3, held from the mismatching cycle on
      if (main_release >= 0 && cycle >= main_release + N + 3) begin
        t = cycle - N - 3;
        if (fault_cycle >= 0 && t >= fault_cycle) t = fault_cycle - 1;
        expected_side = main_side_history[t];
        check(sys_side == expected_side, $sformatf(
              "sys_side %h, expected %h of main cycle %0d", sys_side, expected_side, t));
      end

      // Responses: the boundary register to the main core, the checker N cycles later
      if (cycle >= reset_release + N + 1) begin
        check(
            main_rsp.rvalid == sys_rsp_last.rvalid && main_rsp.rdata == sys_rsp_last.rdata
              && main_rsp.error == sys_rsp_last.error && main_rsp.irq == sys_rsp_last.irq,
            $sformatf("main_rsp %h after sys_rsp %h", main_rsp, sys_rsp_last));
        check(chk_rsp == main_rsp_history[cycle-N], $sformatf(
              "chk_rsp %h, main_rsp %0d cycles earlier %h", chk_rsp, N, main_rsp_history[cycle-N]));
        if (main_rsp.rvalid) delivered++;
      end
      sys_rsp_last = sys_rsp;
      if (cycle >= HISTORY - 1) fail("run longer than the history");
    end
  end

  // APB, setup and access phase, completed in the first access cycle
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                            input bit refused, output logic [31:0] rdata);
    @(posedge clk);
    #(0.3ns);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr = address;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hF;
    @(posedge clk);
    #(0.3ns);
    apb_req.penable = 1'b1;
    @(negedge clk);
    rdata = apb_rsp.prdata;
    check(apb_rsp.pready, "PREADY low in the access cycle");
    check(apb_rsp.pslverr == refused, $sformatf(
          "PSLVERR %b on the access to %h", apb_rsp.pslverr, address));
    @(posedge clk);
    #(0.3ns);
    apb_req = '0;
  endtask

  task automatic apb_check(input logic [11:0] address, input logic [31:0] expected,
                           input string name);
    logic [31:0] data;
    apb_access(1'b0, address, 32'h0, 1'b0, data);
    check(data == expected, $sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  initial begin : main
    logic [31:0] ignored;
    rst_n = 1'b1;
    core_reset_req = 1'b0;
    apb_req = '0;
    main_flip = '0;
    core_program = default_program();
    cycle = 0;
    errors = 0;
    checks = 0;
    phase = PHASE_RESET;
    reset_release = -1;
    fault_cycle = -1;
    main_release = -1;
    chk_release = -1;
    first_err = -1;
    accepted = 0;
    dropped = 0;
    released = 0;
    released_late = 0;
    delivered = 0;
    full_rate_accepts = 0;
    full_rate_released = 0;
    handed_count = 0;
    expected_head = 0;
    expected_tail = 0;
    answered_count = 0;
    current_due = -1;
    system_seed = SEED;
    sys_rsp_last = '0;

    // Block reset from the random initial state. Raised a little after the edge that
    // starts cycle r, as the lockstep testbench does.
    repeat (3) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    reset_release = cycle;
    phase = PHASE_FULL_RATE;

    // Self-test length
    wait (main_release >= 0 && chk_release >= 0);
    $display(
        "block reset released in cycle r = %0d, main_rst_n high from r + %0d, chk_rst_n from r + %0d",
        reset_release, main_release - reset_release, chk_release - reset_release);
    check(main_release == reset_release + RELEASE_AFTER_RESET, $sformatf(
          "main_rst_n rose in r + %0d, expected r + %0d",
          main_release - reset_release,
          RELEASE_AFTER_RESET
          ));
    check(chk_release == main_release + N, "chk_rst_n not N cycles behind main_rst_n");

    // Registers during full-rate traffic
    apb_check(ADDR_SELFTEST, SELFTEST_PASSED, "SELFTEST");
    apb_check(ADDR_STATUS, STATUS_RUNNING_ONLY, "STATUS");
    apb_check(ADDR_SYNDROME, 32'h0, "SYNDROME");
    apb_check(ADDR_COUNT, 32'h0, "COUNT");
    apb_check(ADDR_CONFIG, CONFIG_VALUE, "CONFIG");
    apb_check(ADDR_SIZE, SIZE_VALUE, "SIZE");
    while (cycle < main_release + FULL_RATE_START + FULL_RATE_CYCLES + 2 * N + 8) @(posedge clk);

    // Random backpressure, latency and interrupts
    #(0.3ns);
    phase = PHASE_RANDOM;
    repeat (RANDOM_CYCLES) @(posedge clk);
    apb_check(ADDR_STATUS, STATUS_RUNNING_ONLY, "STATUS");
    apb_check(ADDR_COUNT, 32'h0, "COUNT");

    // One cycle of a wrong address from the main core, on a request it presents while
    // ready is high. A system stall from then on keeps the clean requests ahead of it queued.
    do begin
      @(posedge clk);
      #(0.3ns);
    end while (!(main_core_req.valid && main_rsp.ready));
    fault_cycle = cycle;
    main_flip[FAULT_BIT] = 1'b1;
    phase = PHASE_STALL;
    @(posedge clk);
    #(0.3ns);
    main_flip = '0;
    repeat (STALL_CYCLES) @(posedge clk);
    #(0.3ns);
    phase = PHASE_RANDOM;

    // Containment, then the drain of the clean requests queued ahead of it
    repeat (DRAIN_CYCLES) @(posedge clk);
    apb_check(ADDR_STATUS, STATUS_AFTER_FAULT, "STATUS");
    apb_check(ADDR_SYNDROME, FAULT_SYNDROME, "SYNDROME");
    apb_check(ADDR_COUNT, 32'h1, "COUNT");
    apb_access(1'b1, ADDR_INJECT, 32'h0000_0005, 1'b1, ignored);
    apb_access(1'b1, ADDR_STATUS, 32'h0000_0001, 1'b0, ignored);
    apb_check(ADDR_STATUS, STATUS_AFTER_CLEAR, "STATUS");
    apb_check(ADDR_SYNDROME, 32'h0, "SYNDROME");
    apb_check(ADDR_COUNT, 32'h0, "COUNT");
    @(negedge clk);

    // Totals
    check(first_err == fault_cycle + N + 3, $sformatf(
          "err rose in cycle %0d, mismatching output in cycle %0d", first_err, fault_cycle));
    check(expected_head == expected_tail, $sformatf(
          "%0d clean requests never released", expected_tail - expected_head));
    check(answered_count == handed_count && delivered == released, $sformatf(
          "%0d released, %0d answered, %0d delivered", released, answered_count, delivered));
    check(full_rate_accepts == FULL_RATE_CYCLES && full_rate_released == FULL_RATE_CYCLES,
          "full-rate window short of one request a cycle");
    check(dropped > 0, "the mismatching request was not accepted");
    check(released_late > 0, "no clean request queued behind the mismatch");
    $display("mismatch from main cycle %0d, err from cycle %0d (t + %0d), %0d requests dropped",
             fault_cycle, first_err, first_err - fault_cycle, dropped);
    $display(
        "%0d requests accepted, %0d released (%0d of them while contained), %0d responses delivered",
        accepted, released, released_late, delivered);
    $display("%0d full-rate requests handed over in exactly %0d cycles", full_rate_released,
             RELEASE_LATENCY);
    $display("%0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish(0);
  end

  // Watchdog
  initial begin
    #(12000 * 1.68ns);
    $display("watchdog: cycle %0d", cycle);
    $display("FAIL");
    $finish(0);
  end

endmodule
