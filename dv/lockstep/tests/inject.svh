// APB injection into the lowest and highest bit of every group: flags in c + 3, error pair
// from c + 4, SYNDROME, COUNT and the W1C clears; and the refused writes (during the
// self-test, with the cores in reset, while contained, and BIT >= W)
class lb_ls_inject extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task refused(logic [31:0] data, string what);
    logic slverr;
    apb_write(ADDR_INJECT, data, slverr);
    lb_ls_report::check(slverr, access_cycle, $sformatf("INJECT %0d %s was not refused", data, what
                        ));
  endtask

  task taken(int unsigned b);
    longint unsigned c;
    logic slverr;
    logic [31:0] expected;
    wait_cycles($urandom_range(10, 40));
    first_error = NEVER;
    apb_write(ADDR_INJECT, 32'(b), slverr);
    c = access_cycle;
    lb_ls_report::check(!slverr, c, $sformatf("INJECT %0d refused while running", b));
    expect_error(c + 4, $sformatf("INJECT %0d completed in cycle %0d", b, c));
    expected = '0;
    expected[model.group_of(b)] = 1'b1;
    read_expect(ADDR_SYNDROME, expected, '1, $sformatf("SYNDROME after INJECT %0d", b));
    read_expect(ADDR_COUNT, 32'h1, '1, $sformatf("COUNT after INJECT %0d", b));
    expect_status(STATUS_MISMATCH, 1'b1, "STATUS after an injection");
    mark(MARK_INJECT_GROUP);
  endtask

  task body();
    longint unsigned e;
    longint unsigned r;
    logic slverr;
    logic [31:0] data;
    watchdog_limit = 60_000;
    // An injection drops requests that the pins show as clean
    internal_faults = 1'b1;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 1;

    // In the first cycle after the block reset and while the cores wait for the walk
    fork
      block_reset(3, r);
      begin
        apb_write(ADDR_INJECT, 32'd0, slverr, now() + 4);
        lb_ls_report::check(slverr, access_cycle,
                            "INJECT in the first cycle after the block reset");
      end
    join
    lb_ls_report::check(
        access_cycle == r, access_cycle, $sformatf(
        "INJECT in cycle %0d, the first cycle after the block reset is %0d", access_cycle, r));
    wait_running();
    wait_cycles(20);

    for (int unsigned g = 0; g < num_groups; g++) begin
      for (int high = 0; high < 2; high++) begin
        taken(group_bit(g, high));

        // Refused while contained, and nothing changes
        refused(32'(group_bit((g + 1) % num_groups)), "while contained");
        mark(MARK_MEET_INJECT_CONTAINED);
        read_expect(ADDR_COUNT, 32'h1, '1, "COUNT after a refused injection");

        // Sticky bits: a write of 0 changes nothing, 1 clears MISMATCH, SYNDROME and COUNT
        apb_write(ADDR_STATUS, 32'h0, slverr);
        expect_status(STATUS_MISMATCH, 1'b1, "STATUS after writing 0");
        apb_write(ADDR_STATUS, 32'h1, slverr);
        read_expect(ADDR_STATUS, 32'h0000_0B00, 32'h0000_0F0F, "STATUS after clearing MISMATCH");
        read_expect(ADDR_SYNDROME, 32'h0, '1, "SYNDROME after clearing MISMATCH");
        read_expect(ADDR_COUNT, 32'h0, '1, "COUNT after clearing MISMATCH");
        recover();
      end
    end

    // BIT >= W while running
    first_error = NEVER;
    refused(32'(width), "with BIT = W");
    refused(32'd255, "with BIT = 255");
    refused(32'h0000_0100 | 32'(width), "with BIT = W and upper bits set");
    wait_cycles(10);
    lb_ls_report::check(first_error == NEVER, now(), "a refused injection gave an error");
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after refused injections");

    // With the cores in reset before the walk, then during the walk
    core_reset(2 * delay + 2, e);
    refused(32'd1, "with the cores in reset");
    mark(MARK_MEET_INJECT_RESET);
    at_cycle(walk_start(e, 2 * delay + 2) + width / 2);
    refused(32'd2, "during the self-test");
    mark(MARK_MEET_INJECT_SELFTEST);
    wait_running();
    lb_ls_report::check(core_release == walk_start(e, 2 * delay + 2) + width + 3, now(),
                        "the self-test after refused injections did not pass in time");
    read_expect(ADDR_SELFTEST, 32'h3, 32'h3, "SELFTEST after refused injections");
    lb_ls_report::check(first_error == NEVER, now(), "a refused injection gave an error");
    wait_cycles(50);
    drain();
  endtask

endclass
