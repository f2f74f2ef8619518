// Reference model of lb_lockstep_top, cycle by cycle from the pins
package lb_ls_model_pkg;
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;

  // Block inputs of one cycle
  typedef struct {
    bit                   rst_n;
    bit                   core_reset_req;
    req_t                 main_req;
    side_t                main_side;
    req_t                 chk_req;
    side_t                chk_side;
    rsp_t                 sys_rsp;
    lb_lockstep_apb_req_t apb_req;
  } lb_ls_inputs_t;

  // Expected block outputs of one cycle. A clear known bit leaves its output unchecked.
  typedef struct {
    bit          main_rst_n;
    bit          chk_rst_n;
    rsp_t        main_rsp;
    rsp_t        chk_rsp;
    req_t        sys_req;
    side_t       sys_side;
    bit          sys_side_known;
    bit          err;
    bit          pready;
    bit          apb_access;
    bit          apb_read;
    logic [31:0] prdata;
    logic [31:0] prdata_known;
    bit          pslverr;
  } lb_ls_outputs_t;

  // One request on its way from the main core to the system
  typedef struct {
    req_t            req;
    longint unsigned accepted;
    bit              bad;
  } lb_ls_entry_t;

  typedef enum int {
    CTRL_WAIT,
    CTRL_WALK,
    CTRL_RUN,
    CTRL_FAILED
  } lb_ls_ctrl_e;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  class lb_ls_model;
    lb_lockstep_cfg_t        cfg;
    int unsigned             delay;
    int unsigned             depth;
    int unsigned             group_bits;
    int unsigned             max_open;
    int unsigned             width;
    int unsigned             num_groups;

    // Resets and the controller
    bit                      in_reset;
    bit                      sync_first;
    bit                      seen;
    bit                      seen_last;
    bit                      main_rst_q;
    bit                      rst_line                      [  MAX_DELAY];
    bit                      chk_rst_last;
    longint unsigned         low_start;
    longint unsigned         last_low;
    lb_ls_ctrl_e             state;
    longint unsigned         walk_start;
    bit                      armed;
    bit                      contained;

    // Compare pipeline
    word_t                   main_pipe                     [MAX_DELAY+1];
    bit                      main_known                    [MAX_DELAY+1];
    bit                      accept_pipe                   [MAX_DELAY+1];
    word_t                   chk_cmp;
    bit                      chk_known;
    word_t                   chk_real;
    bit                      chk_injected;
    word_t                   word_cmp;
    bit                      word_known;
    bit                      accept_cmp;
    logic             [31:0] flags;
    bit                      flags_known;
    word_t                   inject_flip;

    // Queue, release register, counts and responses
    lb_ls_entry_t            fifo                          [          $];
    lb_ls_entry_t            release_entry;
    bit                      release_valid;
    int unsigned             in_queue;
    int unsigned             open;
    longint unsigned         awaited                       [          $];
    bit                      ready_q;
    side_t                   side_q;
    bit                      side_known;
    rsp_t                    rsp_q;
    rsp_t                    rsp_line                      [  MAX_DELAY];

    // Status
    bit                      st_mismatch;
    bit                      st_queue_error;
    bit                      st_selftest_fail;
    bit                      st_protocol_error;
    logic             [31:0] syndrome;
    int unsigned             count;
    bit                      st_done;
    bit                      st_pass;
    int unsigned             fail_bit;

    // Events of the last cycle, for tests and cover
    longint unsigned         cycle;
    bit                      ev_accept;
    bit                      ev_handover;
    bit                      ev_push;
    bit                      ev_drop;
    bit                      ev_mismatch;
    bit                      ev_discard;
    bit                      ev_deliver;
    bit                      ev_protocol;
    bit                      ev_walk_start;
    bit                      ev_pass;
    bit                      ev_fail;
    bit                      ev_queue_error;
    bit                      ev_inject;
    bit                      ev_inject_refused;
    longint unsigned         ev_flush_from;
    longint unsigned         last_walk_start;
    longint unsigned         last_release;
    longint unsigned         last_error;
    longint unsigned         mismatches;
    longint unsigned         handovers;
    longint unsigned         discards;

    // Fault hooks. extra_diff adds a difference to the compare of a cycle (an upset in a
    // compare register), the force masks hold bits of the checker compare register or of
    // the XOR outputs, release_bad gives the release register a parity error in a cycle,
    // side_parity_bad holds one in the sys_side register until it is next loaded, and an
    // entry marked bad gives a queue error when it is read.
    word_t                   extra_diff[longint unsigned];
    word_t                   chk_force_mask;
    word_t                   chk_force_value;
    word_t                   diff_force_mask;
    word_t                   diff_force_value;
    bit                      release_bad[longint unsigned];
    bit                      side_parity_bad;

    function new(lb_lockstep_cfg_t cfg);
      this.cfg = cfg;
      delay = int'(cfg.delay);
      depth = int'(cfg.queue_depth);
      group_bits = int'(cfg.group_bits);
      max_open = int'(cfg.max_outstanding);
      width = WORD_W;
      num_groups = groups(width, group_bits);
      reset();
      in_reset = 1'b1;
      chk_force_mask = '0;
      chk_force_value = '0;
      diff_force_mask = '0;
      diff_force_value = '0;
      last_walk_start = NEVER;
      last_release = NEVER;
      last_error = NEVER;
      mismatches = 0;
      handovers = 0;
      discards = 0;
    endfunction

    function int unsigned group_of(int unsigned bit_index);
      return bit_index / group_bits;
    endfunction

    function logic [31:0] group_flags(word_t diff);
      logic [31:0] result;
      result = '0;
      for (int unsigned b = 0; b < width; b++) if (diff[b]) result[group_of(b)] = 1'b1;
      return result;
    endfunction

    function void reset();
      sync_first = 1'b0;
      seen = 1'b0;
      seen_last = 1'b0;
      main_rst_q = 1'b0;
      foreach (rst_line[k]) rst_line[k] = 1'b0;
      chk_rst_last = 1'b0;
      state = CTRL_WAIT;
      armed = 1'b0;
      contained = 1'b0;
      foreach (main_pipe[k]) begin
        main_pipe[k]   = '0;
        main_known[k]  = 1'b0;
        accept_pipe[k] = 1'b0;
      end
      chk_cmp = '0;
      chk_known = 1'b0;
      chk_real = '0;
      chk_injected = 1'b0;
      word_cmp = '0;
      word_known = 1'b0;
      accept_cmp = 1'b0;
      flags = '0;
      flags_known = 1'b0;
      inject_flip = '0;
      side_parity_bad = 1'b0;
      fifo.delete();
      release_entry = '{req: '0, accepted: 0, bad: 1'b0};
      release_valid = 1'b0;
      in_queue = 0;
      open = 0;
      awaited.delete();
      ready_q = 1'b0;
      side_q = '0;
      side_known = 1'b0;
      rsp_q = '0;
      foreach (rsp_line[k]) rsp_line[k] = '0;
      st_mismatch = 1'b0;
      st_queue_error = 1'b0;
      st_selftest_fail = 1'b0;
      st_protocol_error = 1'b0;
      syndrome = '0;
      count = 0;
      st_done = 1'b0;
      st_pass = 1'b0;
      fail_bit = 0;
    endfunction

    function bit chk_rst_n();
      return rst_line[delay-1];
    endfunction

    function bit walking();
      return state == CTRL_WALK;
    endfunction

    // Register contents in the current cycle, with the bits whose cycle the specification
    // leaves open
    function void read_register(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                                output logic [31:0] known, output bit slverr);
      data   = '0;
      known  = '1;
      slverr = 1'b0;
      case (addr)
        ADDR_STATUS: begin
          data[STATUS_MISMATCH] = st_mismatch;
          data[STATUS_QUEUE_ERROR] = st_queue_error;
          data[STATUS_SELFTEST_FAIL] = st_selftest_fail;
          data[STATUS_PROTOCOL_ERROR] = st_protocol_error;
          data[STATUS_CONTAINED] = contained;
          data[STATUS_RUNNING] = main_rst_q;
          data[STATUS_SELFTEST_BUSY] = walking();
          data[STATUS_ERR] = contained;
          if (walking() && (cycle <= walk_start + 1 || cycle >= walk_start + width + 2)) begin
            known[STATUS_SELFTEST_BUSY] = 1'b0;
          end
          if (cycle == walk_start + width + 3 || cycle == walk_start)
            known[STATUS_SELFTEST_BUSY] = 1'b0;
          if (state == CTRL_FAILED && cycle <= last_error + 1) known[STATUS_SELFTEST_BUSY] = 1'b0;
        end
        ADDR_SYNDROME: data = syndrome;
        ADDR_COUNT: data = 32'(count);
        ADDR_SELFTEST: begin
          data[SELFTEST_DONE] = st_done;
          data[SELFTEST_PASS] = st_pass;
          data[SELFTEST_FAIL_BIT_LSB+:BIT_INDEX_W] = BIT_INDEX_W'(fail_bit);
        end
        ADDR_INJECT: data = '0;
        ADDR_CONFIG: begin
          data[2:0]   = cfg.delay;
          data[12:8]  = cfg.queue_depth;
          data[21:16] = cfg.group_bits;
          data[31:24] = cfg.max_outstanding;
        end
        ADDR_SIZE: begin
          data[7:0]  = 8'(width);
          data[13:8] = 6'(num_groups);
        end
        default: begin
          slverr = 1'b1;
          known  = '0;
        end
      endcase
    endfunction

    function void reset_outputs(output lb_ls_outputs_t out);
      out.main_rst_n = 1'b0;
      out.chk_rst_n = 1'b0;
      out.main_rsp = '0;
      out.chk_rsp = '0;
      out.sys_req = '0;
      out.sys_side = '0;
      out.sys_side_known = 1'b0;
      out.err = 1'b0;
      out.pready = 1'b0;
      out.apb_access = 1'b0;
      out.apb_read = 1'b0;
      out.prdata = '0;
      out.prdata_known = '0;
      out.pslverr = 1'b0;
    endfunction

    // Drop the queue from the release register on: the release register when from_release
    // is set, every stored entry and the push of this cycle
    function int unsigned flush(bit from_release, ref bit push);
      int unsigned dropped;
      if (push) ev_flush_from = cycle - delay - 2;
      if (fifo.size() > 0) ev_flush_from = fifo[0].accepted;
      if (from_release && release_valid) ev_flush_from = release_entry.accepted;
      dropped = fifo.size();
      fifo.delete();
      if (from_release && release_valid) dropped++;
      if (from_release) release_valid = 1'b0;
      if (push) dropped++;
      push = 1'b0;
      return dropped;
    endfunction

    // One cycle: the outputs of cycle x from the state and the inputs of cycle x, then the
    // state of cycle x + 1
    function void step(longint unsigned x, lb_ls_inputs_t in, output lb_ls_outputs_t out);
      word_t flip;
      word_t main_word;
      word_t chk_word;
      word_t diff;
      bit start;
      bit check_now;
      bit pass_now;
      bit fail_now;
      bit mismatch;
      bit accept;
      bit handover;
      bit load;
      bit push;
      bit drop;
      bit discard;
      bit protocol;
      bit queue_error;
      bit release_error;
      bit side_error;
      bit main_rst_next;
      bit contained_next;
      bit inject_taken;
      bit mismatch_was;
      bit chk_rst_now;
      logic [3:0] clear;
      int unsigned dropped;
      int unsigned k;
      lb_ls_entry_t entry;
      rsp_t main_rsp;

      cycle = x;
      ev_accept = 1'b0;
      ev_handover = 1'b0;
      ev_push = 1'b0;
      ev_drop = 1'b0;
      ev_mismatch = 1'b0;
      ev_discard = 1'b0;
      ev_deliver = 1'b0;
      ev_protocol = 1'b0;
      ev_walk_start = 1'b0;
      ev_pass = 1'b0;
      ev_fail = 1'b0;
      ev_queue_error = 1'b0;
      ev_inject = 1'b0;
      ev_inject_refused = 1'b0;
      ev_flush_from = NEVER;

      if (!in.rst_n) begin
        reset();
        in_reset = 1'b1;
        reset_outputs(out);
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        low_start = x;
        last_low = x;
        walk_start = NEVER;
      end

      // Controller decisions of this cycle
      if (!main_rst_q) last_low = x;
      chk_rst_now = chk_rst_n();
      if (!chk_rst_now && chk_rst_last) low_start = x;
      start = state == CTRL_WAIT && !seen && !seen_last && !chk_rst_n() &&
          x >= low_start + delay + 2;
      if (start) begin
        state = CTRL_WALK;
        walk_start = x;
        last_walk_start = x;
        armed = 1'b0;
        ev_walk_start = 1'b1;
      end
      flip = inject_flip;
      if (state == CTRL_WALK && x - walk_start < width) flip[x-walk_start] = 1'b1;

      // Outputs
      out.main_rst_n = main_rst_q;
      out.chk_rst_n = chk_rst_n();
      out.err = contained;
      out.pready = 1'b1;
      out.sys_side = side_q;
      out.sys_side_known = side_known;
      release_error = release_bad.exists(x) && release_valid;
      side_error = side_parity_bad;
      out.sys_req = release_entry.req;
      out.sys_req.valid = release_valid && !release_error;

      discard = 1'b0;
      protocol = 1'b0;
      main_rsp = rsp_q;
      main_rsp.ready = ready_q;
      if (rsp_q.rvalid) begin
        if (awaited.size() == 0) protocol = 1'b1;
        else discard = last_low > awaited[0];
      end
      main_rsp.rvalid = rsp_q.rvalid && !protocol && !discard;
      out.main_rsp = main_rsp;
      out.chk_rsp = rsp_line[delay-1];

      // APB
      out.apb_access = in.apb_req.psel && in.apb_req.penable;
      out.apb_read = out.apb_access && !in.apb_req.pwrite;
      read_register(in.apb_req.paddr, out.prdata, out.prdata_known, out.pslverr);
      clear = '0;
      inject_taken = 1'b0;
      if (out.apb_access && in.apb_req.pwrite) begin
        if (in.apb_req.pstrb != 4'hF) out.pslverr = 1'b1;
        if (!out.pslverr && in.apb_req.paddr == ADDR_STATUS) clear = in.apb_req.pwdata[3:0];
        if (!out.pslverr && in.apb_req.paddr == ADDR_INJECT) begin
          if (main_rst_q && !contained && int'(in.apb_req.pwdata[7:0]) < width) begin
            inject_taken = 1'b1;
            ev_inject = 1'b1;
          end else begin
            out.pslverr = 1'b1;
            ev_inject_refused = 1'b1;
          end
        end
      end
      if (!out.apb_read) out.prdata_known = '0;

      // Events of this cycle
      accept = in.main_req.valid && ready_q;
      handover = out.sys_req.valid && in.sys_rsp.ready;
      mismatch = armed && flags_known && flags != '0;
      check_now = state == CTRL_WALK && x >= walk_start + 2 && x <= walk_start + width + 2;
      pass_now = 1'b0;
      fail_now = 1'b0;
      if (check_now) begin
        logic [31:0] expected;
        k = int'(x - walk_start - 2);
        expected = '0;
        if (k < width) expected[group_of(k)] = 1'b1;
        if (!flags_known || flags != expected) fail_now = 1'b1;
        else if (k == width) pass_now = 1'b1;
      end
      push = accept_cmp && flags_known && flags == '0 && !contained;
      drop = accept_cmp && !push;
      queue_error = release_error || side_error;

      // Responses
      if (rsp_q.rvalid && !protocol) begin
        void'(awaited.pop_front());
        open--;
        if (discard) discards++;
      end
      ev_discard = discard;
      ev_deliver = main_rsp.rvalid;
      ev_protocol = protocol;

      // Release register and queue
      entry.req = word_cmp[REQ_W-1:0];
      entry.accepted = x - delay - 2;
      entry.bad = 1'b0;
      dropped = drop ? 1 : 0;
      if (handover) begin
        awaited.push_back(release_entry.accepted);
        in_queue--;
        handovers++;
      end
      if (release_error) begin
        dropped += flush(1'b1, push);
      end else begin
        load = !release_valid || handover;
        if (load) begin
          if (fifo.size() > 0) begin
            if (fifo[0].bad) begin
              queue_error   = 1'b1;
              release_valid = 1'b0;
              dropped += flush(1'b0, push);
            end else begin
              release_entry = fifo.pop_front();
              release_valid = 1'b1;
            end
          end else if (push) begin
            release_entry = entry;
            release_valid = 1'b1;
            push = 1'b0;
          end else begin
            release_valid = 1'b0;
          end
        end
      end
      if (push) fifo.push_back(entry);
      in_queue -= dropped;
      open -= dropped;
      if (accept) begin
        in_queue++;
        open++;
      end

      // Side-band register
      if (!side_error) begin
        if (flags_known && flags == '0 && !contained) begin
          side_q = word_cmp[WORD_W-1:REQ_W];
          side_known = word_known;
          side_parity_bad = 1'b0;
        end else if (!flags_known) begin
          if (!word_known || side_q != word_cmp[WORD_W-1:REQ_W]) side_known = 1'b0;
        end
      end

      // Controller and status
      main_rst_next  = main_rst_q;
      contained_next = contained || mismatch || queue_error;
      case (state)
        CTRL_RUN: begin
          if (seen) begin
            main_rst_next = 1'b0;
            state = CTRL_WAIT;
          end
        end
        CTRL_WAIT: ;
        CTRL_WALK: begin
          if (fail_now) begin
            state = seen ? CTRL_WAIT : CTRL_FAILED;
            contained_next = 1'b1;
            st_done = 1'b1;
            st_pass = 1'b0;
            fail_bit = k;
            last_error = x;
            ev_fail = 1'b1;
          end else if (seen) begin
            state = CTRL_WAIT;
          end else if (pass_now) begin
            state = CTRL_RUN;
            main_rst_next = 1'b1;
            armed = 1'b1;
            st_done = 1'b1;
            st_pass = 1'b1;
            last_release = x + 1;
            ev_pass = 1'b1;
          end
        end
        CTRL_FAILED: if (seen) state = CTRL_WAIT;
        default: ;
      endcase
      if (start) contained_next = mismatch || queue_error;
      if (mismatch || queue_error) last_error = x;

      mismatch_was = st_mismatch;
      st_mismatch  = (st_mismatch && !clear[0]) || mismatch;
      if (mismatch && (!mismatch_was || clear[0])) syndrome = flags;
      else if (clear[0]) syndrome = '0;
      if (clear[0]) count = mismatch ? 1 : 0;
      else if (mismatch && count < 65535) count++;
      st_queue_error = (st_queue_error && !clear[1]) || queue_error;
      st_selftest_fail = (st_selftest_fail && !clear[2]) || ev_fail;
      st_protocol_error = (st_protocol_error && !clear[3]) || protocol;
      if (mismatch) mismatches++;
      ev_mismatch = mismatch;
      ev_queue_error = queue_error;
      ev_accept = accept;
      ev_handover = handover;
      ev_push = accept_cmp && !drop;
      ev_drop = drop;

      // Registers of cycle x + 1
      ready_q = main_rst_next && !contained_next && in_queue < depth && open < max_open;
      contained = contained_next;
      shift_resets(main_rst_next);

      main_word = make_word(in.main_req, in.main_side);
      chk_word = make_word(in.chk_req, in.chk_side);
      flags_known = main_known[delay] && chk_known;
      diff = main_pipe[delay] ^ chk_cmp ^ (extra_diff.exists(x) ? extra_diff[x] : '0);
      flags = group_flags(diff & ~diff_force_mask | diff_force_value & diff_force_mask);

      // A real difference in the compare that an injection flips keeps its own groups,
      // even on the injected bit, where the flip alone would cancel it
      if (chk_injected) flags |= group_flags(main_pipe[delay] ^ chk_real);
      word_cmp = chk_cmp;
      word_known = chk_known;
      accept_cmp = accept_pipe[delay];
      chk_cmp = (chk_word ^ flip) & ~chk_force_mask | chk_force_value & chk_force_mask;
      chk_real = chk_word & ~chk_force_mask | chk_force_value & chk_force_mask;
      chk_injected = inject_flip != '0;
      chk_known = 1'b1;
      for (int unsigned s = delay; s > 0; s--) begin
        main_pipe[s]   = main_pipe[s-1];
        main_known[s]  = main_known[s-1];
        accept_pipe[s] = accept_pipe[s-1];
      end
      main_pipe[0] = main_word;
      main_known[0] = 1'b1;
      accept_pipe[0] = accept;
      inject_flip = '0;
      if (inject_taken) inject_flip[in.apb_req.pwdata[7:0]] = 1'b1;

      for (int unsigned s = delay - 1; s > 0; s--) rsp_line[s] = rsp_line[s-1];
      rsp_line[0] = main_rsp;
      rsp_q = in.sys_rsp;

      chk_rst_last = chk_rst_now;
      seen_last = seen;
      seen = sync_first;
      sync_first = in.core_reset_req;
    endfunction

    function void shift_resets(bit value);
      for (int unsigned s = delay - 1; s > 0; s--) rst_line[s] = rst_line[s-1];
      rst_line[0] = main_rst_q;
      main_rst_q  = value;
    endfunction

    // Mark the stored entry at a position behind the head (0 is the next to be released)
    function bit poison_entry(int unsigned position);
      if (position >= fifo.size()) return 1'b0;
      fifo[position].bad = 1'b1;
      return 1'b1;
    endfunction

    function bit idle();
      return fifo.size() == 0 && !release_valid && awaited.size() == 0 && in_queue == 0 && open == 0;
    endfunction
  endclass

endpackage
