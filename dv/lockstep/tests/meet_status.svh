// Requests that meet on the status and the queue: a MISMATCH clear in a cycle with a new
// mismatch, a clear of another sticky bit in the cycle it is set again, a real mismatch in
// the cycle an injection flips, and a queue error on the entry read while the release
// register is handed over
class lb_ls_meet_status extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Twenty cycles of mismatches, group 0 then group 1, with the clear in the thirteenth
  task clear_mismatch();
    longint unsigned t;
    longint unsigned c;
    logic slverr;
    word_t mask;
    logic [31:0] expected;
    wait_cycles($urandom_range(30, 60));
    t = now() + 5;
    for (int k = 0; k < 20; k++) begin
      mask = '0;
      mask[k<10?group_bit(0) : group_bit(1)] = 1'b1;
      flip_output(0, t + k, mask);
    end
    c = t + delay + 2 + 12;
    apb_write(ADDR_STATUS, 32'h1, slverr, c);
    wait_cycles(20);
    expected = '0;
    expected[model.group_of(group_bit(1))] = 1'b1;
    read_expect(ADDR_SYNDROME, expected, '1, "SYNDROME after a clear with a new mismatch");
    read_expect(ADDR_COUNT, 32'd8, '1, "COUNT after a clear with a new mismatch");
    expect_status(STATUS_MISMATCH, 1'b1, "STATUS after a clear with a new mismatch");
    mark(MARK_MEET_CLEAR_MISMATCH);
    recover();
  endtask

  // PROTOCOL_ERROR from responses with none awaited, QUEUE_ERROR from sys_side flips and
  // SELFTEST_FAIL from a held XOR output, each cleared in the cycle it is set again
  task clear_sticky();
    longint unsigned y;
    longint unsigned x;
    longint unsigned e;
    longint unsigned b;
    logic slverr;
    drain();
    prog.halt = 1'b1;
    wait_cycles(40);
    y = now() + 3;
    system.spurious[y] = 1'b1;
    system.spurious[y+8] = 1'b1;
    apb_write(ADDR_STATUS, 32'h8, slverr, y + 9);
    wait_cycles(4);
    read_expect(ADDR_STATUS, 32'h0000_0208, 32'h0000_0F0F, "PROTOCOL_ERROR cleared as it is set");
    apb_write(ADDR_STATUS, 32'h8, slverr);
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "PROTOCOL_ERROR after a clear");
    prog.halt = 1'b0;

    wait_cycles(30);
    upset_side_once(0);
    wait_cycles(10);
    x = now() + 4;
    fork
      apb_write(ADDR_STATUS, 32'h2, slverr, x);
      begin
        at_cycle(x);
        upset_side_once(SIDE_W - 1);
      end
    join
    wait_cycles(3);
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "QUEUE_ERROR cleared as it is set");
    recover();

    first_error = NEVER;
    core_reset(2 * delay + 2, e);
    b = walk_start(e, 2 * delay + 2);
    hold_diff_at(b, width / 2, 1'b0);
    apb_write(ADDR_STATUS, 32'h4, slverr, b + width / 2 + 2);
    free_diff(width / 2);
    wait_cycles(4);
    expect_status(STATUS_SELFTEST_FAIL, 1'b0, "SELFTEST_FAIL cleared as it is set");
    mark(MARK_MEET_CLEAR_STICKY);
    recover();
  endtask

  // INJECT completed in c flips in c + 1, and the checker's output of its cycle c + 1
  // differs in another group: one mismatch with both groups
  task inject_and_mismatch();
    longint unsigned c;
    logic slverr;
    word_t mask;
    logic [31:0] expected;
    int unsigned inject_bit;
    int unsigned real_bit;
    wait_cycles($urandom_range(30, 60));
    first_error = NEVER;
    inject_bit = group_bit(0, 1'b1);
    real_bit = group_bit(num_groups - 1, 1'b1);
    c = now() + 5;
    mask = '0;
    mask[real_bit] = 1'b1;
    flip_output(1, c + 1, mask);
    apb_write(ADDR_INJECT, 32'(inject_bit), slverr, c);
    lb_ls_report::check(!slverr, c, "INJECT refused while running");
    expect_error(c + 4, "injection with a real mismatch");
    expected = '0;
    expected[model.group_of(inject_bit)] = 1'b1;
    expected[model.group_of(real_bit)] = 1'b1;
    read_expect(ADDR_SYNDROME, expected, '1, "SYNDROME of an injection with a real mismatch");
    read_expect(ADDR_COUNT, 32'h1, '1, "COUNT of an injection with a real mismatch");
    mark(MARK_MEET_INJECT_MISMATCH);
    recover();
  endtask

  // The head entry flipped while the system stalls: the request in the release register
  // is handed over in the cycle the head is read and refused
  task error_at_handover();
    req_t dropped[$];
    bit held;
    bit seen;
    bit error_then;
    system.ready_pct = 0;
    while (!(vif.sys_req.valid && !vif.sys_rsp.ready && model.fifo.size() >= 3)) after_edge();
    first_error = NEVER;
    queued_requests(0, dropped);
    upset_entry(0, $urandom_range(0, fault.entry_bits() - 1), held);
    system.ready_pct = 100;
    seen = 1'b0;
    error_then = 1'b0;
    repeat (10) begin
      after_edge();
      if (!seen && model.ev_handover) begin
        seen = 1'b1;
        error_then = model.ev_queue_error;
      end
    end
    lb_ls_report::check(seen, now(), "the waiting request was not handed over");
    lb_ls_report::check(error_then, now(), "the head was not refused in the hand-over cycle");
    expect_never_handed(dropped, 40, "entries from the head on");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a head entry upset");
    if (seen && error_then) mark(MARK_MEET_ERROR_HANDOVER);
    system.ready_pct = 80;
    recover();
  endtask

  task body();
    watchdog_limit = 60_000;
    internal_faults = 1'b1;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);
    for (int round = 0; round < 2; round++) begin
      clear_mismatch();
      clear_sticky();
      inject_and_mismatch();
      error_at_handover();
    end
    wait_cycles(50);
    drain();
  endtask

endclass
