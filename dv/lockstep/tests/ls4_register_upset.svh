// Design review LS4: a flipped bit of the release register while the system stalls it,
// which holds sys_req.valid low in that cycle and drops it with the queue behind it, and a
// flipped bit of the sys_side register, seen once and seen again at a later flip
class lb_ls_ls4_register_upset extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task release_round(int unsigned behind);
    longint unsigned x;
    req_t dropped[$];
    system.ready_pct = 0;
    while (!(vif.sys_req.valid && !vif.sys_rsp.ready && model.fifo.size() >= behind)) after_edge();
    wait_cycles($urandom_range(0, 3));
    first_error = NEVER;
    queued_requests(0, dropped);
    dropped.push_front(vif.sys_req);
    x = now();
    upset_release($urandom_range(0, REQ_W - 2));
    @(negedge vif.clk);
    lb_ls_report::check(!vif.sys_req.valid, now(), "sys_req.valid in the cycle of a release upset");
    after_edge();
    system.ready_pct = 100;
    expect_error(x + 1, "release register");
    expect_never_handed(dropped, 40, "release register upset");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a release register upset");
    mark(MARK_RELEASE_ERROR);
    system.ready_pct = 80;
    recover();
  endtask

  task side_round();
    longint unsigned x;
    logic slverr;
    wait_cycles($urandom_range(20, 50));
    first_error = NEVER;
    x = now();
    upset_side_once($urandom_range(0, SIDE_W - 1));
    expect_error(x + 1, "sys_side register");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a sys_side upset");

    // Seen once: QUEUE_ERROR stays clear after the clear, until the next flip
    apb_write(ADDR_STATUS, 32'h2, slverr);
    wait_cycles(5);
    read_expect(ADDR_STATUS, 32'h0000_0B00, 32'h0000_0F0F, "STATUS after clearing QUEUE_ERROR");
    upset_side_once($urandom_range(0, SIDE_W - 1));
    wait_cycles(3);
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a second sys_side upset");
    mark(MARK_SIDE_ERROR);
    recover();
  endtask

  task body();
    watchdog_limit = 40_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 2;
    power_on(3);
    release_round(0);
    release_round(1);
    release_round(4);
    side_round();
    side_round();
    drain();
  endtask

endclass
