// An injection whose flipped compare meets a real difference of either core: on the
// injected bit, on another bit of its group and in another group, in the cycles next to
// the flipped one, and with the write in the first and the last cycle it is taken
class lb_ls_inject_real extends lb_ls_fault_steps;

  int unsigned inject_bit;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  function word_t one_hot(int unsigned bit_index);
    word_t mask;
    mask = '0;
    mask[bit_index] = 1'b1;
    return mask;
  endfunction

  // A failing case floods the report with pin errors, so the case's own checks are
  // shown even past the report's limit
  function void case_check(bit ok, longint unsigned x, string text);
    lb_ls_report::check(ok, x, text);
    if (!ok && lb_ls_report::errors > SHOWN_ERRORS) $display("ERROR cycle %0d: %s", x, text);
  endfunction

  task read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                  string what);
    logic [31:0] data;
    apb_read(addr, data);
    case_check((data & mask) == (expected & mask), access_cycle, $sformatf(
               "%s: read %h, expected %h", what, data & mask, expected & mask));
  endtask

  // Flags of cycle y as the specification gives them: the groups of a real difference in
  // main cycle y - N - 2, and the injected group when that cycle is the flipped one, m
  function logic [31:0] spec_flags(longint unsigned y, longint unsigned m, longint unsigned first,
                                   longint unsigned last, word_t real_mask);
    logic [31:0] result;
    longint unsigned x;
    result = '0;
    x = y - delay - 2;
    if (x >= first && x <= last) result |= model.group_flags(real_mask);
    if (x == m) result[model.group_of(inject_bit)] = 1'b1;
    return result;
  endfunction

  // Main cycles lo to hi hold the flipped one and the real difference. Every cycle from
  // lo + N + 1 on: the design's flags against the model's, the model's against the
  // specification, and no request accepted in lo to hi (either core's word) on sys_req.
  task watch(longint unsigned m, longint unsigned first, longint unsigned last, word_t real_mask,
             bit need_accept, string what);
    lb_ls_accepted_t mismatching[$];
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned x;
    logic [31:0] expected;
    logic [31:0] got;
    lo = first < m ? first : m;
    hi = last > m ? last : m;
    at_cycle(lo);
    while (now() <= hi + delay + 40) begin
      x = now();

      // Requests of the compares that mismatch
      if (x == m && need_accept) begin
        case_check(vif.main_req.valid && vif.main_rsp.ready, x, $sformatf(
                   "%s: no request accepted in the flipped main cycle", what));
      end
      if (x <= hi && vif.main_req.valid && vif.main_rsp.ready)
        mismatching.push_back('{x, vif.main_req});
      if (x >= lo + delay && x <= hi + delay && vif.chk_req.valid && vif.chk_rsp.ready) begin
        mismatching.push_back('{x - delay, vif.chk_req});
      end

      // Flags
      if (x >= lo + delay + 1 && x <= hi + delay + 4) begin
        expected = spec_flags(x, m, first, last, real_mask);
        case_check(model.flags_known && model.flags == expected, x, $sformatf(
                   "%s: model flags %h, specification %h", what, model.flags, expected));
        got = fault.compare_flags();
        case_check(got === model.flags, x, $sformatf(
                   "%s: flags %h, expected %h", what, got, model.flags));
      end

      // Nothing of them reaches the system
      if (vif.sys_req.valid) begin
        foreach (mismatching[i]) begin
          case_check(vif.sys_req != mismatching[i].req, x, $sformatf(
                     "%s: request %h of main cycle %0d handed to the system",
                     what,
                     mismatching[i].req,
                     mismatching[i].accepted
                     ));
        end
      end
      after_edge();
    end
  endtask

  // Error pair, SYNDROME, COUNT and STATUS of the flags the specification gives
  task expect_outcome(longint unsigned m, longint unsigned first, longint unsigned last,
                      word_t real_mask, bit running, string what);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned first_flag;
    int unsigned flagged;
    string seen;
    lo = first < m ? first : m;
    hi = last > m ? last : m;
    first_flag = NEVER;
    flagged = 0;
    for (longint unsigned y = lo + delay + 2; y <= hi + delay + 2; y++) begin
      if (spec_flags(y, m, first, last, real_mask) != '0) begin
        flagged++;
        if (first_flag == NEVER) first_flag = y;
      end
    end
    if (now() < first_flag + 5) at_cycle(first_flag + 5);
    seen = first_error == NEVER ? "none" : $sformatf("%0d", first_error);
    case_check(first_error == first_flag + 1, now(), $sformatf(
               "%s: error pair from cycle %s, expected %0d", what, seen, first_flag + 1));
    read_check(ADDR_SYNDROME, spec_flags(first_flag, m, first, last, real_mask), '1, $sformatf(
               "SYNDROME, %s", what));
    read_check(ADDR_COUNT, 32'(flagged), '1, $sformatf("COUNT, %s", what));

    // MISMATCH, CONTAINED and ERR set
    if (running)
      read_check(ADDR_STATUS, 32'h0000_0B01, 32'h0000_0F0F, $sformatf("STATUS, %s", what));
  endtask

  // A case that failed leaves the model and the design apart, so a block reset realigns
  // them before the next case; a passing case recovers through a core reset
  task close_case(string text, int unsigned errors_before, bit recovered = 1'b0);
    if (lb_ls_report::errors != errors_before) begin
      $display("case failed: %s, %0d errors", text, lb_ls_report::errors - errors_before);
      power_on(4);
      first_error = NEVER;
    end else if (!recovered) begin
      recover();
    end
  endtask

  // INJECT completed in c = m + N - 1 flips the compare of main cycle m. The core named
  // (0 main, 1 checker) differs on real_bit in main cycles m + from to m + to.
  task meet(int which, int unsigned real_bit, int from, int to, string what,
            longint unsigned at = 0);
    longint unsigned m;
    longint unsigned c;
    longint unsigned first;
    longint unsigned last;
    logic slverr;
    string text;
    int unsigned errors_before;
    errors_before = lb_ls_report::errors;
    if (at == 0) wait_cycles($urandom_range(20, 50));
    first_error = NEVER;
    m = at != 0 ? at : now() + 8;
    c = m + delay - 1;
    first = longint'(m) + from;
    last = longint'(m) + to;
    text = $sformatf(
        "core %0d bit %0d in main cycles %0d to %0d, INJECT %0d completed in %0d, %s",
        which,
        real_bit,
        first,
        last,
        inject_bit,
        c,
        what
    );
    for (longint unsigned x = first; x <= last; x++) begin
      flip_output(which, which == 0 ? x : x + delay, one_hot(real_bit));
    end
    fork
      begin
        apb_write(ADDR_INJECT, 32'(inject_bit), slverr, c);
        case_check(!slverr, c, $sformatf("%s: INJECT refused", text));
      end
      watch(m, first, last, one_hot(real_bit), 1'b1, text);
    join
    expect_outcome(m, first, last, one_hot(real_bit), 1'b1, text);
    close_case(text, errors_before);
  endtask

  // INJECT in the first cycle it is taken, the cycle the cores are released after a core
  // reset. Its flip meets main cycle c + 1 - N, which is a reset word when N > 1.
  task first_taken(int which);
    longint unsigned e;
    longint unsigned c;
    longint unsigned m;
    logic slverr;
    string text;
    int unsigned errors_before;
    errors_before = lb_ls_report::errors;
    wait_cycles($urandom_range(20, 50));
    first_error = NEVER;
    core_reset(2 * delay + 2, e);
    c = walk_start(e, 2 * delay + 2) + width + 3;
    m = c + 1 - delay;
    text = $sformatf(
        "core %0d bit %0d in main cycle %0d, INJECT completed in %0d, the release",
        which,
        inject_bit,
        m,
        c
    );
    flip_output(which, which == 0 ? m : m + delay, one_hot(inject_bit));

    // Requests from the release on reach their compare contained or mismatching
    sys_check.mark_dirty(c);
    fork
      begin
        apb_write(ADDR_INJECT, 32'(inject_bit), slverr, c);
        case_check(!slverr, c, $sformatf("%s: INJECT refused", text));
      end
      watch(m, m, m, one_hot(inject_bit), delay == 1, text);
    join
    case_check(core_release == c, now(), $sformatf(
               "%s: main_rst_n rose in cycle %0d", text, core_release));
    expect_outcome(m, m, m, one_hot(inject_bit), 1'b1, text);
    close_case(text, errors_before);
  endtask

  // INJECT in the last cycle it is taken, the cycle s in which a core reset request is
  // seen. Its flip meets main cycle s + 1 - N, whose request is accepted.
  task last_taken(int which);
    longint unsigned e;
    longint unsigned c;
    longint unsigned m;
    logic slverr;
    logic [31:0] expected;
    string text;
    int unsigned errors_before;
    errors_before = lb_ls_report::errors;
    wait_cycles($urandom_range(20, 50));
    first_error = NEVER;
    c = now() + 8;
    m = c + 1 - delay;
    text = $sformatf(
        "core %0d bit %0d in main cycle %0d, INJECT completed in %0d, reset seen",
        which,
        inject_bit,
        m,
        c
    );
    flip_output(which, which == 0 ? m : m + delay, one_hot(inject_bit));
    fork
      core_reset(2 * delay + 2, e, c - 2);
      begin
        apb_write(ADDR_INJECT, 32'(inject_bit), slverr, c);
        case_check(!slverr, c, $sformatf("%s: INJECT refused", text));
      end
      watch(m, m, m, one_hot(inject_bit), 1'b1, text);
    join
    case_check(e + 1 == c, now(), $sformatf("%s: reset request seen in cycle %0d", text, e + 1));
    expect_outcome(m, m, m, one_hot(inject_bit), 1'b0, text);

    // The self-test clears containment and the pair, and MISMATCH stays
    wait_running();
    case_check(core_release == walk_start(e, 2 * delay + 2) + width + 3, now(), $sformatf(
               "%s: main_rst_n rose in cycle %0d", text, core_release));
    read_check(ADDR_STATUS, 32'h0000_0201, 32'h0000_0F0F, $sformatf("STATUS, %s", text));
    expected = '0;
    expected[model.group_of(inject_bit)] = 1'b1;
    read_check(ADDR_SYNDROME, expected, '1, $sformatf("SYNDROME, %s", text));
    apb_write(ADDR_STATUS, 32'hF, slverr);
    first_error = NEVER;
    close_case(text, errors_before, 1'b1);
  endtask

  task body();
    int unsigned group;
    int unsigned same_group;
    int unsigned other_group;
    watchdog_limit = 60_000;
    internal_faults = 1'b1;
    system.ready_pct = 100;
    system.latency_min = 1;
    system.latency_max = 4;
    inject_bit = width > 58 ? 58 : width / 2;
    group = model.group_of(inject_bit);
    same_group = group_bit(group) != inject_bit ? group_bit(group) : group_bit(group, 1'b1);
    other_group = group_bit((group + 1) % num_groups, 1'b1);
    power_on(4);

    for (int which = 0; which < 2; which++) begin
      // On the default build the main-core case takes main cycle 143 and INJECT in 144
      meet(which, inject_bit, 0, 0, "on the injected bit",
           which == 0 && delay == 2 && now() + 10 < 143 ? 143 : 0);
      meet(which, same_group, 0, 0, "on another bit of its group");
      meet(which, other_group, 0, 0, "in another group");
      meet(which, inject_bit, -1, -1, "in the cycle before");
      meet(which, inject_bit, 1, 1, "in the cycle after");
      meet(which, inject_bit, -2, 0, "the flipped cycle last");
      meet(which, inject_bit, 0, 2, "the flipped cycle first");
      first_taken(which);
      last_taken(which);
    end
    wait_cycles(50);
    drain();
  endtask

endclass
