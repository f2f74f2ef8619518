// Controller and collar resets alone, in mid-run and in mid-traffic, with an access after each
class lb_mbist_reset_cases extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  // With a request on memory m in every cycle from cycle from on, ready must stay low until
  // cycle first and the request of cycle first must be accepted
  task expect_first_access(int unsigned m, longint unsigned from, longint unsigned first,
                           lb_mbist_note_e which);
    bit ok;
    ok = 1'b1;
    for (longint unsigned n = from; n <= first; n++) begin
      at_negedge(n);
      ok &= vif.fn_req[m].valid && vif.fn_rsp[m].ready == (n == first);
    end
    lb_mbist_report::check(ok, first, $sformatf(
                           "memory %0d: requests from cycle %0d should be refused until cycle %0d and accepted there",
                           m, from, first));
    if (ok) note(which);
  endtask

  // Staged record sent to memory m, taken by accesses accepted from two cycles after the
  // access phase
  task commit(int unsigned m, lb_mbist_rec_t rec, longint unsigned at = 0);
    apb_write(ADDR_REC_VALID, rec_valid_register(rec));
    apb_write(ADDR_REC_ROW01, {rec.row[1], rec.row[0]});
    apb_write(ADDR_REC_ROW23, {rec.row[3], rec.row[2]});
    apb_write(ADDR_REC_IO, rec_io_register(rec));
    apb_write(ADDR_REC_SEL, m);
    apb_write(ADDR_REC_COMMIT, 32'h1, 1'b0, at);
  endtask

  // Every other memory serves a request in every cycle while memory m is left alone
  task traffic_except(int unsigned m, int unsigned cycles);
    for (int k = 0; k < int'(num_mems); k++) traffic_rate[k] = k == int'(m) ? 0 : 100;
    wait_cycles(cycles);
    for (int k = 0; k < int'(num_mems); k++) traffic_rate[k] = 0;
    wait_cycles(FN_READ_LAT + 3);
  endtask

  task restore(int unsigned m, lb_mbist_rec_t rec);
    commit(m, rec);
    fn.forget(m);
    fn.set_record(m, visible(rec, cfg.mem[m]), access_cycle + 2);
    record_undefined[m] = 1'b0;
  endtask

  task body();
    longint unsigned start_cycle;
    longint unsigned asserted;
    longint unsigned raw_first;
    longint unsigned at;
    lb_mbist_rec_t rec;
    lb_mbist_rec_t committed_before;
    logic [31:0] data;
    bit write_on_bus;
    watchdog_limit = 200_000;
    power_on(5);
    for (int m = 0; m < num_mems; m++) address_pool(m, 20);

    // Design review MB4: memory 1 repaired, then a controller reset in memory 1's raw pass
    // while memories 0 and 2 serve traffic
    clear_all_faults();
    inject(1, 1'b0, stuck_io(4, 1'b0));
    inject(1, 1'b0, row_fault(8 * 4, 4, 1'b1));
    run_checked(march_c(8'h02), "repair of memory 1");
    clear_all_faults();
    traffic(300);
    write_program(march_c(8'h02));
    traffic_rate[0] = 80;
    traffic_rate[2] = 80;
    start_apb(start_cycle);
    asserted = start_cycle + 1 + T_START + T_TAKE + pass_length(prog_now, spare_words(cfg.mem[1])) + T_PASS + 700;
    traffic_rate[1] = 100;
    fork
      reset_controller(4, asserted);
      apb_read(ADDR_PROG, data, asserted + 4);
      expect_first_access(1, asserted, asserted + 3, NOTE_RST_FIRST_READY);
    join
    lb_mbist_report::check(data == prog_register(default_prog(cfg)), access_cycle,
                           $sformatf("PROG in the first cycle after the release reads %h", data));
    traffic(300, 80);
    check_records();

    // Controller reset in mid-traffic with no run
    traffic_rate[0] = 100;
    traffic_rate[1] = 100;
    traffic_rate[2] = 100;
    reset_controller(3);
    traffic(200, 100);
    check_records();

    // Memory 2 under test with a test write on the bus in the cycle of a one-cycle
    // controller reset, while memories 0 and 1 serve a request in every cycle. Memory 1
    // holds the repair from above.
    write_program(march_c(8'h04));
    traffic_rate[0] = 100;
    traffic_rate[1] = 100;
    start_apb(start_cycle);
    raw_first = start_cycle + 1 + T_START + T_TAKE;
    asserted = raw_first + 21;
    at_negedge(raw_first + 3);
    write_on_bus = 1'b0;
    for (int i = 0; i < model.ops[2].size(); i++) begin
      if (model.ops[2][i].cycle == asserted + 1) write_on_bus = model.ops[2][i].write;
    end
    lb_mbist_report::check(write_on_bus, now(), $sformatf(
                           "the model has no test write of memory 2 on the bus in cycle %0d", asserted));
    traffic_rate[2] = 100;
    fork
      reset_controller(1, asserted);
      expect_first_access(2, asserted, asserted + 3, NOTE_RST_FIRST_READY);
    join
    if (write_on_bus) note(NOTE_RST_TEST_WRITE);
    traffic(300, 100);
    check_records();

    // Controller resets in the TAKE slot t of memory 2 and in the two cycles after it, with
    // requests on every port in every cycle. Free is low at the collar from cycle t - 1 and
    // the reset raises it in its own cycle c, so ready is low from t + 2 to c + 2.
    for (int offset = 0; offset < 3; offset++) begin
      write_program(march_c(8'h04));
      for (int m = 0; m < num_mems; m++) traffic_rate[m] = 100;
      start_apb(start_cycle);
      reset_controller(2, start_cycle + 1 + T_START + offset);
      traffic(100, 100);
    end
    check_records();

    // Collar resets alone in mid-traffic, memory 2 without a record and memory 1 with one.
    // A collar released in cycle r is ready from cycle r + 3.
    for (int m = 0; m < num_mems; m++) traffic_rate[m] = 100;
    at = now() + 3;
    fork
      reset_collar(2, 3, at);
      expect_first_access(2, at, at + 3 + 3, NOTE_FN_RST_FIRST_READY);
    join
    wait_cycles(20);
    at = now() + 3;
    fork
      reset_collar(1, 1, at);
      expect_first_access(1, at, at + 1 + 3, NOTE_FN_RST_FIRST_READY);
    join
    wait_cycles(20);
    traffic(300, 100);
    check_records();

    // A controller reset in the cycle the analysis record of memory 1 is on the test bus
    // leaves that record undefined bit by bit, and a commit writes it again
    inject(1, 1'b0, stuck(4 * 50 + 1, 20, 1'b1));
    write_program(march_c(8'h02));
    traffic_rate[0] = 100;
    traffic_rate[2] = 100;
    start_apb(start_cycle);
    asserted = start_cycle + 1 + T_START + T_TAKE + pass_length(prog_now, spare_words(cfg.mem[1])) + T_PASS +
        pass_length(prog_now, words(cfg.mem[1])) + REC_SLOT + 1;
    reset_controller(3, asserted);
    lb_mbist_report::check(model.record_written[1] && model.record_slot[1] + 1 == asserted && record_undefined[1],
                           now(), $sformatf("the model has no record write of memory 1 on the bus in cycle %0d",
                                            asserted));
    clear_all_faults();
    traffic_except(1, 100);
    check_records();
    restore(1, record_new[1]);
    traffic(300, 100);
    check_records();

    // The same for a commit to memory 0, while memories 1 and 2 serve traffic
    rec = '0;
    rec.row_valid = 4'b0011;
    rec.row[0] = 16'd17;
    rec.row[1] = 16'd200;
    committed_before = fn.record[0];
    traffic_rate[1] = 100;
    traffic_rate[2] = 100;
    at = now() + 40;
    fork
      commit(0, rec, at);
      reset_controller(2, at + 1);
    join
    mark_record_undefined(0, committed_before, rec);
    note(NOTE_RST_COMMIT_RECORD);
    traffic_except(0, 100);
    check_records();
    restore(0, rec);
    traffic(300, 100);
    check_records();

    // A collar reset of a memory that the run is not testing leaves the run alone
    write_program(march_c(8'h04));
    start_apb(start_cycle);
    traffic_rate[0] = 100;
    fork
      reset_collar(0, 5, start_cycle + 40);
      expect_first_access(0, start_cycle + 40, start_cycle + 40 + 5 + 3, NOTE_FN_RST_FIRST_READY);
    join
    wait_run_end();
    traffic_rate[0] = 0;
    check_outcome();
    traffic(200);
  endtask
endclass
