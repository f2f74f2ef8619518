// Fault-free traffic with a ready system: one request a cycle and the release latency N + 3
class lb_ls_full_rate extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task window(int unsigned latency, int unsigned cycles, bit full = 1'b1);
    longint unsigned accepted_before;
    system.latency_min = latency;
    system.latency_max = latency;
    wait_cycles(40);
    sys_check.clear_latency();
    accepted_before = accepts;
    wait_cycles(cycles);
    lb_ls_report::check((accepts - accepted_before == cycles) == full, now(), $sformatf(
                        "response latency %0d: %0d requests accepted in %0d cycles",
                        latency,
                        accepts - accepted_before,
                        cycles
                        ));
    lb_ls_report::check(sys_check.latency_min == delay + 3 && sys_check.latency_max == delay + 3,
                        now(), $sformatf(
                        "release latency %0d to %0d cycles, expected %0d",
                        sys_check.latency_min,
                        sys_check.latency_max,
                        delay + 3
                        ));
    note(NOTE_FULL_RATE);
  endtask

  task body();
    int unsigned longest;
    watchdog_limit   = 20_000;
    system.ready_pct = 100;
    power_on(4);

    // The shortest response latency, the longest that max_outstanding sustains, and one
    // cycle more, which must not sustain one request a cycle
    longest = int'(cfg.max_outstanding) - delay - 5;
    window(1, 600);
    window(longest, 600);
    window(longest + 1, 300, 1'b0);
    drain();
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
