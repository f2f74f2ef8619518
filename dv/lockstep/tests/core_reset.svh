// Core resets in mid-traffic with responses outstanding: the responses are discarded,
// nothing accepted before the request is lost, and the first request after the release
// is accepted in its first cycle
class lb_ls_core_reset extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned e;
    longint unsigned discarded;
    logic [31:0] data;
    watchdog_limit = 30_000;
    power_on(3);
    system.irq_pct = 1;

    for (int round = 0; round < 8; round++) begin
      system.ready_pct   = round % 2 == 0 ? 100 : 60;
      system.latency_min = 4;
      system.latency_max = 4 + 3 * round;
      wait_cycles($urandom_range(60, 200));
      discarded = model.discards;
      note(NOTE_CORE_RESET_TRAFFIC);
      core_reset_checked(round % 3 == 0 ? 1 : $urandom_range(2, 3 * delay + 6), e);
      lb_ls_report::check(accept_at_release, core_release,
                          "the boot request in the first cycle after the release was not accepted");
      lb_ls_report::check(model.discards > discarded, now(), $sformatf(
                          "round %0d: no response was discarded", round));
    end

    drain();
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the core resets");
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
