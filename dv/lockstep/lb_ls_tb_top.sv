// Lockstep comparator reference integration with two behavioural cores and a system model
module lb_ls_tb_top;
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;
  import lb_ls_model_pkg::*;
  import lb_ls_env_pkg::*;
  import lb_ls_test_pkg::*;

  localparam lb_lockstep_cfg_t CFG = tb_cfg();
  localparam int unsigned DELAY = int'(CFG.delay);

  import "DPI-C" function void exit(input int status);

  lb_ls_tb_if tb ();
  lb_ls_fault_if faults ();
  lb_ls_env env;

  // Clock. The cycle number is updated before the rising edge, so every process woken by
  // the edge reads the new number, and a falling edge sees the number of its own cycle.
  initial begin
    tb.clk = 1'b0;
    tb.edge_count = 0;
    forever begin
      #5;
      tb.edge_count = tb.edge_count + 1;
      tb.clk = 1'b1;
      #5;
      tb.clk = 1'b0;
    end
  end

  // Design
  lb_lockstep_top #(
      .CFG(CFG)
  ) dut (
      .clk           (tb.clk),
      .rst_n         (tb.rst_n),
      .core_reset_req(tb.core_reset_req),
      .main_rst_n    (tb.main_rst_n),
      .chk_rst_n     (tb.chk_rst_n),
      .main_req      (tb.main_req),
      .main_side     (tb.main_side),
      .main_rsp      (tb.main_rsp),
      .chk_req       (tb.chk_req),
      .chk_side      (tb.chk_side),
      .chk_rsp       (tb.chk_rsp),
      .sys_req       (tb.sys_req),
      .sys_side      (tb.sys_side),
      .sys_rsp       (tb.sys_rsp),
      .err           (tb.err),
      .err_n         (tb.err_n),
      .apb_req       (tb.apb_req),
      .apb_rsp       (tb.apb_rsp)
  );

  // Cores
  lb_ls_tb_core u_main_core (
      .clk        (tb.clk),
      .rst_n      (tb.main_rst_n),
      .program_in (tb.main_program),
      .rsp        (tb.main_rsp),
      .req        (tb.main_req),
      .side       (tb.main_side),
      .state_flip (tb.main_state_flip),
      .output_flip(tb.main_output_flip)
  );

  lb_ls_tb_core u_chk_core (
      .clk        (tb.clk),
      .rst_n      (tb.chk_rst_n),
      .program_in (tb.chk_program),
      .rsp        (tb.chk_rsp),
      .req        (tb.chk_req),
      .side       (tb.chk_side),
      .state_flip (tb.chk_state_flip),
      .output_flip(tb.chk_output_flip)
  );

  lb_ls_tb_faults #(.ADDR_BITS($clog2(int'(CFG.queue_depth)))) u_faults (.fault(faults));

  lb_ls_tb_cover #(.CFG(CFG)) u_cover (.tb(tb));

  initial begin
    foreach (tb.notes[i]) tb.notes[i] = 0;
    tb.rst_n = 1'b0;
    tb.core_reset_req = 1'b0;
    tb.apb_req = '0;
    tb.sys_rsp = '0;
    tb.main_program = default_program();
    tb.chk_program = default_program();
    tb.main_state_flip = '0;
    tb.chk_state_flip = '0;
    tb.main_output_flip = '0;
    tb.chk_output_flip = '0;
  end

  // System pins, core programs and fault hooks of the cycle that starts. The checker takes
  // the program N cycles after the main core, as it takes everything else.
  lb_ls_program_t program_line[DELAY];

  initial foreach (program_line[k]) program_line[k] = default_program();

  always @(posedge tb.clk) begin
    if (env != null) begin
      tb.sys_rsp <= env.system.next;
      tb.main_output_flip <= env.output_flip(0, tb.edge_count);
      tb.chk_output_flip <= env.output_flip(1, tb.edge_count);
      tb.main_state_flip <= env.state_flip(0, tb.edge_count);
      tb.chk_state_flip <= env.state_flip(1, tb.edge_count);
      tb.main_program <= env.prog;
      program_line[0] <= env.prog;
      for (int k = 1; k < DELAY; k++) program_line[k] <= program_line[k-1];
      tb.chk_program <= program_line[DELAY-1];
    end
  end

  always @(negedge tb.clk) begin
    if (env != null) begin
      env.monitor();
      if (tb.edge_count > env.watchdog_limit) begin
        lb_ls_report::error(tb.edge_count, $sformatf(
                            "watchdog: the test did not end within %0d cycles", env.watchdog_limit
                            ));
        finish_test();
      end
    end
  end

  // The last line of every test is PASS or FAIL
  function automatic void finish_test();
    $display("%0d cycles, %0d checks, %0d requests accepted, %0d handed to the system, %0d errors",
             tb.edge_count, lb_ls_report::checks, env == null ? 0 : env.accepts,
             env == null ? 0 : env.system.handed, lb_ls_report::errors);
    if (lb_ls_report::errors == 0) begin
      $display("PASS");
      exit(0);
    end
    $display("FAIL");
    exit(1);
  endfunction

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "full_rate";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d, N %0d, Q %0d, group_bits %0d, max_outstanding %0d", name, seed,
             CFG.delay, CFG.queue_depth, CFG.group_bits, CFG.max_outstanding);
    env = create(name, tb, CFG);
    if (env == null) begin
      lb_ls_report::error(0, $sformatf("unknown test %s", name));
    end else begin
      env.fault = faults;
      env.body();
    end
    finish_test();
  end

endmodule
