// Self-test length: r + N + W + 5 after the block reset and e' + W + 5 after a core reset
// request of at least 2N + 2 cycles, idle and under traffic
class lb_ls_selftest_length extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned e;
    logic [31:0] data;
    watchdog_limit = 20_000;
    system.latency_min = 2;
    system.latency_max = 6;
    power_on(2);
    read_expect(ADDR_SELFTEST, 32'h3, 32'h3, "SELFTEST after power-on");
    read_expect(ADDR_SIZE, {18'd0, 6'(num_groups), 8'(width)}, '1, "SIZE");

    // Idle cores, then traffic, with requests of 2N + 2 cycles and longer
    prog.halt = 1'b1;
    wait_cycles(30);
    core_reset_checked(2 * delay + 2, e);
    wait_cycles(10);
    core_reset_checked(2 * delay + 9, e);
    prog.halt = 1'b0;
    wait_cycles(200);
    core_reset_checked(2 * delay + 2, e);
    wait_cycles(150);
    core_reset_checked(40, e);

    // A block reset of one cycle in mid-traffic
    wait_cycles(100);
    power_on(1);
    wait_cycles(100);
    drain();
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the resets");
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
