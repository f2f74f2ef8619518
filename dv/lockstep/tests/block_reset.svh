// The block reset alone in mid-traffic, with an APB access in the first cycle after it and
// a core request in the first cycle after the cores are released
class lb_ls_block_reset extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned r;
    logic [31:0] data;
    logic [APB_ADDR_W-1:0] addresses[4];
    logic slverr;
    int unsigned cycles;
    longint unsigned expected;
    watchdog_limit = 30_000;
    addresses = '{ADDR_STATUS, ADDR_SELFTEST, ADDR_CONFIG, ADDR_COUNT};
    power_on(3);
    system.irq_pct = 1;

    for (int round = 0; round < 6; round++) begin
      system.ready_pct   = round % 2 == 0 ? 100 : 50;
      system.latency_min = 1;
      system.latency_max = 2 + 2 * round;
      wait_cycles($urandom_range(80, 300));
      note(NOTE_BLOCK_RESET_TRAFFIC);

      // Sticky state that the block reset must clear
      if (round % 2 == 1) begin
        apb_write(ADDR_INJECT, 32'($urandom_range(0, width - 1)), slverr);
        wait_cycles(delay + 8);
      end
      cycles   = $urandom_range(1, 5);
      expected = now() + 1 + cycles;
      fork
        block_reset(cycles, r);
        apb_read(addresses[round%4], data, expected);
      join
      lb_ls_report::check(
          access_cycle == r, access_cycle, $sformatf(
          "APB access in cycle %0d, the first cycle after the release is %0d", access_cycle, r));
      wait_running();
      lb_ls_report::check(
          core_release == r + delay + width + 5, now(), $sformatf(
          "main_rst_n rose in cycle %0d, expected %0d", core_release, r + delay + width + 5));
      lb_ls_report::check(accept_at_release, core_release,
                          "the boot request in the first cycle after the release was not accepted");
      read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the block reset");
    end

    drain();
  endtask

endclass
