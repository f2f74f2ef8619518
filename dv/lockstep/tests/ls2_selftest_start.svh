// Design review LS2: the self-test passes after a one-cycle reset request and with core
// reset outputs that are not zero, in exactly the specification's number of cycles
class lb_ls_ls2_selftest_start extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned e;
    longint unsigned walk;
    watchdog_limit   = 20_000;
    prog.boot_addr   = 32'hFFFF_FFFC;
    prog.sleep_level = 8'hFF;
    power_on(3);
    read_expect(ADDR_SELFTEST, 32'h3, 32'h3, "SELFTEST after power-on");

    // One-cycle requests, under traffic and idle, and with every reset output bit set
    for (int round = 0; round < 6; round++) begin
      wait_cycles($urandom_range(30, 90));
      note(NOTE_SHORT_RESET_REQUEST);
      prog.halt = round >= 3;
      prog.boot_addr = round % 2 == 0 ? 32'h8000_0400 : 32'hFFFF_FFFC;
      prog.sleep_level = round % 2 == 0 ? 8'h81 : 8'hFF;
      core_reset_checked(1, e);
    end
    prog.halt = 1'b0;

    // A second one-cycle request in the middle of the walk stops it, and the walk starts
    // again in the cycle after the request is seen low
    wait_cycles(50);
    core_reset(1, e);
    walk = e + 2 * delay + 4;
    at_cycle(walk + width / 2 - 2);
    core_reset_checked(1, e, 0, 1'b0);
    read_expect(ADDR_SELFTEST, 32'h3, 32'h3, "SELFTEST after the stopped walk");
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the self-tests");
    wait_cycles(100);
    drain();
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
