// Memory BIST reference integration with the fault RAM model, scoreboards and port checks
module lb_mbist_tb_top;
  import lb_mbist_pkg::*;
  import lb_mbist_fault_pkg::*;
  import lb_mbist_model_pkg::*;
  import lb_mbist_tb_pkg::*;
  import lb_mbist_env_pkg::*;
  import lb_mbist_test_pkg::*;

  localparam lb_mbist_cfg_t CFG = tb_cfg();
  localparam int unsigned NUM_MEMS = int'(CFG.num_mems);

  import "DPI-C" function void exit(input int status);

  lb_mbist_tb_if tb ();
  lb_mbist_env   env;

  // Clock. The cycle number is updated before the rising edge, so every process woken by
  // the edge reads the new number, and a falling edge sees the number of its own cycle.
  initial begin
    tb.clk = 1'b0;
    tb.edge_count = 0;
    forever begin
      #5;
      tb.edge_count = tb.edge_count + 1;
      lb_mbist_fault_pkg::cycle = tb.edge_count;
      tb.clk = 1'b1;
      #5;
      tb.clk = 1'b0;
    end
  end

  // Design
  lb_mbist_top #(
      .CFG(CFG)
  ) dut (
      .clk     (tb.clk),
      .rst_n   (tb.rst_n),
      .fn_rst_n(tb.fn_rst_n[NUM_MEMS-1:0]),
      .apb_req (tb.apb_req),
      .apb_rsp (tb.apb_rsp),
      .start   (tb.start),
      .busy    (tb.busy),
      .irq     (tb.irq),
      .fn_req  (tb.fn_req[NUM_MEMS-1:0]),
      .fn_rsp  (tb.fn_rsp[NUM_MEMS-1:0])
  );

  lb_mbist_port_checks #(
      .CFG(CFG)
  ) u_checks (
      .clk       (tb.clk),
      .edge_count(tb.edge_count),
      .rst_n     (tb.rst_n),
      .fn_rst_n  (tb.fn_rst_n[NUM_MEMS-1:0]),
      .apb_req   (tb.apb_req),
      .apb_rsp   (tb.apb_rsp),
      .busy      (tb.busy),
      .irq       (tb.irq),
      .fn_req    (tb.fn_req[NUM_MEMS-1:0]),
      .fn_rsp    (tb.fn_rsp[NUM_MEMS-1:0])
  );

  lb_mbist_tb_cover #(
      .NUM_MEMS(NUM_MEMS)
  ) u_cover (
      .tb(tb)
  );

  initial begin
    foreach (tb.notes[i]) tb.notes[i] = 0;
    tb.rst_n = 1'b1;
    tb.fn_rst_n = '1;
    tb.start = 1'b0;
    tb.apb_req = '0;
    tb.fn_req = '0;
  end

  // Random valid requests at the rates the test sets, with address bits above the memory
  // that the collar must ignore
  always @(posedge tb.clk) begin
    if (env != null) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        lb_mbist_fn_req_t req;
        int unsigned addr;
        req = '0;
        if ($urandom_range(0, 99) < env.traffic_rate[m]) begin
          if (env.traffic_pool[m].size() > 0) begin
            addr = env.traffic_pool[m][$urandom_range(0, env.traffic_pool[m].size() - 1)];
          end else begin
            addr = $urandom_range(0, words(CFG.mem[m]) - 1);
          end
          if ($urandom_range(0, 3) == 0) addr |= $urandom() << CFG.mem[m].addr_bits;
          req.valid = 1'b1;
          req.write = $urandom_range(0, 99) < env.traffic_writes[m];
          req.addr = ADDR_W'(addr);
          req.wdata = {$urandom(), $urandom()};
        end
        tb.fn_req[m] <= req;
      end
    end
  end

  always @(negedge tb.clk) begin
    if (env != null) begin
      env.monitor();
      if (tb.edge_count > env.watchdog_limit) begin
        lb_mbist_report::error(tb.edge_count, $sformatf("watchdog: the test did not end within %0d cycles",
                                                        env.watchdog_limit));
        finish_test();
      end
    end
  end

  // The last line of every test is PASS or FAIL
  function automatic void finish_test();
    $display("%0d cycles, %0d checks, %0d test operations matched, %0d errors", tb.edge_count,
             lb_mbist_report::checks, env == null ? 0 : env.stream.matched, lb_mbist_report::errors);
    if (lb_mbist_report::errors == 0) begin
      $display("PASS");
      exit(0);
    end
    $display("FAIL");
    exit(1);
  endfunction

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "post_default";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d, %s build", name, seed, CFG.post_enable ? "POST" : "no-POST");
    env = create(name, tb, CFG);
    if (env == null) lb_mbist_report::error(0, $sformatf("unknown test %s", name));
    else env.body();
    finish_test();
  end

endmodule
