// Design review LS1: core resets during full-rate traffic and during idle, with side-band
// and request outputs that differ from their reset values, raise no flag and no error
class lb_ls_ls1_core_reset extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned e;
    watchdog_limit = 20_000;
    system.latency_min = 2;
    system.latency_max = 2;
    power_on(3);

    // Full rate
    for (int round = 0; round < 3; round++) begin
      wait_cycles($urandom_range(50, 120));
      lb_ls_report::check(
          vif.main_req.valid && vif.main_rsp.ready && vif.main_side != prog.sleep_level, now(),
          "the core is not at full rate with a running side-band level");
      note(NOTE_CORE_RESET_TRAFFIC);
      core_reset_checked(round == 1 ? 1 : 2 * delay + 3, e);
    end

    // Idle cores whose side-band and address outputs move with interrupts
    prog.halt = 1'b1;
    system.irq_pct = 5;
    for (int round = 0; round < 3; round++) begin
      wait_cycles($urandom_range(50, 120));
      lb_ls_report::check(vif.main_side != prog.sleep_level, now(),
                          "the idle core shows its reset side-band level");
      note(NOTE_CORE_RESET_IDLE);
      core_reset_checked(round == 1 ? 1 : 2 * delay + 3, e);
    end
    system.irq_pct = 0;
    prog.halt = 1'b0;
    wait_cycles(100);
    drain();
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the core resets");
    read_expect(ADDR_COUNT, 32'h0, '1, "COUNT after the core resets");
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
