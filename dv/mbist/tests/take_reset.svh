// Controller resets next to a TAKE slot and in the cycles where ready gives a short pulse
class lb_mbist_take_reset extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Offsets from the start cycle of a reference run of memories 1 and 2
  longint unsigned take_at[MAX_MEMS];
  longint unsigned give_at[MAX_MEMS];
  longint unsigned raw_at;

  // Controller resets, and requests accepted in the first cycle after their release
  int unsigned     resets;
  int unsigned     first_accepted;

  // Controller reset asserted in cycle at and released in cycle at + cycles. Every port
  // offers a request and PROG is read in the first cycle after the release. The monitor
  // checks ready against the rule in every cycle, and the scoreboard the data.
  task controller_reset(longint unsigned at, string label, int unsigned cycles = 2,
                        bit wait_post = 1'b1);
    logic [31:0] data;
    $display("%s: rst_n asserted in cycle %0d, released in %0d", label, at, at + cycles);
    fork
      reset_controller(cycles, at);
      apb_read(ADDR_PROG, data, at + cycles);
      first_access(at + cycles);
    join
    resets++;
    lb_mbist_report::check(access_cycle == at + cycles && data == prog_register(default_prog(cfg)), access_cycle,
                           $sformatf("%s: PROG read in cycle %0d after the release in %0d returns %h", label,
                                     access_cycle, at + cycles, data));
    if (wait_post) wait_run_end();
  endtask

  task first_access(longint unsigned cycle_number);
    at_negedge(cycle_number);
    for (int m = 0; m < int'(num_mems); m++) begin
      lb_mbist_report::check(vif.fn_req[m].valid, cycle_number,
                             $sformatf("memory %0d: no request in the first cycle after the release", m));
      if (vif.fn_req[m].valid && vif.fn_rsp[m].ready) first_accepted++;
    end
  endtask

  // A run of memories 1 and 2, with an abort in cycle s + abort_offset when it is above
  // zero, and a controller reset in cycle s + offset
  task run_reset(longint unsigned offset, string label, longint unsigned abort_offset = 0);
    longint unsigned start_cycle;
    write_program(march_c(8'h06));
    start_apb(start_cycle, abort_offset);
    if (abort_offset > 0) begin
      apb_write(ADDR_CTRL, {23'b0, irq_en_expected, 6'b0, 2'b10}, 1'b0, start_cycle + abort_offset);
    end
    controller_reset(start_cycle + offset, label);
  endtask

  // ready of the memory being taken in cycle t + k of its TAKE slot t, with rst_n asserted
  // in cycle t + offset, as the specification lists the outcomes near a TAKE slot. With
  // POST the hold keeps ready low from c + 3 or t + 2, whichever comes first.
  function bit listed_ready(int offset, int k);
    if (cfg.post_enable) return k < (offset + 3 < 2 ? offset + 3 : 2);
    return offset < 0 || k < 2 || k > offset + 2;
  endfunction

  function string near_take(int offset);
    return $sformatf("t %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  // rst_n asserted in cycle t + offset of the TAKE slot t of memory m, in a run of memories
  // 1 and 2. Memory 1 is taken right after START, which comes from the pin so that a reset
  // can meet the start cycle t - 3. Memory 2 is taken right after the GIVE of memory 1.
  task take_case(int unsigned m, int offset);
    longint unsigned start_cycle;
    longint unsigned at;
    longint unsigned take;
    string label;
    bit seen[8];
    write_program(march_c(8'h06));
    at = now() + 4;
    if (m != 1) begin
      start_apb(start_cycle);
      at = start_cycle;
    end
    take = at + take_at[m];
    label = $sformatf("TAKE slot t = %0d of memory %0d, %s", take, m, near_take(offset));
    fork
      if (m == 1) start_pin(start_cycle, at);
      begin
        // A reset in the start cycle comes after the pin edge and after the run is tracked
        wait (tracking);
        #1;
        controller_reset(take + longint'(offset), label, 2, 1'b0);
      end
      for (int k = 0; k < 8; k++) begin
        at_negedge(take + k - 1);
        seen[k] = vif.fn_rsp[m].ready;
      end
    join
    for (int k = 0; k < 8; k++) begin
      lb_mbist_report::check(seen[k] == listed_ready(offset, k - 1), take + k - 1, $sformatf(
                             "%s: ready of memory %0d is %0d in cycle %s, expected %0d", label, m,
                             seen[k], near_take(k - 1), listed_ready(offset, k - 1)));
    end
    wait_run_end();
  endtask

  task body();
    longint unsigned post_end;
    longint unsigned abort_offset;
    longint unsigned at;
    watchdog_limit = 1_500_000;
    resets = 0;
    first_accepted = 0;
    clear_all_faults();
    for (int m = 0; m < int'(num_mems); m++) begin
      address_pool(m, 16);
      traffic_rate[m] = 100;
    end
    power_on(5);
    wait_run_end();
    if (cfg.post_enable) begin
      show_run("POST");
      check_outcome();
    end

    // Reference run for the schedule
    run_checked(march_c(8'h06), "reference run of memories 1 and 2");
    for (int m = 1; m < 3; m++) begin
      take_at[m] = model.take[m] - model.start;
      give_at[m] = model.give[m] - model.start;
    end
    raw_at = take_at[1] + T_TAKE + pass_length(prog_now, spare_words(cfg.mem[1])) + T_PASS;

    // Around the TAKE slot t of memory 1 after START, and of memory 2 after the GIVE slot g
    // of memory 1, where t is g + 2, so that sweep also covers g - 1 to g + 5
    for (int m = 1; m < 3; m++) begin
      for (int offset = -3; offset <= 3; offset++) take_case(m, offset);
    end

    // Around the GIVE slot of memory 2, the last of the run
    for (int k = 0; k < 6; k++) run_reset(give_at[2] + k, $sformatf("GIVE slot g of memory 2, g + %0d", k));

    // Abort in cycle a of the raw pass of memory 1, given back in slot a + T_PASS + 1
    abort_offset = raw_at + 100;
    for (int k = 1; k < 7; k++) begin
      run_reset(abort_offset + T_PASS + k, $sformatf("abort in a, a + T_PASS + %0d", k), abort_offset);
    end

    // Collar of memory 1 released from its reset in cycle r
    for (int k = 0; k < 5; k++) begin
      at = now() + 4;
      fork
        reset_collar(1, 3, at);
        controller_reset(at + 3 + k, $sformatf("collar of memory 1 released in r, r + %0d", k));
      join
    end

    // End of the POST in its first idle cycle e
    if (cfg.post_enable) begin
      controller_reset(now() + 4, "POST for the sweep of its end", 2, 1'b0);
      for (int k = 0; k < 5; k++) begin
        while (!model.ended) @(posedge vif.clk);
        post_end = model.finish;
        lb_mbist_report::check(post_end == release_cycle + run_length(cfg, default_prog(cfg), '0) + 1, now(),
                               $sformatf("POST after the release in %0d ends in %0d", release_cycle, post_end));
        controller_reset(post_end + k, $sformatf("end of the POST e = %0d, e + %0d", post_end, k), 2, 1'b0);
      end
      wait_run_end();
    end

    traffic(200, 100);
    check_records();
    $display("%0d controller resets, %0d requests accepted in the first cycle after a release", resets,
             first_accepted);
    for (int m = 0; m < int'(num_mems); m++) begin
      $display("memory %0d: %0d writes, %0d reads answered", m, fn.writes[m], fn.answered[m]);
    end
    lb_mbist_report::check(first_accepted > 0, now(), "no request was accepted in the first cycle after a release");
  endtask
endclass
