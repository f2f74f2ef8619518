// Random backpressure, response latency, interrupts and bus errors on fault-free traffic
class lb_ls_backpressure extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    watchdog_limit = 40_000;
    power_on(3);
    system.irq_pct = 2;
    system.error_pct = 5;

    // Stalls, long latencies, then both, then gaps in the requests
    system.ready_pct = 40;
    system.latency_min = 1;
    system.latency_max = 3;
    wait_cycles(1500);
    system.ready_pct   = 100;
    system.latency_min = 8;
    system.latency_max = 20;
    wait_cycles(1500);
    system.ready_pct   = 70;
    system.latency_min = 1;
    system.latency_max = 12;
    wait_cycles(1500);
    prog.gap_thr = 6;
    system.ready_pct = 85;
    wait_cycles(1500);
    drain();
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
    lb_ls_report::check(sys_check.released > 3000, now(), $sformatf(
                        "only %0d requests reached the system", sys_check.released));
  endtask

endclass
