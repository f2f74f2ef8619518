// Faults at chosen cycles in both cores' state and outputs, in every stage of the three
// delay lines, in a waiting queue entry, in the release register while the system stalls
// and in the sys_side register, each against the model and the error bound
class lb_ls_fault_inject extends lb_ls_fault_steps;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Core outputs and state, main core in main cycle t, checker in its cycle t + N
  task core_faults();
    longint unsigned t;
    word_t mask;
    lb_ls_core_state_t state;
    for (int which = 0; which < 2; which++) begin
      for (int round = 0; round < 3; round++) begin
        wait_cycles($urandom_range(20, 50));
        first_error = NEVER;
        t = now() + 2;
        mask = '0;
        mask[round==0?REQ_W-1 : $urandom_range(0, width-1)] = 1'b1;
        flip_output(which, which == 0 ? t : t + delay, mask);
        expect_error(t + delay + 3, $sformatf("core %0d output %h in main cycle %0d", which, mask, t
                     ));
        expect_status(STATUS_MISMATCH, 1'b1, "STATUS after an output fault");
        recover();
      end
      for (int round = 0; round < 3; round++) begin
        wait_cycles($urandom_range(20, 50));
        first_error = NEVER;
        t = now() + 2;
        state = '0;
        case (round)
          0: state.req.addr[$urandom_range(2, 13)] = 1'b1;
          1: state.level[$urandom_range(0, 7)] = 1'b1;
          default: state.seq[$urandom_range(0, 31)] = 1'b1;
        endcase
        flip_state(which, which == 0 ? t : t + delay, state);
        expect_bound(t, delay + 60, $sformatf("core %0d state %h in main cycle %0d", which, state, t
                     ));
        recover();
      end
    end
  endtask

  // Every stage of the main side (stage 0 is main_in_q), the checker compare register,
  // the checker's input delay line and its reset delay line
  task delay_faults();
    longint unsigned x;
    int unsigned b;
    for (int unsigned stage = 0; stage <= delay; stage++) begin
      wait_cycles($urandom_range(20, 50));
      first_error = NEVER;
      b = stage == 0 ? 0 : $urandom_range(0, width - 1);
      x = now();
      upset_main_stage(stage, b);
      expect_error(x + delay - stage + 2, $sformatf("main stage %0d bit %0d", stage, b));
      expect_status(STATUS_MISMATCH, 1'b1, "STATUS after a main stage upset");
      recover();
    end
    wait_cycles(30);
    first_error = NEVER;
    b = width - 1;
    x = now();
    upset_chk_word(b);
    expect_error(x + 2, $sformatf("checker compare register bit %0d", b));
    recover();

    // An interrupt bit in every stage. The checker acts on it in the cycle it reaches
    // chk_rsp, so its outputs differ from the next cycle.
    for (int unsigned stage = 0; stage < delay; stage++) begin
      wait_cycles($urandom_range(20, 50));
      first_error = NEVER;
      b = $urandom_range(0, 7);
      x = now();
      upset_rsp_stage(stage, b);
      expect_error(x + delay - stage + 3, $sformatf("checker input stage %0d irq bit %0d", stage, b
                   ));
      expect_status(STATUS_MISMATCH, 1'b1, "STATUS after a checker input upset");
      recover();
    end

    // A checker reset pulse resets the checker alone, whose reset level differs from the
    // running one
    for (int unsigned stage = 0; stage < delay; stage++) begin
      wait_cycles($urandom_range(20, 50));
      first_error = NEVER;
      x = now();
      upset_rst_stage(stage);
      expect_error(x + delay - 1 - stage + 3, $sformatf("checker reset stage %0d", stage));
      expect_status(STATUS_MISMATCH, 1'b1, "STATUS after a checker reset upset");
      recover();
    end
  endtask

  // A stored entry behind the head, the release register with the system stalled and the
  // sys_side register
  task queue_faults();
    longint unsigned x;
    int unsigned position;
    bit held;
    req_t dropped[$];
    for (int round = 0; round < 3; round++) begin
      system.ready_pct = 0;
      wait_until_queued(4);
      first_error = NEVER;
      position = round;
      queued_requests(position, dropped);
      upset_entry(position, $urandom_range(0, fault.entry_bits() - 1), held);
      lb_ls_report::check(held, now(), "no stored entry to upset");
      system.ready_pct = 50;
      expect_never_handed(dropped, 60, $sformatf("entry %0d behind the head", position));
      lb_ls_report::check(first_error != NEVER, now(), "a flipped queue entry gave no error");
      expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a queue entry upset");
      mark(MARK_ENTRY_ERROR);
      system.ready_pct = 80;
      recover();
    end

    for (int round = 0; round < 2; round++) begin
      system.ready_pct = 0;
      wait_until_queued(2);
      first_error = NEVER;
      queued_requests(0, dropped);
      dropped.push_front(vif.sys_req);
      x = now();
      upset_release($urandom_range(0, REQ_W - 2));
      expect_error(x + 1, "release register");
      lb_ls_report::check(!vif.sys_req.valid, now(), "sys_req.valid after a release upset");
      system.ready_pct = 100;
      expect_never_handed(dropped, 40, "release register upset");
      expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a release register upset");
      mark(MARK_RELEASE_ERROR);
      system.ready_pct = 80;
      recover();
    end

    for (int round = 0; round < 2; round++) begin
      wait_cycles($urandom_range(20, 50));
      first_error = NEVER;
      x = now();
      upset_side_once($urandom_range(0, SIDE_W - 1));
      expect_error(x + 1, "sys_side register");
      expect_status(STATUS_QUEUE_ERROR, 1'b1, "STATUS after a sys_side upset");
      mark(MARK_SIDE_ERROR);
      recover();
    end
  endtask

  // The system stalled until the model's queue holds at least count stored entries
  task wait_until_queued(int unsigned count);
    longint unsigned deadline;
    deadline = now() + 200;
    while (!(model.fifo.size() >= count && !vif.sys_rsp.ready) && now() < deadline) after_edge();
    lb_ls_report::check(model.fifo.size() >= count, now(), $sformatf(
                        "the queue did not fill to %0d entries", count));
  endtask

  task body();
    watchdog_limit = 80_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 1;
    power_on(3);
    core_faults();
    system.irq_pct = 0;
    delay_faults();
    queue_faults();
    drain();
  endtask

endclass
