// Functional traffic held off and released around the test of each memory

class lb_mbist_traffic_hold extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned start_cycle;
    watchdog_limit = 100_000;
    power_on(5);
    for (int m = 0; m < int'(num_mems); m++) address_pool(m, 12);
    traffic(300, 100);

    // Requests on every port in every cycle, through a run of every memory, from both
    // start sources. Each memory is taken while the others keep serving.
    for (int m = 0; m < int'(num_mems); m++) traffic_rate[m] = 100;
    write_program(mats_plus(8'h07));
    start_apb(start_cycle);
    wait_run_end();
    show_run("MATS+ on every memory under full traffic");
    check_outcome();
    for (int m = 0; m < int'(num_mems); m++) traffic_writes[m] = 30;
    write_program(make_prog('{march(ORDER_EITHER, "w1"), march(ORDER_DOWN, "r1w0"), march(ORDER_UP, "r0")},
                            4'b1001, 1'b1, 8'h05));
    start_pin(start_cycle);
    wait_run_end();
    show_run("memories 0 and 2 under full traffic");
    check_outcome();
    traffic(300, 100);
    for (int m = 0; m < int'(num_mems); m++) begin
      $display("memory %0d: %0d writes, %0d reads answered", m, fn.writes[m], fn.answered[m]);
    end
  endtask
endclass
