// POST of the netlist: cycle-exact against the model for the first intervals, then an abort

  import "DPI-C" function void exit(input int status);

  longint unsigned watchdog_limit = 64'd6_000_000;

  task automatic finish_test();
    int unsigned failures;
    failures = sb.errors + u_checks.failures + u_timing.failures + u_apb.wait_errors;
    $display("%0d cycles, %0d checks, %0d scoreboard errors, %0d assertion failures",
             edge_count, sb.checks, sb.errors, u_checks.failures + u_timing.failures);
    if (failures == 0) begin
      $display("PASS");
      exit(0);
    end
    $display("FAIL");
    exit(1);
  endtask

  // An aborted POST stays pending with the CUT in reset, which the scoreboard does not follow,
  // so the test checks the end itself: the kill, the request withdrawn, DONE and ABORTED after
  // the re-reset and isolation hold, and no output moving until the retry
  task automatic post_abort(int unsigned intervals);
    logic [31:0] status;
    logic [31:0] expected;
    logic slverr;
    longint unsigned kill_edge;
    u_pmu.raise_abort();
    kill_edge = u_pmu.abort_edge;
    while (pmu_req) @(posedge clk);
    sb.check(edge_count <= kill_edge + ABORT_BOUND + 1, edge_count,
             $sformatf("pmu_req fell %0d cycles after the abort edge", edge_count - kill_edge));
    sb.paused = 1'b1;
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      sb.check(!cut_req.test_mode && !cut_req.se && !cut_req.clk_en_core && !cut_req.clk_en_half &&
               !cut_req.rst_n && cut_req.si == '0 && iso_active && !pmu_req && fail_lock,
               edge_count, $sformatf("aborted POST: %s, isolation %0b, pmu_req %0b, lock %0b",
                                     show(cut_req), iso_active, pmu_req, fail_lock));
    end
    expected = 32'h0000_0000;
    expected[0] = 1'b1;
    expected[1] = 1'b1;
    expected[3] = 1'b1;
    expected[4] = 1'b1;
    expected[6] = 1'b1;
    expected[8] = 1'b1;
    expected[23:16] = 8'((1 << intervals) - 1);
    u_apb.transfer(1'b0, ADDR_STATUS, '0, '0, status, slverr);
    sb.check(!slverr && status == expected, edge_count,
             $sformatf("STATUS %h after the abort, expected %h", status, expected));
    $display("%0d: POST aborted after %0d intervals, STATUS %h", edge_count, intervals, status);
  endtask

  // The POST program of the netlist has golden signatures of zero, so every interval that
  // completes is a mismatch and FAIL_MAP shows which signatures were compared. Its signatures
  // are checked bit for bit against the model at lb_cmp's signature strobe.
  task automatic gls_post();
    int unsigned intervals;
    logic [31:0] status;
    logic [31:0] expected;
    logic slverr;
    if (!$value$plusargs("intervals=%d", intervals)) intervals = 2;
    if (intervals > int'(CFG.post.intervals)) intervals = int'(CFG.post.intervals);
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;

    // Reset from the first edge, then POST at the release
    @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    reset_applied = 1'b1;
    repeat (5) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    sb.arm(CFG.post, SRC_POST);

    // Abort after the signature of the last interval wanted, unless that is the whole POST
    while (sb.busy() && sb.signatures_seen < intervals) @(posedge clk);
    $display("%0d: %0d signatures checked", edge_count, sb.signatures_seen);
    if (intervals < int'(CFG.post.intervals)) begin
      post_abort(intervals);
    end else begin
      while (sb.busy()) @(posedge clk);
      repeat (16) @(posedge clk);
      u_apb.transfer(1'b0, ADDR_STATUS, '0, '0, status, slverr);
      expected = sb.status_after(1'b0);
      sb.check(!slverr && status == expected && sb.result.fail_map == '1, edge_count,
               $sformatf("STATUS %h, expected %h", status, expected));
      $display("%0d: POST done, STATUS %h", edge_count, status);
    end
  endtask

  initial begin
    $display("test gls_post on the synthesized lb_field");
    gls_post();
    finish_test();
  end

  always @(posedge clk) begin
    if (edge_count > watchdog_limit) begin
      sb.error(edge_count, $sformatf("watchdog: no end after %0d cycles", watchdog_limit));
      finish_test();
    end
  end
