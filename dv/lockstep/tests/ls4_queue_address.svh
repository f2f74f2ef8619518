// Design review LS4: a stuck bit of the queue's write address and of its read address, by
// force, with the system stalled. The test works out from the storage rule which entry is
// the first one read from the wrong place, and the model expects the queue error there and
// nothing from that entry on handed to the system.
class lb_ls_ls4_queue_address extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Traffic under backpressure, so that every storage entry has been written since the
  // pointers last moved together, then a nearly empty queue and a stalled system
  task warm_up();
    system.ready_pct = 30;
    wait_cycles(300);
    system.ready_pct = 100;
    wait_cycles(20);
    system.ready_pct = 0;
    wait_cycles(2);
  endtask

  function int unsigned stuck(int unsigned index, int unsigned bit_index, bit value);
    int unsigned result;
    result = index;
    result[bit_index] = value;
    return result;
  endfunction

  // Entries written at pointers p0 .. p0 + n - 1 to stuck storage indices. Storage index i
  // held the entry of pointer p0 - Q + ((i - w0) mod Q) before. Returns the position of the
  // first entry, counted from the head at pointer p0 - m, whose read finds another pointer.
  function int unsigned first_bad_write(int unsigned w0, int unsigned m, int unsigned n,
                                        int unsigned bit_index, bit value);
    int unsigned depth_q;
    int p0;
    int stored[];
    depth_q = int'(cfg.queue_depth);
    p0 = 2 * depth_q;
    stored = new[depth_q];
    for (int j = 0; j < depth_q; j++) stored[(w0+j)%depth_q] = p0 - depth_q + j;
    for (int j = 0; j < n; j++) stored[stuck((w0+j)%depth_q, bit_index, value)] = p0 + j;
    for (int r = p0 - m; r < p0 + n; r++) begin
      if (stored[(w0+depth_q+r-p0)%depth_q] != r) return r - (p0 - m);
    end
    return 32'hFFFF_FFFF;
  endfunction

  task write_address(int unsigned bit_index);
    int unsigned w0;
    int unsigned r0;
    int unsigned m;
    int unsigned n;
    int unsigned position;
    bit value;
    req_t dropped[$];
    warm_up();
    while (!(vif.sys_req.valid && !vif.sys_rsp.ready && model.fifo.size() >= 1)) after_edge();
    first_error = NEVER;
    w0 = fault.write_addr();
    r0 = fault.read_addr();
    m = model.fifo.size();
    value = !w0[bit_index];
    fault.write_addr_mask[bit_index] = 1'b1;
    fault.write_addr_value[bit_index] = value;
    internal_faults = 1'b1;
    wait_cycles(delay + 12);
    n = model.fifo.size() - m;
    lb_ls_report::check(!vif.main_rsp.ready, now(), "the queue did not fill");
    fault.write_addr_mask[bit_index] = 1'b0;
    position = first_bad_write(w0, m, n, bit_index, value);
    lb_ls_report::check(
        position < model.fifo.size(), now(), $sformatf(
        "write address bit %0d stuck at %0d from index %0d: no bad entry", bit_index, value, w0));
    $display(
        "cycle %0d: write address bit %0d held at %0d from index %0d (read index %0d), %0d entries stored before, %0d after, entry %0d is the first read from the wrong place",
        now(), bit_index, value, w0, r0, m, m + n, position);
    void'(model.poison_entry(position));
    queued_requests(position, dropped);
    system.ready_pct = 100;
    expect_never_handed(dropped, 60, $sformatf(
                        "write address bit %0d stuck at %0d", bit_index, value));
    lb_ls_report::check(first_error != NEVER, now(), "a stuck write address bit gave no error");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a stuck write address bit");
    mark(MARK_WRITE_ADDR_ERROR);
    system.ready_pct = 80;
    recover();
  endtask

  // The read address bit stuck at the head's value, so that the first entry whose index
  // differs in that bit is read from the wrong place
  task read_address(int unsigned bit_index);
    int unsigned r0;
    int unsigned position;
    bit value;
    req_t dropped[$];
    warm_up();
    while (!(vif.sys_req.valid && !vif.sys_rsp.ready &&
             model.fifo.size() >= int'(cfg.queue_depth) - 1)) begin
      after_edge();
    end
    first_error = NEVER;
    r0 = fault.read_addr();
    value = r0[bit_index];
    position = 0;
    while ((((r0 + position) % int'(cfg.queue_depth)) >> bit_index) % 2 == int'(value)) begin
      position++;
    end
    fault.read_addr_mask[bit_index] = 1'b1;
    fault.read_addr_value[bit_index] = value;
    internal_faults = 1'b1;
    lb_ls_report::check(
        position < model.fifo.size(), now(), $sformatf(
        "read address bit %0d stuck at %0d from index %0d: no bad entry", bit_index, value, r0));
    $display(
        "cycle %0d: read address bit %0d held at %0d from index %0d, %0d entries stored, entry %0d is the first read from the wrong place",
        now(), bit_index, value, r0, model.fifo.size(), position);
    void'(model.poison_entry(position));
    queued_requests(position, dropped);
    system.ready_pct = 100;
    expect_never_handed(dropped, 60, $sformatf("read address bit %0d stuck at %0d", bit_index, value
                        ));
    fault.read_addr_mask[bit_index] = 1'b0;
    lb_ls_report::check(first_error != NEVER, now(), "a stuck read address bit gave no error");
    expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a stuck read address bit");
    mark(MARK_READ_ADDR_ERROR);
    system.ready_pct = 80;
    recover();
  endtask

  task body();
    int unsigned address_bits;
    watchdog_limit = 40_000;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);
    address_bits = $clog2(int'(cfg.queue_depth));

    // A held write address bit can point past the last entry of a queue whose depth is not
    // a power of two, where the specification leaves the outcome open
    lb_ls_report::check((cfg.queue_depth & (cfg.queue_depth - 1)) == 0, now(),
                        "the stuck address test needs a power-of-two queue depth");
    for (int unsigned b = 0; b < address_bits; b++) begin
      write_address(b);
      read_address(b);
    end
    drain();
  endtask

endclass
