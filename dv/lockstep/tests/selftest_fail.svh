// The self-test with a compare XOR output held at 0 or 1 from the cycle the walk starts:
// SELFTEST_FAIL, FAIL_BIT, the cores held in reset, the error pair from the cycle after
// the failing check, then a passing self-test once the force is released
class lb_ls_selftest_fail extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task held_bit(int unsigned i, bit value);
    longint unsigned e;
    longint unsigned b;
    int unsigned k;
    logic [31:0] expected;
    logic slverr;
    wait_cycles($urandom_range(30, 80));
    first_error = NEVER;
    core_reset(2 * delay + 2, e);
    b = walk_start(e, 2 * delay + 2);
    hold_diff_at(b, i, value);
    k = expected_fail_bit(i, value);
    expect_error(b + k + 3, $sformatf("self-test with XOR output %0d held at %0d", i, value));
    wait_cycles(width + 10);
    lb_ls_report::check(!vif.main_rst_n && !vif.chk_rst_n, now(), $sformatf(
                        "cores released after a failing self-test (bit %0d at %0d)", i, value));
    expected = 32'h1 | k << SELFTEST_FAIL_BIT_LSB;
    read_expect(ADDR_SELFTEST, expected, 32'h0000_FF03, $sformatf(
                "SELFTEST with XOR output %0d held at %0d", i, value));
    expect_status(STATUS_SELFTEST_FAIL, 1'b0, "STATUS after a failing self-test");
    mark(value ? MARK_SELFTEST_STUCK_1 : MARK_SELFTEST_STUCK_0);

    // Released, the next request runs a passing walk
    free_diff(i);
    wait_cycles(5);
    core_reset_checked(3, e, 0, 1'b0);
    read_expect(ADDR_SELFTEST, 32'h3 | k << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03,
                "SELFTEST after the passing self-test");
    apb_write(ADDR_STATUS, 32'hF, slverr);
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the clear");
  endtask

  task body();
    int unsigned last_group;
    watchdog_limit = 40_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);
    last_group = num_groups - 1;

    // First bit, last bit and both sides of the first group boundary
    held_bit(0, 1'b0);
    held_bit(group_bit(0, 1'b1), 1'b0);
    held_bit(group_bit(1), 1'b0);
    held_bit(width - 1, 1'b0);
    held_bit(0, 1'b1);
    held_bit(group_bit(1), 1'b1);
    held_bit(group_bit(last_group), 1'b1);
    held_bit(width - 1, 1'b1);
    wait_cycles(100);
    drain();
  endtask

endclass
