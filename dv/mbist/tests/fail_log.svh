// Fail log entries, their order and the overflow count, in every pass
class lb_mbist_fail_log extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned start_cycle;
    longint unsigned verify_from;
    lb_mbist_prog_t prog;
    fault_t fault;
    watchdog_limit = 300_000;
    power_on(5);

    // A few fails on memory 2, fewer than the log holds
    clear_all_faults();
    inject(2, 1'b0, stuck(9, 4, 1'b0));
    run_checked(march_c(8'h04, 4'b0011), "one cell, two backgrounds");
    lb_mbist_report::check(model.log.size() > 0 && model.log.size() < LOG_DEPTH && model.overflow == 0,
                           now(), "expected a partly filled log");

    // Spare, raw and verify fails on memory 1. The verify fault appears after the raw pass.
    clear_all_faults();
    inject(1, 1'b1, stuck(3, 1, 1'b1));
    inject(1, 1'b0, stuck(130, 20, 1'b0));
    prog = march_c(8'h02);
    write_program(prog);
    start_apb(start_cycle);
    verify_from = start_cycle + 1 + T_START + T_TAKE + pass_length(prog, spare_words(cfg.mem[1])) + T_PASS +
        pass_length(prog, words(cfg.mem[1])) + T_ANALYSIS;
    fault = stuck(201, 8, 1'b1);
    fault.from = verify_from;
    inject(1, 1'b0, fault);
    fault = stuck(202, 9, 1'b0);
    fault.from = verify_from;
    inject(1, 1'b0, fault);
    wait_run_end();
    show_run("fails in every pass");
    check_outcome();
    lb_mbist_report::check(model.fail_spare[1] && model.fail_raw[1] && model.fail_verify[1] &&
                           model.result[1] == RESULT_UNREPAIRABLE, now(),
                           "expected fails in all three passes and an unrepairable memory");
    lb_mbist_report::check(model.overflow > 0, now(), "expected an overflow");
    clear_all_faults();

    // Every read of memory 0 fails, past the overflow limit
    inject(0, 1'b0, stuck_io(0, 1'b1));
    prog = make_prog('{march(ORDER_EITHER, "r0r0r0r0r0r0"), march(ORDER_EITHER, "r0r0r0r0r0r0"),
                       march(ORDER_EITHER, "r0r0r0r0r0r0"), march(ORDER_EITHER, "r0r0r0r0r0r0"),
                       march(ORDER_EITHER, "r0r0r0r0r0r0"), march(ORDER_EITHER, "r0r0r0r0r0r0")},
                     4'b0001, 1'b0, 8'h01);
    run_checked(prog, "overflow");
    lb_mbist_report::check(model.overflow == 65535, now(),
                           $sformatf("overflow count %0d, expected the limit", model.overflow));
    clear_all_faults();
  endtask
endclass
