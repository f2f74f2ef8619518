// The lockstep proof harness in simulation, on random stimulus, so that its
// concurrent twins run in Verilator
module lb_tb_ls_fv_twins;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned HARNESSES = 6;
  localparam int unsigned MAX_DELAY = 2;
  localparam int unsigned PAYLOAD_W = 2;
  localparam int unsigned SELFTEST_SIDE_W = 6;
  localparam int unsigned SELFTEST_WIDTH = 1 + PAYLOAD_W + SELFTEST_SIDE_W;

  // Harness h runs property h in the configuration of its proof, and the
  // last one is the self-test proof's, with a wider side-band word
  function automatic int unsigned delay_of(int unsigned h);
    return (h == 2 || h == 5) ? 1 : 2;
  endfunction

  function automatic int unsigned side_of(int unsigned h);
    return (h == 2 || h == 5) ? 1 : 2;
  endfunction

  function automatic int unsigned property_of(int unsigned h);
    return h == 4 ? 5 : h;
  endfunction

  function automatic int unsigned outstanding_of(int unsigned h);
    return h == 2 ? 2 : 4;
  endfunction

  function automatic int unsigned width_of(int unsigned h);
    return h == HARNESSES - 1 ? SELFTEST_WIDTH : 1 + PAYLOAD_W + side_of(h);
  endfunction

  logic clk = 1'b0;

  always #1 clk = !clk;

  // Each harness gets its own block reset and core reset request
  logic [     HARNESSES-1:0]                      rst_n;
  logic [     HARNESSES-1:0]                      core_reset_req;
  int                                             reset_left     [HARNESSES];
  int                                             request_left   [HARNESSES];

  // Cores, the checker following the main core unless a fault is planted
  logic [     HARNESSES-1:0]                      main_valid;
  logic [     HARNESSES-1:0][      PAYLOAD_W-1:0] main_payload;
  logic [     HARNESSES-1:0][SELFTEST_SIDE_W-1:0] main_side;
  logic [     HARNESSES-1:0]                      chk_valid;
  logic [     HARNESSES-1:0][      PAYLOAD_W-1:0] chk_payload;
  logic [     HARNESSES-1:0][SELFTEST_SIDE_W-1:0] chk_side;
  logic [     HARNESSES-1:0][ SELFTEST_WIDTH-1:0] reset_word;
  logic [SELFTEST_WIDTH-1:0]                      chk_fault;

  // Main core words as the harnesses shape them, the last cycles
  logic [     HARNESSES-1:0][ SELFTEST_WIDTH-1:0] main_now;
  logic [     HARNESSES-1:0][ SELFTEST_WIDTH-1:0] main_history   [MAX_DELAY];

  // What each harness went through, so that no check passes idle
  int                                             handovers      [HARNESSES];
  int                                             releases       [HARNESSES];
  int                                             mismatches     [HARNESSES];
  int                                             marked         [HARNESSES];

  // System and marker
  logic                                           sys_ready;
  logic                                           sys_rvalid;
  logic                                           sys_data;
  logic [     PAYLOAD_W-1:0]                      marker;

  for (genvar h = 0; h < HARNESSES - 1; h++) begin : g_block
    localparam int unsigned SIDE_W = side_of(h);
    localparam int unsigned WIDTH = width_of(h);

    lb_fv_lockstep_block #(
        .DELAY          (delay_of(h)),
        .PAYLOAD_W      (PAYLOAD_W),
        .SIDE_W         (SIDE_W),
        .MAX_OUTSTANDING(outstanding_of(h)),
        .PROPERTY       (property_of(h))
    ) u_harness (
        .clk            (clk),
        .rst_n          (rst_n[h]),
        .core_reset_req (core_reset_req[h]),
        .main_valid_in  (main_valid[h]),
        .main_payload_in(main_payload[h]),
        .main_side_in   (main_side[h][SIDE_W-1:0]),
        .chk_valid_in   (chk_valid[h]),
        .chk_payload_in (chk_payload[h]),
        .chk_side_in    (chk_side[h][SIDE_W-1:0]),
        .reset_word_in  (reset_word[h][WIDTH-1:0]),
        .chk_fault_in   (chk_fault[WIDTH-1:0]),
        .sys_ready_in   (sys_ready),
        .sys_rvalid_in  (sys_rvalid),
        .sys_data_in    (sys_data),
        .marker_in      (marker)
    );

    assign main_now[h] = SELFTEST_WIDTH'({
      main_side[h][SIDE_W-1:0], main_valid[h], u_harness.main_payload
    });

    always @(posedge clk) begin
      if (u_harness.checking) begin
        handovers[h] <= handovers[h] + int'(u_harness.handed);
        releases[h] <= releases[h] + int'(u_harness.released);
        mismatches[h] <= mismatches[h] + int'(u_harness.diverged && u_harness.oldest.running);
        marked[h] <= marked[h] + int'(u_harness.first_out) + int'(property_of(
            h
        ) == 5 && u_harness.second_out);
      end
    end
  end

  lb_fv_lockstep_block #(
      .DELAY    (delay_of(HARNESSES - 1)),
      .PAYLOAD_W(PAYLOAD_W),
      .SIDE_W   (SELFTEST_SIDE_W),
      .PROPERTY (4)
  ) u_selftest (
      .clk            (clk),
      .rst_n          (rst_n[HARNESSES-1]),
      .core_reset_req (core_reset_req[HARNESSES-1]),
      .main_valid_in  (main_valid[HARNESSES-1]),
      .main_payload_in(main_payload[HARNESSES-1]),
      .main_side_in   (main_side[HARNESSES-1]),
      .chk_valid_in   (chk_valid[HARNESSES-1]),
      .chk_payload_in (chk_payload[HARNESSES-1]),
      .chk_side_in    (chk_side[HARNESSES-1]),
      .reset_word_in  (reset_word[HARNESSES-1]),
      .chk_fault_in   (chk_fault),
      .sys_ready_in   (sys_ready),
      .sys_rvalid_in  (sys_rvalid),
      .sys_data_in    (sys_data),
      .marker_in      (marker)
  );

  assign main_now[HARNESSES-1] = {
    main_side[HARNESSES-1], main_valid[HARNESSES-1], u_selftest.main_payload
  };

  always @(posedge clk) begin
    if (u_selftest.checking) begin
      handovers[HARNESSES-1] <= handovers[HARNESSES-1] + int'(u_selftest.handed);
      releases[HARNESSES-1] <= releases[HARNESSES-1] + int'(u_selftest.released);
      mismatches[HARNESSES-1] <= mismatches[HARNESSES-1]
          + int'(u_selftest.diverged && u_selftest.oldest.running);
      marked[HARNESSES-1] <= 0;
    end
  end

  // Shaped words are sampled at the edge that ends their cycle
  always @(posedge clk) begin
    main_history[0] <= main_now;
    for (int k = 1; k < MAX_DELAY; k++) main_history[k] <= main_history[k-1];
  end

  // Stimulus of the next cycle. Faults are rare so that most runs reach the
  // cores' release and carry traffic for a while.
  always @(negedge clk) begin
    for (int h = 0; h < HARNESSES; h++) begin
      logic [SELFTEST_WIDTH-1:0] word;
      main_valid[h]   <= ($urandom_range(9) < 7);
      main_payload[h] <= PAYLOAD_W'($urandom());
      main_side[h]    <= ($urandom_range(7) == 0) ? SELFTEST_SIDE_W'($urandom()) : main_side[h];

      word = main_history[delay_of(h)-1][h];
      if ($urandom_range(2999) == 0) begin
        word = word ^ (SELFTEST_WIDTH'(1) << $urandom_range(width_of(h) - 1));
      end
      {chk_side[h], chk_valid[h], chk_payload[h]} <= word;

      if (reset_left[h] > 0) begin
        reset_left[h]--;
      end else if ($urandom_range(4999) == 0) begin
        reset_left[h] = 1 + $urandom_range(3);
      end
      rst_n[h] <= (reset_left[h] == 0);

      if (request_left[h] > 0) begin
        request_left[h]--;
      end else if ($urandom_range(1499) == 0) begin
        request_left[h] = 1 + $urandom_range(12);
      end
      core_reset_req[h] <= (request_left[h] != 0);
    end

    chk_fault <= ($urandom_range(
        199
    ) == 0) ? SELFTEST_WIDTH'(1) << $urandom_range(
        SELFTEST_WIDTH - 1
    ) : '0;
    sys_ready <= ($urandom_range(9) < 7);
    sys_rvalid <= ($urandom_range(9) < 4);
    sys_data <= 1'($urandom());
  end

  int idle;

  initial begin
    void'($urandom(11));
    rst_n          = '0;
    core_reset_req = '0;
    chk_fault      = '0;
    marker         = PAYLOAD_W'($urandom());
    for (int h = 0; h < HARNESSES; h++) begin
      reset_left[h]   = 3;
      request_left[h] = 0;
      main_side[h]    = '0;
      reset_word[h]   = SELFTEST_WIDTH'($urandom());
    end
    repeat (CYCLES) @(posedge clk);
    $display("%0d cycles", CYCLES);
    idle = 0;
    for (int h = 0; h < HARNESSES; h++) begin
      $display(
          "harness %0d: %0d handovers, %0d core releases, %0d mismatches, %0d marked handovers", h,
          handovers[h], releases[h], mismatches[h], marked[h]);
      if (handovers[h] == 0 || releases[h] == 0 || mismatches[h] == 0) idle++;
    end
    if (marked[0] == 0 || marked[1] == 0 || marked[4] == 0) idle++;
    if (idle != 0) begin
      $display("a harness saw no traffic, release, mismatch or marked request");
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
