// Test environment of the lockstep comparator: system model, system-side checker, APB4
// requester, reset and fault steps, and the pin checks against the reference model
package lb_ls_env_pkg;
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;
  import lb_ls_model_pkg::*;

  typedef struct {
    longint unsigned due;
    rsp_t            rsp;
  } lb_ls_response_t;

  // Memory behind sys_req: one response for every request handed over, in order, after a
  // random latency, with random backpressure and interrupts
  class lb_ls_system;
    int unsigned            ready_pct;
    int unsigned            latency_min;
    int unsigned            latency_max;
    int unsigned            irq_pct;
    int unsigned            error_pct;
    logic            [31:0] memory[int unsigned];
    lb_ls_response_t        pending                    [$];
    longint unsigned        last_due;
    bit                     spurious[longint unsigned];
    rsp_t                   next;
    logic            [ 7:0] irq_level;
    int unsigned            irq_left;
    longint unsigned        answered;
    longint unsigned        handed;

    function new();
      ready_pct = 100;
      latency_min = 1;
      latency_max = 1;
      irq_pct = 0;
      error_pct = 0;
      last_due = 0;
      next = '0;
      irq_level = '0;
      irq_left = 0;
      answered = 0;
      handed = 0;
    endfunction

    function logic [31:0] read_word(int unsigned addr);
      if (memory.exists(addr)) return memory[addr];
      return {addr[15:0], ~addr[15:0]} ^ 32'h5A5A_0F0F;
    endfunction

    function void reset();
      pending.delete();
      next = '0;
      irq_level = '0;
      irq_left = 0;
    endfunction

    // Cycle x as seen at its falling edge, and the pins of cycle x + 1
    function void observe(longint unsigned x, bit rst_n, req_t sys_req, rsp_t sys_rsp);
      if (!rst_n) begin
        reset();
        return;
      end
      if (sys_req.valid && sys_rsp.ready) begin
        lb_ls_response_t response;
        int unsigned latency;
        int unsigned addr;
        logic [31:0] word;
        handed++;
        addr = int'(sys_req.addr >> 2);
        word = read_word(addr);
        response.rsp = '0;
        response.rsp.rvalid = 1'b1;
        response.rsp.error = $urandom_range(0, 99) < error_pct;
        if (sys_req.write) begin
          for (int b = 0; b < 4; b++) if (sys_req.be[b]) word[8*b+:8] = sys_req.wdata[8*b+:8];
          memory[addr] = word;
          response.rsp.rdata = ~word;
        end else begin
          response.rsp.rdata = word;
        end
        latency = $urandom_range(latency_min, latency_max);
        response.due = x + latency;
        if (pending.size() > 0 && response.due <= pending[$].due) response.due = pending[$].due + 1;
        if (response.due <= last_due) response.due = last_due + 1;
        pending.push_back(response);
      end
      next = '0;
      next.rdata = $urandom();
      next.error = $urandom_range(0, 1);
      if (pending.size() > 0 && pending[0].due <= x + 1) begin
        lb_ls_response_t response;
        response = pending.pop_front();
        lb_ls_report::check(response.due == x + 1, x + 1, $sformatf(
                            "system model: response due in cycle %0d given late", response.due));
        next.rvalid = 1'b1;
        next.rdata = response.rsp.rdata;
        next.error = response.rsp.error;
        last_due = x + 1;
        answered++;
      end else if (spurious.exists(x + 1)) begin
        next.rvalid = 1'b1;
      end
      next.ready = $urandom_range(0, 99) < ready_pct;
      if (irq_left > 0) begin
        irq_left--;
        if (irq_left == 0) irq_level = '0;
      end else if (irq_pct > 0 && $urandom_range(0, 999) < irq_pct * 10) begin
        irq_level = 8'($urandom_range(1, 255));
        irq_left  = $urandom_range(1, 4);
      end
      next.irq = irq_level;
    endfunction

    function bit busy();
      return pending.size() > 0;
    endfunction
  endclass

  typedef struct {
    longint unsigned accepted;
    req_t            req;
  } lb_ls_accepted_t;

  // System side, from the pins alone: every request handed over was accepted from the main
  // core, matched the checker core's request and outputs N cycles later with no difference
  // since the cores were last released, and comes in order and once
  class lb_ls_sys_checker;
    int unsigned     delay;
    word_t           main_words[longint unsigned];
    lb_ls_accepted_t accepted                     [$];
    longint unsigned rises                        [$];
    longint unsigned differences                  [$];
    bit              main_rst_last;
    bit              last_valid;
    bit              last_ready;
    req_t            last_req;
    bit              drops_allowed;
    bit              unstable_allowed;
    longint unsigned unstable_cycle;
    longint unsigned released;
    longint unsigned skipped;
    longint unsigned latency_min;
    longint unsigned latency_max;

    function new(int unsigned delay);
      this.delay = delay;
      main_rst_last = 1'b0;
      last_valid = 1'b0;
      last_ready = 1'b0;
      drops_allowed = 1'b0;
      unstable_allowed = 1'b0;
      unstable_cycle = NEVER;
      released = 0;
      skipped = 0;
      clear_latency();
    endfunction

    // Cycles from acceptance to hand-over, since the last clear
    function void clear_latency();
      latency_min = NEVER;
      latency_max = 0;
    endfunction

    function void reset();
      main_words.delete();
      accepted.delete();
      rises.delete();
      differences.delete();
      main_rst_last = 1'b0;
      last_valid = 1'b0;
      last_ready = 1'b0;
    endfunction

    // A request accepted in cycle t is clean when no difference was seen in a cycle d <= t
    // with no core release in (d, t]
    function bit clean(longint unsigned t);
      foreach (differences[i]) begin
        longint unsigned d;
        bit released_after;
        d = differences[i];
        if (d > t) continue;
        released_after = 1'b0;
        foreach (rises[j]) if (rises[j] > d && rises[j] <= t) released_after = 1'b1;
        if (!released_after) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void observe(longint unsigned x, virtual lb_ls_tb_if vif);
      if (!vif.rst_n) begin
        reset();
        return;
      end
      if (vif.main_rst_n && !main_rst_last) rises.push_back(x);
      main_rst_last = vif.main_rst_n;
      main_words[x] = make_word(vif.main_req, vif.main_side);
      if (vif.main_req.valid && vif.main_rsp.ready) accepted.push_back('{x, vif.main_req});
      if (x >= delay && main_words.exists(x - delay)) begin
        if (main_words[x-delay] != make_word(vif.chk_req, vif.chk_side))
          differences.push_back(x - delay);
        main_words.delete(x - delay);
      end
      if (last_valid && !last_ready && !unstable_allowed && x != unstable_cycle) begin
        lb_ls_report::check(
            vif.sys_req.valid && vif.sys_req == last_req, x, $sformatf(
            "sys_req changed while it waited for ready: %h, before %h", vif.sys_req, last_req));
      end
      if (vif.sys_req.valid && vif.sys_rsp.ready) handover(x, vif.sys_req);
      last_valid = vif.sys_req.valid;
      last_ready = vif.sys_rsp.ready;
      last_req   = vif.sys_req;
    endfunction

    function void handover(longint unsigned x, req_t req);
      while (accepted.size() > 0) begin
        lb_ls_accepted_t head;
        head = accepted[0];
        if (head.req == req && clean(head.accepted)) begin
          void'(accepted.pop_front());
          released++;
          if (x - head.accepted < latency_min) latency_min = x - head.accepted;
          if (x - head.accepted > latency_max) latency_max = x - head.accepted;
          return;
        end
        if (!clean(head.accepted) || drops_allowed) begin
          void'(accepted.pop_front());
          skipped++;
          continue;
        end
        lb_ls_report::error(x, $sformatf(
                            "system received %h, but the oldest compared request not yet given, accepted in cycle %0d, is %h",
                            req,
                            head.accepted,
                            head.req
                            ));
        void'(accepted.pop_front());
        return;
      end
      lb_ls_report::error(x, $sformatf(
                          "system received %h, which no clean accepted request explains", req));
    endfunction

    // Requests accepted from cycle t on may be dropped, for a fault that the pins do not show
    function void mark_dirty(longint unsigned t);
      differences.push_back(t);
    endfunction

    // Nothing lost: every clean request accepted before cycle x has reached the system
    function void check_all_given(longint unsigned x);
      foreach (accepted[i]) begin
        if (clean(accepted[i].accepted) && !drops_allowed) begin
          lb_ls_report::error(x, $sformatf(
                              "request %h accepted in cycle %0d never reached the system",
                              accepted[i].req,
                              accepted[i].accepted
                              ));
        end
      end
    endfunction
  endclass

  class lb_ls_env;
    virtual lb_ls_tb_if    vif;
    virtual lb_ls_fault_if fault;
    lb_lockstep_cfg_t      cfg;
    int unsigned           delay;
    int unsigned           width;
    int unsigned           num_groups;
    lb_ls_model            model;
    lb_ls_system           system;
    lb_ls_sys_checker      sys_check;
    longint unsigned       watchdog_limit;
    bit                    trace;

    // Core programs and fault hooks, taken by the testbench top at every rising edge
    lb_ls_program_t        prog;
    word_t                 output_flips      [2][longint unsigned];
    lb_ls_core_state_t     state_flips       [2][longint unsigned];

    // Pin history
    bit                    main_rst_last;
    bit                    rst_last;
    longint unsigned       block_release;
    longint unsigned       core_release;
    longint unsigned       core_reset_seen;
    longint unsigned       accepts;
    bit                    accept_at_release;
    longint unsigned       first_error;
    longint unsigned       access_cycle;
    bit                    bus_taken;
    bit                    checking;
    bit                    internal_faults;

    virtual task body();
    endtask

    function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
      this.vif = vif;
      this.cfg = cfg;
      delay = int'(cfg.delay);
      model = new(cfg);
      width = model.width;
      num_groups = model.num_groups;
      system = new();
      sys_check = new(delay);
      watchdog_limit = 200_000;
      trace = $test$plusargs("trace");
      prog = default_program();
      main_rst_last = 1'b0;
      rst_last = 1'b0;
      block_release = NEVER;
      core_release = NEVER;
      core_reset_seen = NEVER;
      accepts = 0;
      accept_at_release = 1'b0;
      first_error = NEVER;
      bus_taken = 1'b0;
      checking = 1'b1;
      internal_faults = 1'b0;
    endfunction

    function longint unsigned now();
      return vif.edge_count;
    endfunction

    function void note(lb_ls_note_e which);
      vif.notes[which]++;
    endfunction

    function word_t output_flip(int which, longint unsigned x);
      return output_flips[which].exists(x) ? output_flips[which][x] : '0;
    endfunction

    function lb_ls_core_state_t state_flip(int which, longint unsigned x);
      return state_flips[which].exists(x) ? state_flips[which][x] : '0;
    endfunction

    // Checks of one cycle, called at its falling edge
    function void monitor();
      lb_ls_inputs_t   in;
      lb_ls_outputs_t  expected;
      longint unsigned x;
      x = vif.edge_count;
      in.rst_n = vif.rst_n;
      in.core_reset_req = vif.core_reset_req;
      in.main_req = vif.main_req;
      in.main_side = vif.main_side;
      in.chk_req = vif.chk_req;
      in.chk_side = vif.chk_side;
      in.sys_rsp = vif.sys_rsp;
      in.apb_req = vif.apb_req;
      model.step(x, in, expected);
      if (checking) compare(x, expected);
      if (internal_faults) begin
        if (model.ev_mismatch) sys_check.mark_dirty(x - delay - 2);
        if (model.ev_queue_error) sys_check.mark_dirty(x - delay - 1);
        if (model.ev_flush_from != NEVER) sys_check.mark_dirty(model.ev_flush_from);
      end
      sys_check.observe(x, vif);
      system.observe(x, vif.rst_n, vif.sys_req, vif.sys_rsp);

      if (vif.rst_n && !rst_last) block_release = x;
      if (vif.main_rst_n && !main_rst_last) begin
        core_release = x;
        accept_at_release = vif.main_req.valid && vif.main_rsp.ready;
      end
      if (vif.main_req.valid && vif.main_rsp.ready) accepts++;
      if (vif.err && first_error == NEVER) first_error = x;
      rst_last = vif.rst_n;
      main_rst_last = vif.main_rst_n;
      if (model.ev_discard) note(NOTE_DISCARD);
      if (model.ev_protocol) note(NOTE_PROTOCOL_ERROR);
      if (model.ev_pass) note(NOTE_SELFTEST_PASS);
      if (model.ev_fail) note(NOTE_SELFTEST_FAIL);
      if (model.ev_inject) note(NOTE_INJECT);
      if (model.ev_inject_refused) note(NOTE_INJECT_REFUSED);
      if (vif.main_rst_n && !vif.main_rsp.ready && !vif.err) begin
        if (model.in_queue >= model.depth) note(NOTE_QUEUE_FULL);
        else if (model.open >= model.max_open) note(NOTE_OPEN_LIMIT);
      end
      if (trace && model.ev_walk_start) $display("cycle %0d: self-test starts", x);
      if (trace) begin
        $display(
            "cycle %0d: rst %0d/%0d/%0d ready %0d main %h chk %h sys %h/%0d side %h err %0d flags %h",
            x, vif.rst_n, vif.main_rst_n, vif.chk_rst_n, vif.main_rsp.ready, vif.main_req,
            vif.chk_req, vif.sys_req, vif.sys_rsp.ready, vif.sys_side, vif.err, model.flags);
      end
    endfunction

    function void compare(longint unsigned x, const ref lb_ls_outputs_t expected);
      lb_ls_report::check(vif.main_rst_n === expected.main_rst_n, x, $sformatf(
                          "main_rst_n %0b, expected %0b", vif.main_rst_n, expected.main_rst_n));
      lb_ls_report::check(vif.chk_rst_n === expected.chk_rst_n, x, $sformatf(
                          "chk_rst_n %0b, expected %0b", vif.chk_rst_n, expected.chk_rst_n));
      lb_ls_report::check(vif.main_rsp === expected.main_rsp, x, $sformatf(
                          "main_rsp %h, expected %h", vif.main_rsp, expected.main_rsp));
      lb_ls_report::check(vif.chk_rsp === expected.chk_rsp, x, $sformatf(
                          "chk_rsp %h, expected %h", vif.chk_rsp, expected.chk_rsp));
      lb_ls_report::check(
          vif.sys_req.valid === expected.sys_req.valid, x, $sformatf(
          "sys_req.valid %0b, expected %0b", vif.sys_req.valid, expected.sys_req.valid));
      if (expected.sys_req.valid) begin
        lb_ls_report::check(vif.sys_req === expected.sys_req, x, $sformatf(
                            "sys_req %h, expected %h", vif.sys_req, expected.sys_req));
      end
      if (expected.sys_side_known) begin
        lb_ls_report::check(vif.sys_side === expected.sys_side, x, $sformatf(
                            "sys_side %h, expected %h", vif.sys_side, expected.sys_side));
      end
      lb_ls_report::check(
          vif.err === expected.err && vif.err_n === !expected.err, x, $sformatf(
          "err %0b err_n %0b, expected %0b %0b", vif.err, vif.err_n, expected.err, !expected.err));
      lb_ls_report::check(vif.apb_rsp.pready === expected.pready, x, $sformatf(
                          "PREADY %0b, expected %0b", vif.apb_rsp.pready, expected.pready));
      if (expected.apb_access) begin
        lb_ls_report::check(vif.apb_rsp.pslverr === expected.pslverr, x, $sformatf(
                            "PSLVERR %0b at %h, expected %0b",
                            vif.apb_rsp.pslverr,
                            vif.apb_req.paddr,
                            expected.pslverr
                            ));
      end
      if (expected.apb_read && !expected.pslverr) begin
        lb_ls_report::check(
            (vif.apb_rsp.prdata & expected.prdata_known) ===
                            (expected.prdata & expected.prdata_known),
            x, $sformatf(
            "PRDATA %h at %h, expected %h (bits %h)",
            vif.apb_rsp.prdata,
            vif.apb_req.paddr,
            expected.prdata,
            expected.prdata_known
            ));
      end
    endfunction

    // Cycle alignment. Drivers change their outputs a little after a rising edge.
    task after_edge();
      @(posedge vif.clk);
      #1;
    endtask

    // Returns a little after the rising edge that starts cycle x
    task at_cycle(longint unsigned x);
      while (vif.edge_count < x) after_edge();
    endtask

    task wait_cycles(longint unsigned count);
      repeat (count) after_edge();
    endtask

    // Resets. The block reset is asserted in the cycle after the call (or cycle at) for
    // the given number of cycles, so its first cycle after the release is the returned r.
    task block_reset(int unsigned cycles, output longint unsigned r, input longint unsigned at = 0);
      if (at != 0) at_cycle(at);
      else after_edge();
      vif.rst_n = 1'b0;
      repeat (cycles) after_edge();
      vif.rst_n = 1'b1;
      r = now();
    endtask

    // core_reset_req high for the given number of cycles from cycle at (or the next cycle).
    // The request is sampled high first at the edge that starts cycle e, returned.
    task core_reset(int unsigned cycles, output longint unsigned e, input longint unsigned at = 0);
      if (at != 0) at_cycle(at);
      else after_edge();
      vif.core_reset_req = 1'b1;
      e = now() + 1;
      repeat (cycles) after_edge();
      vif.core_reset_req = 1'b0;
    endtask

    // A core reset, and the release that the specification's rule gives: the self-test
    // starts in b = max(e' + 2, e + 2N + 4) for running cores, or in e' + 2 for cores held
    // in reset long enough, and main_rst_n rises in b + W + 3
    task core_reset_checked(int unsigned cycles, output longint unsigned e,
                            input longint unsigned at = 0, input bit running = 1'b1);
      longint unsigned walk;
      core_reset(cycles, e, at);
      walk = e + cycles + 2;
      if (running && e + 2 * delay + 4 > walk) walk = e + 2 * delay + 4;
      at_cycle(e + 2);
      wait_running(cycles + width + 200);
      lb_ls_report::check(core_release == walk + width + 3, now(), $sformatf(
                          "core reset request of %0d cycles sampled from cycle %0d: main_rst_n rose in cycle %0d, expected %0d",
                          cycles,
                          e,
                          core_release,
                          walk + width + 3
                          ));
    endtask

    task wait_running(int unsigned limit = 2000);
      longint unsigned deadline;
      deadline = now() + limit;
      while (!(vif.main_rst_n && vif.chk_rst_n) && now() < deadline) after_edge();
      lb_ls_report::check(vif.main_rst_n && vif.chk_rst_n, now(), "the cores were not released");
    endtask

    // Block reset and the release of the cores in r + N + W + 5
    task power_on(int unsigned cycles = 4);
      longint unsigned r;
      block_reset(cycles, r);
      wait_running();
      lb_ls_report::check(core_release == r + delay + width + 5, now(), $sformatf(
                          "block reset released for cycle %0d: main_rst_n rose in cycle %0d, expected %0d",
                          r,
                          core_release,
                          r + delay + width + 5
                          ));
    endtask

    // Both cores stop issuing requests (the checker N cycles later), and the test waits
    // until every request has been handed over and answered
    task drain(int unsigned limit = 5000);
      longint unsigned deadline;
      prog.halt = 1'b1;
      deadline  = now() + limit;
      wait_cycles(delay + 4);
      while (!(model.idle() && !system.busy()) && now() < deadline) after_edge();
      lb_ls_report::check(model.idle() && !system.busy(), now(), "the queue did not drain");
      wait_cycles(4);
      sys_check.check_all_given(now());
      prog.halt = 1'b0;
    endtask

    // Core fault hooks: flip output bits of one core in cycle x, or state bits at the end
    // of cycle x. Core 0 is the main core, 1 the checker.
    function void flip_output(int which, longint unsigned x, word_t mask);
      output_flips[which][x] = mask;
      note(which == 0 ? NOTE_MISMATCH_MAIN : NOTE_MISMATCH_CHK);
    endfunction

    function void flip_state(int which, longint unsigned x, lb_ls_core_state_t mask);
      state_flips[which][x] = mask;
      note(NOTE_STATE_FAULT);
    endfunction

    // Upsets and held bits inside the block, each with what the model must know of it.
    // The pins do not show these faults, so the system-side checker takes the requests
    // that the model drops for them as dropped. An upset of stage k of the main side
    // reaches the compare N - k cycles later.
    task upset_main_stage(int unsigned stage, int unsigned bit_index);
      word_t mask;
      internal_faults = 1'b1;
      if (trace)
        $display("cycle %0d: upset_main_stage stage %0d bit_index %0d", now(), stage, bit_index);
      fault.flip_main_stage(stage, bit_index);
      mask = '0;
      mask[bit_index] = 1'b1;
      add_diff(now() + delay - stage, mask);
    endtask

    task upset_chk_word(int unsigned bit_index);
      word_t mask;
      internal_faults = 1'b1;
      if (trace) $display("cycle %0d: upset_chk_word bit_index %0d", now(), bit_index);
      fault.flip_chk_word(bit_index);
      mask = '0;
      mask[bit_index] = 1'b1;
      add_diff(now(), mask);
    endtask

    function void add_diff(longint unsigned x, word_t mask);
      if (model.extra_diff.exists(x)) model.extra_diff[x] ^= mask;
      else model.extra_diff[x] = mask;
    endfunction

    // A held bit of the checker compare register takes effect at once, and keeps its value
    // after the release until the register is next loaded
    function void hold_chk_word(int unsigned bit_index, bit value);
      internal_faults = 1'b1;
      if (trace)
        $display("cycle %0d: hold_chk_word bit_index %0d value %0d", now(), bit_index, value);
      fault.chk_word_mask[bit_index] = 1'b1;
      fault.chk_word_value[bit_index] = value;
      model.chk_force_mask[bit_index] = 1'b1;
      model.chk_force_value[bit_index] = value;
      model.chk_cmp[bit_index] = value;
      model.chk_real[bit_index] = value;
    endfunction

    function void free_chk_word(int unsigned bit_index);
      fault.chk_word_mask[bit_index]  = 1'b0;
      model.chk_force_mask[bit_index] = 1'b0;
    endfunction

    // A held XOR output of the compare
    function void hold_diff(int unsigned bit_index, bit value);
      internal_faults = 1'b1;
      if (trace) $display("cycle %0d: hold_diff bit_index %0d value %0d", now(), bit_index, value);
      fault.diff_mask[bit_index] = 1'b1;
      fault.diff_value[bit_index] = value;
      model.diff_force_mask[bit_index] = 1'b1;
      model.diff_force_value[bit_index] = value;
    endfunction

    function void free_diff(int unsigned bit_index);
      fault.diff_mask[bit_index] = 1'b0;
      model.diff_force_mask[bit_index] = 1'b0;
    endfunction

    // Queue upsets. The release register's parity error drops its request and the queue
    // behind it in this cycle, and sys_req may fall while the system stalls it.
    task upset_release(int unsigned bit_index);
      fault.flip_release(bit_index);
      internal_faults = 1'b1;
      if (trace) $display("cycle %0d: upset_release bit_index %0d", now(), bit_index);
      model.release_bad[now()] = 1'b1;
      sys_check.unstable_cycle = now();
    endtask

    // The parity of sys_side is taken afresh from the register at the end of the cycle of
    // its error, so the model sees the error in that one cycle only.
    task upset_side(int unsigned bit_index);
      internal_faults = 1'b1;
      if (trace) $display("cycle %0d: upset_side bit_index %0d", now(), bit_index);
      fault.flip_side(bit_index);
      #1;
      model.side_q = vif.sys_side;
      model.side_parity_bad = 1'b1;
      @(posedge vif.clk);
      model.side_parity_bad = 1'b0;
      #1;
    endtask

    // The stored entry at a position behind the head of the queue, at storage index
    // read_addr + position (mod Q). Returns 0 when the model holds no entry there.
    task upset_entry(int unsigned position, int unsigned bit_index, output bit held);
      internal_faults = 1'b1;
      if (trace)
        $display("cycle %0d: upset_entry position %0d bit_index %0d", now(), position, bit_index);
      fault.flip_entry((fault.read_addr() + position) % int'(cfg.queue_depth), bit_index);
      held = model.poison_entry(position);
    endtask

    // APB4 transfer with its access phase in the cycle after the call, or in cycle at.
    // PREADY is always high, so the response is sampled at the falling edge of the access
    // cycle. The model checks the response.
    task transfer(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
                  longint unsigned at, output logic [31:0] rdata, output logic slverr);
      while (bus_taken) @(posedge vif.clk);
      bus_taken = 1'b1;
      if (at != 0) at_cycle(at - 1);
      else after_edge();
      vif.apb_req.psel = 1'b1;
      vif.apb_req.penable = 1'b0;
      vif.apb_req.pwrite = write;
      vif.apb_req.pprot = 3'($urandom_range(0, 7));
      vif.apb_req.paddr = addr;
      vif.apb_req.pwdata = write ? wdata : 32'($urandom());
      vif.apb_req.pstrb = write ? strb : 4'b0000;
      after_edge();
      vif.apb_req.penable = 1'b1;
      @(negedge vif.clk);
      access_cycle = now();
      rdata = vif.apb_rsp.prdata;
      slverr = vif.apb_rsp.pslverr;
      if (trace) begin
        $display("cycle %0d: APB %s %h %h%s", access_cycle, write ? "write" : "read", addr,
                 write ? wdata : rdata, slverr ? " PSLVERR" : "");
      end
      after_edge();
      vif.apb_req.psel = 1'b0;
      vif.apb_req.penable = 1'b0;
      bus_taken = 1'b0;
    endtask

    task apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, output logic slverr,
                   input longint unsigned at = 0, input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      transfer(1'b1, addr, data, strb, at, rdata, slverr);
    endtask

    task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                  input longint unsigned at = 0);
      logic slverr;
      transfer(1'b0, addr, '0, 4'h0, at, data, slverr);
    endtask

    // A read whose value the test needs as well as the model
    task read_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                     string what);
      logic [31:0] data;
      apb_read(addr, data);
      lb_ls_report::check((data & mask) == (expected & mask), access_cycle, $sformatf(
                          "%s: read %h, expected %h", what, data & mask, expected & mask));
    endtask

    // Bit of the compare word in group g: the lowest bit, or the highest of a short group
    function int unsigned group_bit(int unsigned g, bit high = 1'b0);
      int unsigned low;
      int unsigned last_bit;
      low = g * int'(cfg.group_bits);
      last_bit = low + int'(cfg.group_bits) - 1;
      if (last_bit >= width) last_bit = width - 1;
      return high ? last_bit : low;
    endfunction
  endclass

endpackage
