// A mismatch in every group, from the main core and from the checker, by the core fault
// hooks: error pair in t + N + 3, syndrome, status and count, nothing wrong handed to the
// system, and the recovery through a core reset
class lb_ls_mismatch extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Flip one bit in main cycle t (checker cycle t + N) and check the reaction
  task output_fault(int which, int unsigned bit_index);
    longint unsigned t;
    logic [31:0] expected;
    word_t mask;
    longint unsigned e;
    logic slverr;
    wait_cycles($urandom_range(20, 60));
    first_error = NEVER;
    t = now() + 3;
    mask = '0;
    mask[bit_index] = 1'b1;
    flip_output(which, which == 0 ? t : t + delay, mask);
    at_cycle(t + delay + 8);
    lb_ls_report::check(first_error == t + delay + 3, now(), $sformatf(
                        "core %0d bit %0d flipped in main cycle %0d: error pair from cycle %0d, expected %0d",
                        which,
                        bit_index,
                        t,
                        first_error,
                        t + delay + 3
                        ));
    expected = '0;
    expected[model.group_of(bit_index)] = 1'b1;
    read_expect(ADDR_SYNDROME, expected, '1, $sformatf("SYNDROME after bit %0d", bit_index));
    read_expect(ADDR_STATUS, 32'h0000_0B01, 32'h0000_0F0F, "STATUS after a mismatch");
    read_expect(ADDR_COUNT, 32'h1, '1, "COUNT after a one-cycle mismatch");
    wait_cycles(20);
    core_reset_checked(2 * delay + 2, e);
    apb_write(ADDR_STATUS, 32'h1, slverr);
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after the clear");
    read_expect(ADDR_SYNDROME, 32'h0, '1, "SYNDROME after the clear");
  endtask

  // Flip a state bit of one core and let the divergence grow until it is caught
  task state_fault(int which, lb_ls_core_state_t mask);
    longint unsigned t;
    longint unsigned e;
    logic slverr;
    wait_cycles($urandom_range(20, 60));
    first_error = NEVER;
    t = now() + 3;
    flip_state(which, which == 0 ? t : t + delay, mask);
    at_cycle(t + delay + 200);
    lb_ls_report::check(
        first_error != NEVER && first_error > t + delay, now(), $sformatf(
        "core %0d state fault at main cycle %0d: error pair from cycle %0d", which, t, first_error
        ));
    read_expect(ADDR_STATUS, 32'h0000_0B01, 32'h0000_0F0F, "STATUS after a state fault");
    core_reset_checked(2 * delay + 2, e);
    apb_write(ADDR_STATUS, 32'h1, slverr);
  endtask

  task body();
    lb_ls_core_state_t mask;
    watchdog_limit = 60_000;
    system.ready_pct = 80;
    system.latency_min = 1;
    system.latency_max = 4;
    system.irq_pct = 1;
    power_on(3);

    for (int which = 0; which < 2; which++) begin
      for (int unsigned g = 0; g < num_groups; g++) begin
        output_fault(which, group_bit(g, (g + which) % 2 == 1));
      end
      output_fault(which, REQ_W - 1);
    end

    // State faults: the accumulator, which feeds the addresses, and the side-band level
    for (int which = 0; which < 2; which++) begin
      mask = '0;
      mask.acc[2] = 1'b1;
      state_fault(which, mask);
      mask = '0;
      mask.level[5] = 1'b1;
      state_fault(which, mask);
    end
    drain();
  endtask

endclass
