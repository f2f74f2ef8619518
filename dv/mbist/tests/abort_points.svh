// Aborts in every phase of the schedule and at its edges, placed from a reference run
class lb_mbist_abort_points extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // Offsets from the start cycle of a reference run of the same program and faults
  longint unsigned take_at[MAX_MEMS];
  longint unsigned spare_at[MAX_MEMS];
  longint unsigned raw_at[MAX_MEMS];
  longint unsigned analysis_at[MAX_MEMS];
  longint unsigned verify_at[MAX_MEMS];
  longint unsigned give_at[MAX_MEMS];
  longint unsigned last_busy;

  function void schedule(lb_mbist_prog_t prog);
    for (int m = 0; m < int'(num_mems); m++) begin
      if (!model.taken[m]) continue;
      take_at[m] = model.take[m] - model.start;
      spare_at[m] = take_at[m] + T_TAKE;
      raw_at[m] = spare_at[m];
      if (cfg.mem[m].spare_rows > 0) raw_at[m] += pass_length(prog, spare_words(cfg.mem[m])) + T_PASS;
      analysis_at[m] = raw_at[m] + pass_length(prog, words(cfg.mem[m]));
      verify_at[m] = analysis_at[m] + T_ANALYSIS;
      give_at[m] = model.give[m] - model.start;
    end
    last_busy = model.length();
  endfunction

  // ready of memory m in cycles t - 1 to t + 4 of a TAKE slot t that an abort in a
  // cancels. An abort in t - 1 comes after free fell, so ready is low in t + 2 alone.
  task cancelled_take(int unsigned m, longint unsigned take, longint unsigned a);
    for (longint unsigned n = take - 1; n <= take + 4; n++) begin
      bit expected;
      expected = !(a + 1 == take && n == take + 2);
      at_negedge(n);
      lb_mbist_report::check(vif.fn_rsp[m].ready == expected, n, $sformatf(
                             "abort in t - %0d of the TAKE slot t = %0d of memory %0d: ready %0d in cycle t + %0d, expected %0d",
                             take - a, take, m, vif.fn_rsp[m].ready, n - take, expected));
    end
  endtask

  // Starts from the pin when the abort must land before an APB start could be followed. With
  // watch set, that memory takes a request in every cycle, and its ready is checked around
  // the TAKE slot s + take_offset that the abort cancels.
  task abort_case(longint unsigned offset, string label, int watch = -1, longint unsigned take_offset = 0);
    longint unsigned start_cycle;
    logic [31:0] abort_word;
    abort_word = {23'b0, irq_en_expected, 6'b0, 2'b10};
    if (watch >= 0) traffic_rate[watch] = 100;
    if (offset < 3) begin
      longint unsigned at;
      at = now() + 4;
      fork
        start_pin(start_cycle, at, offset);
        apb_write(ADDR_CTRL, abort_word, 1'b0, at + offset);
        if (watch >= 0) cancelled_take(watch, at + take_offset, at + offset);
      join
    end else begin
      start_apb(start_cycle, offset);
      fork
        apb_write(ADDR_CTRL, abort_word, 1'b0, start_cycle + offset);
        if (watch >= 0) cancelled_take(watch, start_cycle + take_offset, start_cycle + offset);
      join
    end
    wait_run_end();
    if (watch >= 0) traffic_rate[watch] = 0;
    show_run($sformatf("abort %s, %0d cycles after the start", label, offset));
    lb_mbist_report::check(model.aborted && model.finish == start_cycle + offset + T_ABORT + 1, now(),
                           $sformatf("%s: the model did not take the abort", label));
    check_outcome();
    traffic(100);
  endtask

  task body();
    lb_mbist_prog_t prog;
    logic [31:0] data;
    longint unsigned asserted;
    watchdog_limit = 800_000;
    power_on(5);

    // Memory 0 is repaired and verified, memory 1 passes
    clear_all_faults();
    inject(0, 1'b0, stuck(700, 12, 1'b1));
    prog = march_c(8'h03);
    run_checked(prog, "reference");
    lb_mbist_report::check(model.verify[0] && !model.verify[1], now(),
                           "the reference run should verify memory 0 only");
    schedule(prog);

    abort_case(1, "in the first start slot, t - 2 of memory 0", 0, take_at[0]);
    abort_case(T_START, "in the last start slot, t - 1 of memory 0", 0, take_at[0]);
    abort_case(take_at[0], "in the first TAKE slot");
    abort_case(take_at[1] + T_TAKE - 1, "in the last TAKE slot of memory 1");
    abort_case(spare_at[0] + 37, "in the spare pass");
    abort_case(raw_at[0] - T_PASS, "in the first slot of the spare drain");
    abort_case(raw_at[0] - 1, "in the last slot of the spare drain");
    abort_case(raw_at[0] + 1000, "in the raw pass");
    abort_case(analysis_at[0], "in the first ANALYSIS slot");
    abort_case(analysis_at[0] + REC_SLOT - 1, "in the slot before the record");
    abort_case(analysis_at[0] + REC_SLOT, "in the record slot");
    abort_case(analysis_at[0] + T_ANALYSIS - 1, "in the last ANALYSIS slot before a verify pass");
    abort_case(verify_at[0] + 5, "in the verify pass");
    abort_case(give_at[0] - 1, "in the last slot of the verify drain");
    abort_case(give_at[0], "in the first GIVE slot, t - 2 of memory 1", 1, take_at[1]);
    abort_case(give_at[0] + T_GIVE - 1, "in the last GIVE slot, t - 1 of memory 1", 1, take_at[1]);
    abort_case(analysis_at[1] + T_ANALYSIS - 2, "before the result slot of memory 1");
    abort_case(analysis_at[1] + T_ANALYSIS - 1, "in the result slot of memory 1");
    abort_case(last_busy - 1, "in the first END slot");
    clear_all_faults();

    // Controller reset in mid-traffic with no run, and a read in the first cycle after it
    for (int m = 0; m < int'(num_mems); m++) traffic_rate[m] = 100;
    wait_cycles(10);
    asserted = now() + 3;
    fork
      reset_controller(3, asserted);
      apb_read(ADDR_PROG, data, asserted + 3);
    join
    lb_mbist_report::check(data == prog_register(default_prog(cfg)), access_cycle,
                           $sformatf("PROG in the first cycle after the release reads %h", data));
    traffic(200, 100);
    check_records();
  endtask
endclass
