// The fault helpers once each against the model: upsets of the compare registers, a held
// compare bit that the self-test finds, and upsets of the release register, the sys_side
// register and a stored queue entry
class lb_ls_fault_hooks extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Core reset after an error, then clear the sticky bits
  task recover();
    longint unsigned e;
    logic slverr;
    wait_cycles(10);
    core_reset_checked(2 * delay + 2, e);
    apb_write(ADDR_STATUS, 32'hF, slverr);
    sys_check.drops_allowed = 1'b0;
    sys_check.unstable_allowed = 1'b0;
  endtask

  task expect_error(longint unsigned x, string what);
    at_cycle(x + 4);
    lb_ls_report::check(first_error == x, now(), $sformatf(
                        "%s: error pair from cycle %0d, expected %0d", what, first_error, x));
  endtask

  task body();
    longint unsigned c;
    longint unsigned e;
    int unsigned b;
    bit held;
    int unsigned entry_bit;
    logic slverr;
    logic [31:0] data;
    watchdog_limit = 40_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);

    // Compare registers: the checker's, then every stage of the main side
    wait_cycles(40);
    first_error = NEVER;
    b = $urandom_range(0, width - 1);
    c = now();
    upset_chk_word(b);
    expect_error(c + 2, $sformatf("checker compare register bit %0d", b));
    recover();
    for (int unsigned stage = 0; stage <= delay; stage++) begin
      wait_cycles(30);
      first_error = NEVER;
      b = $urandom_range(0, width - 1);
      c = now();
      upset_main_stage(stage, b);
      expect_error(c + delay - stage + 2, $sformatf("main stage %0d bit %0d", stage, b));
      recover();
    end

    // A checker compare bit held at its reset value through the self-test
    wait_cycles(30);
    b = $urandom_range(0, width - 1);
    core_reset(2 * delay + 2, e);
    at_cycle(e + 2 * delay + 3);
    hold_chk_word(b, model.chk_cmp[b]);
    wait_cycles(width + 20);
    read_expect(ADDR_SELFTEST, 32'h1 | b << SELFTEST_FAIL_BIT_LSB, 32'h0000_FF03, $sformatf(
                "SELFTEST with compare bit %0d held", b));
    free_chk_word(b);
    recover();

    // Release register while the system stalls, then the sys_side register
    system.ready_pct = 20;
    wait_cycles(30);
    while (!(vif.sys_req.valid && model.fifo.size() > 1)) after_edge();
    first_error = NEVER;
    c = now();
    upset_release($urandom_range(0, REQ_W - 2));
    expect_error(c + 1, "release register");
    system.ready_pct = 80;
    recover();
    wait_cycles(30);
    first_error = NEVER;
    c = now();
    upset_side($urandom_range(0, SIDE_W - 1));
    expect_error(c + 1, "sys_side register");

    // The register is left as it is, but its error is seen once, so a write of 1 clears
    // QUEUE_ERROR for good
    wait_cycles(20);
    apb_write(ADDR_STATUS, 32'h2, slverr);
    apb_read(ADDR_STATUS, data);
    power_on(2);

    // The second stored entry behind the head
    if (!$value$plusargs("entry_bit=%d", entry_bit)) entry_bit = 10;
    system.ready_pct = 10;
    wait_cycles(30);
    while (model.fifo.size() < 3) after_edge();
    upset_entry(1, entry_bit, held);
    lb_ls_report::check(held, now(), "no stored entry to upset");
    system.ready_pct = 80;
    wait_cycles(60);
    lb_ls_report::check(model.st_queue_error, now(), "the model saw no queue error");
    recover();
    drain();
  endtask

endclass
