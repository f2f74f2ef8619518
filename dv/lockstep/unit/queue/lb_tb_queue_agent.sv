// One lb_lockstep_queue with its compare pipeline, control and system models,
// scoreboard and upsets
module lb_tb_queue_agent #(
    parameter type req_t = lb_lockstep_pkg::lb_lockstep_bus_req_t,
    parameter type side_t = lb_lockstep_pkg::lb_lockstep_side_t,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter int unsigned DELAY = 2,
    parameter int unsigned SEED = 1,
    parameter int unsigned ROUNDS = 4
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned REQ_W = $bits(req_t);
  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned REQ_BYTES = (REQ_W + 7) / 8;
  localparam int unsigned SIDE_BYTES = (SIDE_W + 7) / 8;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = REQ_W + REQ_BYTES + INDEX_W + 2;

  // A request reaches its compare N + 2 cycles after it is accepted
  localparam int unsigned COMPARE_LAG = DELAY + 2;

  typedef logic [ENTRY_W-1:0] entry_bits_t;

  // Ports
  logic  rst_n;
  logic  allow;
  logic  held;
  logic  main_valid;
  logic  ready;
  logic  push_valid;
  logic  push_ok;
  req_t  push_req;
  side_t push_side;
  req_t  sys_req;
  side_t sys_side;
  logic  sys_ready;
  logic  rsp_valid;
  logic  rsp_deliver;
  logic  queue_error;
  logic  protocol_error;

  lb_lockstep_queue #(
      .req_t          (req_t),
      .side_t         (side_t),
      .DEPTH          (DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .allow         (allow),
      .held          (held),
      .main_valid    (main_valid),
      .ready         (ready),
      .push_valid    (push_valid),
      .push_ok       (push_ok),
      .push_req      (push_req),
      .push_side     (push_side),
      .sys_req       (sys_req),
      .sys_side      (sys_side),
      .sys_ready     (sys_ready),
      .rsp_valid     (rsp_valid),
      .rsp_deliver   (rsp_deliver),
      .queue_error   (queue_error),
      .protocol_error(protocol_error)
  );

  // Upsets. Each slot and address bit has its own process because a force
  // takes constant selects only.
  event        upset_entry;
  event        stuck_on;
  event        stuck_off;
  int unsigned upset_slot;
  entry_bits_t upset_value;
  int unsigned stuck_bit;
  logic        stuck_value;

  for (genvar g = 0; g < DEPTH; g++) begin : g_upset
    always @(upset_entry) begin
      if (upset_slot == g) begin
        force u_queue.entry_q[g] = upset_value;
        release u_queue.entry_q[g];
      end
    end
  end

  for (genvar g = 0; g < INDEX_W; g++) begin : g_stuck
    always @(stuck_on) begin
      if (stuck_bit == g) force u_queue.write_addr[g] = stuck_value;
    end
    always @(stuck_off) begin
      if (stuck_bit == g) release u_queue.write_addr[g];
    end
  end

  // Reference model, from the interface specification. Requests are records
  // by id, and every stage holds ids in acceptance order.
  req_t        record_req         [int];
  bit          record_stale       [int];
  int          next_id;
  int          pipe_id            [    $];
  int          pipe_due           [    $];
  int          fifo_id            [    $];
  int          release_id;
  int          awaited_id         [    $];
  int          response_due       [    $];
  side_t       model_side;
  bit          expect_ready;
  longint      cycle_count;
  int          released_id        [    $];
  int          pushed_id          [    $];

  // Storage model for the upsets: the pointer each slot was last written with
  int          slot_pointer       [DEPTH];
  bit          slot_flipped       [DEPTH];
  int          write_pointer;
  int          read_pointer;
  bit          stuck_active;

  // Control model: core reset, containment, mismatch flags
  bit          contained;
  bit          contain_next;
  bit          held_next;
  int          held_left;
  int          clear_at;
  int          reset_wait;

  // Stimulus knobs of the current phase
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned flag_pml;
  int unsigned gap_pml;
  int unsigned reset_pml;
  int unsigned spurious_pml;
  int unsigned latency_min;
  int unsigned latency_max;
  bit          stall;
  bit          faults_on;

  // Upsets requested for the next cycle
  bit          flip_entry;
  int unsigned flip_position;
  bit          stick;
  bit          unstick;
  bit          flip_release;
  bit          flip_side;
  int unsigned flip_bit;
  bit          flip_parity;

  // Stimulus of the current cycle
  req_t        main_payload;
  bit          push_flag_contains;

  // Coverage of the stimulus
  int          accepted_total;
  int          released_total;
  int          delivered_total;
  int          discarded_total;
  int          protocol_total;
  int          dropped_total;
  int          fall_through_total;
  int          full_total;
  int          credit_stall_total;
  int          open_stall_total;
  int          held_pulses;
  int          second_resets;
  int          block_resets;
  int          entry_detected;
  int          stuck_detected;
  int          stuck_quiet;
  int          release_detected;
  int          side_detected;
  int          flushed_behind;
  int          entry_skipped;

  function automatic req_t random_req();
    logic [127:0] value;
    req_t         request;
    value         = {$urandom(), $urandom(), $urandom(), $urandom()};
    request       = req_t'(value[REQ_W-1:0]);
    request.valid = 1'b1;
    return request;
  endfunction

  function automatic side_t random_side();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    return side_t'(value[SIDE_W-1:0]);
  endfunction

  function automatic bit chance_pml(int unsigned pml);
    return $urandom_range(999) < pml;
  endfunction

  function automatic int in_queue();
    return pipe_id.size() + fifo_id.size() + (release_id >= 0 ? 1 : 0);
  endfunction

  function automatic int stuck_index(int pointer);
    int index;
    index = pointer % int'(DEPTH);
    if (stuck_active) begin
      index = stuck_value ? (index | (1 << stuck_bit)) : (index & ~(1 << stuck_bit));
    end
    return index;
  endfunction

  task automatic fail(string what);
    $display("ERROR %m cycle %0d: %s", cycle_count, what);
    errors++;
  endtask

  task automatic model_reset();
    record_req.delete();
    record_stale.delete();
    pipe_id.delete();
    pipe_due.delete();
    fifo_id.delete();
    release_id = -1;
    awaited_id.delete();
    response_due.delete();
    released_id.delete();
    pushed_id.delete();
    model_side    = '0;
    expect_ready  = 1'b0;
    write_pointer = 0;
    read_pointer  = 0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      slot_pointer[i] = -1;
      slot_flipped[i] = 1'b0;
    end
    contained    = 1'b0;
    contain_next = 1'b0;
    held_left    = 0;
    clear_at     = -1;
    reset_wait   = -1;
  endtask

  // Inputs of this cycle, driven one time unit after the rising edge
  task automatic drive();
    // Core reset and containment planned in the cycle before
    held      = held_next;
    contained = contain_next;
    if (held_left > 0) held_left--;
    if (held && clear_at == held_left) contained = 1'b0;

    // A contained block gets its core reset after the queue had time to drain
    if (!held && contained && reset_wait < 0) reset_wait = $urandom_range(200, 10);
    if (reset_wait > 0) reset_wait--;
    held_next = held_left > 0;
    if (!held && !held_next && (reset_wait == 0 || chance_pml(reset_pml))) begin
      held_left  = $urandom_range(40, 2);
      held_next  = 1'b1;
      clear_at   = contained ? $urandom_range(held_left - 1) : -1;
      reset_wait = -1;
    end

    push_flag_contains = 1'b0;
    push_ok = !contained;
    if (chance_pml(flag_pml)) begin
      push_ok = 1'b0;
      push_flag_contains = !held && $urandom_range(1) == 1;
    end
    contain_next = contained || push_flag_contains;

    allow = !held_next && !contain_next && !chance_pml(gap_pml);

    // Main core
    main_valid = $urandom_range(99) < valid_pct;
    main_payload = random_req();

    // Compare of the request accepted COMPARE_LAG cycles ago
    push_valid = pipe_due.size() > 0 && pipe_due[0] == cycle_count;
    push_req = push_valid ? record_req[pipe_id[0]] : random_req();
    push_side = random_side();

    // System
    sys_ready = !stall && $urandom_range(99) < ready_pct;
    rsp_valid = response_due.size() > 0 && response_due[0] == cycle_count;
    if (rsp_valid) void'(response_due.pop_front());
    if (!rsp_valid && response_due.size() == 0 && awaited_id.size() == 0 && chance_pml(
            spurious_pml
        )) begin
      rsp_valid = 1'b1;
    end
  endtask

  // Upsets take effect at once, in the cycle they are made
  task automatic apply_upsets(output bit release_bad, output bit side_bad);
    release_bad = 1'b0;
    side_bad    = 1'b0;
    if (flip_entry) begin
      entry_bits_t value;
      int          slot;
      slot  = (read_pointer + int'(flip_position)) % int'(DEPTH);
      value = u_queue.entry_q[slot];
      value[flip_bit%ENTRY_W] ^= 1'b1;
      upset_slot = slot;
      upset_value = value;
      ->upset_entry;
      slot_flipped[slot] = 1'b1;
      flip_entry = 1'b0;
    end
    if (stick) begin
      ->stuck_on;
      stuck_active = 1'b1;
      stick = 1'b0;
    end
    if (unstick) begin
      ->stuck_off;
      stuck_active = 1'b0;
      unstick = 1'b0;
    end
    if (flip_release) begin
      if (flip_parity) begin
        logic [REQ_BYTES-1:0] parity;
        parity = u_queue.release_parity_q;
        parity[flip_bit%REQ_BYTES] ^= 1'b1;
        force u_queue.release_parity_q = parity;
        release u_queue.release_parity_q;
      end else begin
        logic [REQ_W-1:0] value;
        value = u_queue.release_q;
        value[flip_bit%REQ_W] ^= 1'b1;
        force u_queue.release_q = value;
        release u_queue.release_q;
      end
      release_bad  = 1'b1;
      flip_release = 1'b0;
    end
    if (flip_side) begin
      if (flip_parity) begin
        logic [SIDE_BYTES-1:0] parity;
        parity = u_queue.side_parity_q;
        parity[flip_bit%SIDE_BYTES] ^= 1'b1;
        force u_queue.side_parity_q = parity;
        release u_queue.side_parity_q;
      end else begin
        logic [SIDE_W-1:0] value;
        value = u_queue.side_q;
        value[flip_bit%SIDE_W] ^= 1'b1;
        force u_queue.side_q = value;
        release u_queue.side_q;
        model_side = side_t'(value);
      end
      side_bad  = 1'b1;
      flip_side = 1'b0;
    end
  endtask

  // Checks and the model step of one cycle, on values sampled before the next edge
  task automatic step(input bit release_bad, input bit side_bad);
    bit accept;
    bit expect_valid;
    bit handed;
    bit free;
    bit fifo_empty;
    bit read;
    bit entry_bad;
    bit flush;
    bit expect_error;
    bit expect_deliver;
    bit expect_protocol;
    bit pushed;
    int compared;
    int queued_after;
    int open_after;

    // A core reset marks every request accepted before this cycle
    if (held) begin
      bit any_stale;
      bit any_fresh;
      any_stale = 1'b0;
      any_fresh = 1'b0;
      foreach (record_stale[id]) begin
        if (record_stale[id]) any_stale = 1'b1;
        else any_fresh = 1'b1;
        record_stale[id] = 1'b1;
      end
      if (any_stale && any_fresh) second_resets++;
    end

    // Credit ready
    if (ready !== expect_ready) fail($sformatf("ready %b, expected %b", ready, expect_ready));
    accept = main_valid && ready;
    if (accept && held) fail("request accepted while the core is held in reset");

    // Release register and side-band register
    expect_valid = release_id >= 0 && !release_bad;
    if (sys_req.valid !== expect_valid) begin
      fail($sformatf("sys_req.valid %b, expected %b", sys_req.valid, expect_valid));
    end else if (expect_valid && sys_req !== record_req[release_id]) begin
      fail($sformatf(
           "sys_req %h, expected request %0d %h", sys_req, release_id, record_req[release_id]));
    end
    if (sys_side !== model_side) begin
      fail($sformatf("sys_side %h, expected %h", sys_side, model_side));
    end

    handed     = expect_valid && sys_ready;
    free       = release_id < 0 || handed;
    fifo_empty = fifo_id.size() == 0;
    read       = !fifo_empty && free && !release_bad;
    entry_bad  = 1'b0;
    if (read) begin
      int slot;
      slot      = read_pointer % int'(DEPTH);
      entry_bad = slot_pointer[slot] != read_pointer || slot_flipped[slot];
      if (!faults_on && int'(u_queue.read_addr) != slot) begin
        fail($sformatf("read_addr %0d, expected %0d", u_queue.read_addr, slot));
      end
    end
    flush        = entry_bad || release_bad;
    expect_error = flush || side_bad;
    if (queue_error !== expect_error) begin
      fail($sformatf("queue_error %b, expected %b", queue_error, expect_error));
    end

    // Response register
    expect_deliver  = 1'b0;
    expect_protocol = 1'b0;
    if (rsp_valid) begin
      if (awaited_id.size() > 0) begin
        int id;
        id = awaited_id.pop_front();
        expect_deliver = !record_stale[id];
        if (expect_deliver) delivered_total++;
        else discarded_total++;
        record_req.delete(id);
        record_stale.delete(id);
      end else begin
        expect_protocol = 1'b1;
        protocol_total++;
      end
    end
    if (rsp_deliver !== expect_deliver) begin
      fail($sformatf("rsp_deliver %b, expected %b", rsp_deliver, expect_deliver));
    end
    if (protocol_error !== expect_protocol) begin
      fail($sformatf("protocol_error %b, expected %b", protocol_error, expect_protocol));
    end

    // Handover to the system, whose response comes in order after 1 or more cycles
    if (handed) begin
      int due;
      if (released_id.size() > 0 && released_id[$] >= release_id) begin
        fail($sformatf("request %0d released after request %0d", release_id, released_id[$]));
      end
      if (pushed_id.size() == 0 || pushed_id[0] != release_id) begin
        fail($sformatf("request %0d released out of the compared order", release_id));
      end else begin
        void'(pushed_id.pop_front());
      end
      released_id.push_back(release_id);
      if (released_id.size() > 64) void'(released_id.pop_front());
      awaited_id.push_back(release_id);
      due = int'(cycle_count) + 1 + $urandom_range(latency_max, latency_min);
      if (response_due.size() > 0 && response_due[$] >= due) due = response_due[$] + 1;
      response_due.push_back(due);
      released_total++;
      release_id = -1;
    end

    // Compare
    compared = -1;
    if (push_valid) begin
      compared = pipe_id.pop_front();
      void'(pipe_due.pop_front());
    end
    pushed = push_valid && push_ok && !flush;

    // Drops and reads
    if (release_bad) begin
      if (release_id >= 0) begin
        dropped_total++;
        record_req.delete(release_id);
        record_stale.delete(release_id);
      end
      release_id = -1;
      release_detected++;
    end
    if (flush) begin
      if (fifo_id.size() > 0) flushed_behind++;
      foreach (fifo_id[i]) begin
        dropped_total++;
        record_req.delete(fifo_id[i]);
        record_stale.delete(fifo_id[i]);
      end
      fifo_id.delete();
      pushed_id.delete();
      read_pointer = write_pointer;
      if (entry_bad) begin
        if (stuck_active) stuck_detected++;
        else entry_detected++;
      end
    end else if (read) begin
      release_id   = fifo_id.pop_front();
      read_pointer = (read_pointer + 1) % int'(2 * DEPTH);
    end
    if (side_bad) side_detected++;

    // Push: straight into the release register when the FIFO is empty
    if (compared >= 0) begin
      if (pushed) begin
        pushed_id.push_back(compared);
        if (fifo_empty && free) begin
          release_id = compared;
          fall_through_total++;
        end else begin
          int slot;
          slot = stuck_index(write_pointer);
          if (slot < int'(DEPTH)) begin
            slot_pointer[slot] = write_pointer;
            slot_flipped[slot] = 1'b0;
          end
          fifo_id.push_back(compared);
          write_pointer = (write_pointer + 1) % int'(2 * DEPTH);
          if (fifo_id.size() > int'(DEPTH)) fail("model FIFO over its depth");
        end
      end else begin
        dropped_total++;
        record_req.delete(compared);
        record_stale.delete(compared);
      end
    end
    if (!side_bad && push_ok) model_side = push_side;

    // Acceptance
    if (accept) begin
      record_req[next_id]   = main_payload;
      record_stale[next_id] = 1'b0;
      pipe_id.push_back(next_id);
      pipe_due.push_back(int'(cycle_count) + int'(COMPARE_LAG));
      next_id++;
      accepted_total++;
    end

    // Ready of the next cycle
    queued_after = in_queue();
    if (queued_after == int'(DEPTH)) full_total++;
    open_after = queued_after + awaited_id.size();
    expect_ready = allow && !expect_error && queued_after < int'(DEPTH) &&
        open_after < int'(MAX_OUTSTANDING);
    if (allow && !expect_error && queued_after >= int'(DEPTH)) credit_stall_total++;
    if (allow && !expect_error && queued_after < int'(DEPTH) &&
        open_after >= int'(MAX_OUTSTANDING)) begin
      open_stall_total++;
    end

    if (queue_error || push_flag_contains) contain_next = 1'b1;
  endtask

  task automatic cycle();
    bit release_bad;
    bit side_bad;
    @(posedge clk);
    #1;
    cycle_count++;
    if (!rst_n) begin
      held       = 1'b1;
      allow      = 1'b0;
      main_valid = $urandom_range(1);
      push_valid = 1'b0;
      push_ok    = 1'b0;
      sys_ready  = $urandom_range(1);
      rsp_valid  = 1'b0;
      #7;
      if (ready !== 1'b0 || sys_req.valid !== 1'b0 || queue_error !== 1'b0) begin
        fail("ready, sys_req.valid or queue_error high in reset");
      end
      return;
    end
    if (held_next && !held) held_pulses++;
    drive();
    apply_upsets(release_bad, side_bad);
    #7;
    step(release_bad, side_bad);
  endtask

  // Block reset, asserted in the middle of a cycle and released after a few
  task automatic block_reset();
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    model_reset();
    held_next = 1'b1;
    held_left = $urandom_range(8, 1);
    repeat ($urandom_range(4, 1)) cycle();
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    block_resets++;
  endtask

  task automatic set_phase(int unsigned valid, int unsigned ready_in, int unsigned flags,
                           int unsigned resets, int unsigned lat_min, int unsigned lat_max);
    valid_pct    = valid;
    ready_pct    = ready_in;
    flag_pml     = flags;
    gap_pml      = flags / 2;
    reset_pml    = resets;
    spurious_pml = resets;
    latency_min  = lat_min;
    latency_max  = lat_max;
    stall        = 1'b0;
  endtask

  // Full rate: a ready system and a latency the credits cover
  task automatic full_rate();
    int latency;
    int first_accept;
    int first_valid;
    int accepts;
    int handovers;
    latency = int'(MAX_OUTSTANDING) - int'(DELAY) - 5;
    if (latency > 9) latency = 9;
    if (latency < 1) return;
    block_reset();
    set_phase(100, 100, 0, 0, latency, latency);
    while (held || held_next || !ready) cycle();
    first_accept = int'(cycle_count);
    first_valid  = -1;
    for (int i = 0; i < int'(COMPARE_LAG) + 2; i++) begin
      cycle();
      if (first_valid < 0 && sys_req.valid) first_valid = int'(cycle_count);
    end
    if (first_valid != first_accept + int'(DELAY) + 3) begin
      fail($sformatf("first request out in cycle %0d, accepted in %0d", first_valid, first_accept));
    end
    repeat (int'(COMPARE_LAG) + latency + 8) cycle();
    accepts   = 0;
    handovers = 0;
    repeat (200) begin
      cycle();
      if (ready && main_valid) accepts++;
      if (sys_req.valid && sys_ready) handovers++;
    end
    if (accepts != 200 || handovers != 200) begin
      fail($sformatf(
           "full rate at latency %0d: %0d accepts and %0d handovers in 200 cycles",
           latency,
           accepts,
           handovers
           ));
    end
  endtask

  // Random traffic with core resets, flags, gaps and spurious responses
  task automatic traffic(int unsigned cycles);
    set_phase($urandom_range(100, 30), $urandom_range(100, 20), $urandom_range(20), $urandom_range(
              12), 1, $urandom_range(14, 1));
    repeat (cycles) begin
      if (chance_pml(20)) stall = !stall;
      cycle();
    end
    stall = 1'b0;
  endtask

  // Fill the FIFO against a stalled system
  task automatic fill(int unsigned entries);
    int unsigned limit;
    limit = 0;
    if (entries > DEPTH - 1) entries = DEPTH - 1;
    if (entries > MAX_OUTSTANDING - 1) entries = MAX_OUTSTANDING - 1;
    set_phase(100, 0, 0, 0, 1, 6);
    stall = 1'b1;
    while ((fifo_id.size() < int'(entries) || contained || held || held_next) && limit < 400) begin
      cycle();
      limit++;
    end
  endtask

  // $assertoff and $asserton act on the whole model in Verilator, not on the
  // scope named, so the agents run one after the other.
  task automatic faults_begin();
    faults_on = 1'b1;
    $assertoff(0, u_queue.a_read_pointer_match);
    $assertoff(0, u_queue.a_queued_count);
  endtask

  // Containment, drain, core reset and fresh traffic, then a clean start
  task automatic faults_end();
    set_phase(80, 60, 0, 0, 1, 8);
    repeat (300) cycle();
    if (contained || held) repeat (300) cycle();
    block_reset();
    faults_on = 1'b0;
    $asserton(0, u_queue.a_read_pointer_match);
    $asserton(0, u_queue.a_queued_count);
  endtask

  // A flipped bit in an entry behind the head
  task automatic entry_upset();
    int detected_before;
    faults_begin();
    fill(2 + $urandom_range(DEPTH - 2));
    if (fifo_id.size() == 0) begin
      entry_skipped++;
    end else begin
      flip_entry      = 1'b1;
      flip_position   = $urandom_range(fifo_id.size() - 1);
      flip_bit        = $urandom();
      detected_before = entry_detected;
      cycle();
      set_phase(100, 50, 0, 0, 1, 6);
      repeat (100) cycle();
      if (entry_detected == detected_before) fail("flipped entry never read");
    end
    faults_end();
  endtask

  // A write address bit stuck while the FIFO fills and drains
  task automatic stuck_address();
    int detected_before;
    int limit;
    faults_begin();
    fill(1);
    stuck_bit       = $urandom_range(INDEX_W - 1);
    stuck_value     = $urandom_range(1);
    stick           = 1'b1;
    detected_before = stuck_detected;
    limit           = 0;
    while (stuck_detected == detected_before && limit < 1500) begin
      set_phase(100, $urandom_range(60, 5), 0, 0, 1, 6);
      stall = $urandom_range(3) == 0;
      repeat (20) cycle();
      limit += 20;
    end
    if (stuck_detected == detected_before) stuck_quiet++;
    unstick = 1'b1;
    cycle();
    faults_end();
  endtask

  // A flipped bit of the release register, full or empty, with a queue behind it
  task automatic release_upset();
    faults_begin();
    if ($urandom_range(3) != 0) fill($urandom_range(DEPTH - 1));
    flip_release = 1'b1;
    flip_parity  = $urandom_range(4) == 0;
    flip_bit     = $urandom();
    cycle();
    faults_end();
  endtask

  task automatic side_upset();
    faults_begin();
    set_phase(90, 70, 0, 0, 1, 8);
    repeat ($urandom_range(40, 5)) cycle();
    flip_side   = 1'b1;
    flip_parity = $urandom_range(4) == 0;
    flip_bit    = $urandom();
    cycle();
    repeat (5) cycle();
    faults_end();
  endtask

  initial begin
    int unsigned seed;
    seed = SEED;
    if ($value$plusargs("seed=%d", seed)) seed = seed + SEED;
    void'($urandom(seed));
    done          = 1'b0;
    errors        = 0;
    rst_n         = 1'b0;
    held          = 1'b1;
    held_next     = 1'b1;
    allow         = 1'b0;
    main_valid    = 1'b0;
    push_valid    = 1'b0;
    push_ok       = 1'b0;
    push_req      = '0;
    push_side     = '0;
    sys_ready     = 1'b0;
    rsp_valid     = 1'b0;
    next_id       = 0;
    cycle_count   = 0;
    stuck_active  = 1'b0;
    faults_on     = 1'b0;
    flip_entry    = 1'b0;
    flip_position = 0;
    stick         = 1'b0;
    unstick       = 1'b0;
    upset_slot    = 0;
    upset_value   = '0;
    stuck_bit     = 0;
    stuck_value   = 1'b0;
    entry_skipped = 0;
    flip_release  = 1'b0;
    flip_side     = 1'b0;
    flip_parity   = 1'b0;
    flip_bit      = 0;
    model_reset();
    set_phase(0, 0, 0, 0, 1, 1);
    wait (start);
    block_reset();

    full_rate();
    for (int round = 0; round < int'(ROUNDS); round++) begin
      traffic(3000);
      entry_upset();
      traffic(1000);
      stuck_address();
      traffic(1000);
      release_upset();
      traffic(500);
      side_upset();
      traffic($urandom_range(800, 100));
      block_reset();
    end
    full_rate();
    summary();
    done = 1'b1;
  end

  task automatic summary();
    $display(
        "%m: %0d accepted, %0d released, %0d delivered, %0d discarded, %0d dropped, %0d protocol errors",
        accepted_total, released_total, delivered_total, discarded_total, dropped_total,
        protocol_total);
    $display(
        "%m: %0d fall-through pushes, %0d full, %0d credit and %0d open-count stalls, %0d held pulses (%0d over stale requests), %0d block resets",
        fall_through_total, full_total, credit_stall_total, open_stall_total, held_pulses,
        second_resets, block_resets);
    $display(
        "%m: upsets seen: %0d entry, %0d stuck address (%0d runs without a wrong read), %0d release, %0d side, %0d flushes with entries, %0d entry upsets skipped",
        entry_detected, stuck_detected, stuck_quiet, release_detected, side_detected,
        flushed_behind, entry_skipped);
  endtask

endmodule
