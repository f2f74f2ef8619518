// Run marks for the cover module and the steps that the fault, self-test, injection and
// meeting tests share

typedef enum int {
  MARK_ENTRY_ERROR,
  MARK_WRITE_ADDR_ERROR,
  MARK_READ_ADDR_ERROR,
  MARK_RELEASE_ERROR,
  MARK_SIDE_ERROR,
  MARK_DELAY_UPSET,
  MARK_SELFTEST_STUCK_0,
  MARK_SELFTEST_STUCK_1,
  MARK_MEET_MISMATCH_RESET,
  MARK_MEET_RESPONSE_RESET,
  MARK_MEET_INJECT_SELFTEST,
  MARK_MEET_INJECT_RESET,
  MARK_MEET_INJECT_CONTAINED,
  MARK_MEET_ERROR_HANDOVER,
  MARK_MEET_CLEAR_MISMATCH,
  MARK_MEET_CLEAR_STICKY,
  MARK_MEET_INJECT_MISMATCH,
  MARK_MEET_ACCEPT_RESET,
  MARK_MEET_ERROR_WALK_START,
  MARK_MEET_RESET_CHECK,
  MARK_MEET_RESET_FAILED_CHECK,
  MARK_INJECT_GROUP,
  NUM_MARKS
} lb_ls_mark_e;

// Counts that lb_ls_tb_cover watches. A test marks an event once it has checked it.
class lb_ls_marks;
  static int unsigned hits[NUM_MARKS];

  static function void mark(lb_ls_mark_e which);
    hits[which]++;
  endfunction
endclass

class lb_ls_fault_steps extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  function void mark(lb_ls_mark_e which);
    lb_ls_marks::mark(which);
  endfunction

  // Error pair first seen in cycle x, looked at four cycles later
  task expect_error(longint unsigned x, string what);
    if (now() < x + 4) at_cycle(x + 4);
    lb_ls_report::check(first_error == x, now(), $sformatf(
                        "%s: error pair from cycle %0d, expected %0d", what, first_error, x));
  endtask

  // The spec's bound for a core fault: the first main cycle d from cycle from on in which
  // the two cores' words differ gives the error pair in d + N + 3
  task expect_bound(longint unsigned from, longint unsigned limit, string what);
    longint unsigned d;
    at_cycle(from + limit);
    d = NEVER;
    foreach (sys_check.differences[i]) begin
      if (sys_check.differences[i] >= from && sys_check.differences[i] < d) begin
        d = sys_check.differences[i];
      end
    end
    lb_ls_report::check(d != NEVER, now(), $sformatf("%s: the cores never differed", what));
    if (d != NEVER) expect_error(d + delay + 3, what);
  endtask

  // Core reset after an error, then the sticky bits cleared
  task recover();
    longint unsigned e;
    logic slverr;
    wait_cycles(12);
    core_reset_checked(2 * delay + 2, e);
    apb_write(ADDR_STATUS, 32'hF, slverr);
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the recovery");
    sys_check.drops_allowed = 1'b0;
    sys_check.unstable_allowed = 1'b0;
    first_error = NEVER;
  endtask

  // Status after an error of one kind: sticky bit, contained, running, ERR, and the
  // syndrome, count and self-test result as the model has them
  task expect_status(int unsigned sticky, bit running, string what);
    logic [31:0] expected;
    expected = 32'(1) << sticky;
    expected[STATUS_CONTAINED] = 1'b1;
    expected[STATUS_ERR] = 1'b1;
    expected[STATUS_RUNNING] = running;
    read_expect(ADDR_STATUS, expected, 32'h0000_0B0F, what);

    // The model checks the data of every read
    apb_read(ADDR_SYNDROME, expected);
    apb_read(ADDR_COUNT, expected);
    apb_read(ADDR_SELFTEST, expected);
  endtask

  // Checker input and reset delay lines. Stage k of u_chk_rsp_delay in cycle x reaches
  // chk_rsp in cycle x + N - 1 - k, and so does a flipped stage of u_chk_rst_delay.
  task upset_rsp_stage(int unsigned stage, int unsigned bit_index);
    rsp_t mask;
    internal_faults = 1'b1;
    fault.flip_chk_rsp_stage(stage, bit_index);
    mask = '0;
    mask[bit_index] = 1'b1;
    model.rsp_line[stage] ^= mask;
    mark(MARK_DELAY_UPSET);
  endtask

  task upset_rst_stage(int unsigned stage);
    internal_faults = 1'b1;
    fault.flip_chk_rst_stage(stage);
    model.rst_line[stage] = !model.rst_line[stage];
    mark(MARK_DELAY_UPSET);
  endtask

  // A flipped sys_side register bit. The model takes the pins' new level once the deposit
  // has landed, and sees the parity error in this one cycle, because the parity is taken
  // afresh from the register at its end.
  task upset_side_once(int unsigned bit_index);
    internal_faults = 1'b1;
    fault.flip_side(bit_index);
    #1;
    model.side_q = vif.sys_side;
    model.side_parity_bad = 1'b1;
    @(posedge vif.clk);
    model.side_parity_bad = 1'b0;
    #1;
  endtask

  // Requests of the model's queue from a position on, as they would reach the system
  function void queued_requests(int unsigned from, ref req_t requests[$]);
    requests.delete();
    foreach (model.fifo[i]) if (i >= from) requests.push_back(model.fifo[i].req);
  endfunction

  // No request of the list is handed to the system for the given number of cycles
  task expect_never_handed(ref req_t requests[$], input int unsigned cycles, input string what);
    repeat (cycles) begin
      after_edge();
      if (vif.sys_req.valid) begin
        foreach (requests[i]) begin
          lb_ls_report::check(vif.sys_req != requests[i], now(), $sformatf(
                              "%s: dropped request %h presented to the system", what, requests[i]));
        end
      end
    end
  endtask

  // The self-test start b for a core reset request sampled high from e for the given
  // number of cycles, for cores that have been running
  function longint unsigned walk_start(longint unsigned e, int unsigned cycles);
    longint unsigned b;
    b = e + cycles + 2;
    if (e + 2 * delay + 4 > b) b = e + 2 * delay + 4;
    return b;
  endfunction

  // Hold a compare XOR output from cycle b on, the cycle the walk starts, so that no armed
  // cycle sees it
  task hold_diff_at(longint unsigned b, int unsigned bit_index, bit value);
    at_cycle(b);
    hold_diff(bit_index, value);
  endtask

  // The first bit whose walk check fails with XOR output i held at value
  function int unsigned expected_fail_bit(int unsigned i, bit value);
    if (!value) return i;
    for (int unsigned k = 0; k < width; k++) begin
      if (model.group_of(k) != model.group_of(i)) return k;
    end
    return width;
  endfunction
endclass
