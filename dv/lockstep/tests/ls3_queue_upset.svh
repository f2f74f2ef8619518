// Design review LS3: a flipped bit in a waiting queue entry with entries behind it, under
// backpressure. Nothing from that entry on reaches the system, before or after the core
// reset, and the dropped requests are not open after it: the main core gets exactly
// max_outstanding requests accepted before the first response
class lb_ls_ls3_queue_upset extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task round(int unsigned position);
    req_t dropped[$];
    bit held;
    longint unsigned accepted_before;
    longint unsigned limit_cycle;
    system.ready_pct = 0;
    while (!(model.fifo.size() >= position + 3 && !vif.sys_rsp.ready)) after_edge();
    first_error = NEVER;
    queued_requests(position, dropped);
    upset_entry(position, $urandom_range(0, fault.entry_bits() - 1), held);
    lb_ls_report::check(held, now(), "no stored entry to upset");
    system.ready_pct = 30;
    expect_never_handed(dropped, 80, $sformatf("entries from position %0d", position));
    lb_ls_report::check(first_error != NEVER, now(), "a flipped queue entry gave no error");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a queue entry upset");
    mark(MARK_ENTRY_ERROR);

    // Responses far apart after the reset, so that the open count limits the accepts
    system.ready_pct = 100;
    wait_cycles(20);
    lb_ls_report::check(!system.busy(), now(), "responses still due before the core reset");
    system.latency_min = 3 * model.max_open;
    system.latency_max = 3 * model.max_open;
    accepted_before = accepts;
    recover();
    limit_cycle = core_release + model.max_open + delay + 8;
    at_cycle(limit_cycle);
    lb_ls_report::check(accepts - accepted_before == model.max_open, now(), $sformatf(
                        "%0d requests accepted after the core reset before any response, expected %0d",
                        accepts - accepted_before,
                        model.max_open
                        ));
    expect_never_handed(dropped, 40, "dropped entries after the core reset");
    system.latency_min = 1;
    system.latency_max = 4;
    drain();
  endtask

  task body();
    watchdog_limit = 40_000;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);
    for (int unsigned position = 0; position < 3; position++) begin
      wait_cycles($urandom_range(40, 80));
      round(position);
    end
  endtask

endclass
