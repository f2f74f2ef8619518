// Controller and collar resets alone, in mid-run and in mid-traffic, with an access in the
class lb_mbist_reset_cases extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction
// first cycle after each

  task body();
    longint unsigned start_cycle;
    longint unsigned asserted;
    logic [31:0] data;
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

    // Collar resets alone in mid-traffic: memory 2 without a record, memory 1 with one
    for (int m = 0; m < num_mems; m++) traffic_rate[m] = 100;
    reset_collar(2, 3);
    wait_cycles(20);
    reset_collar(1, 1);
    wait_cycles(20);
    traffic(300, 100);
    check_records();

    // A collar reset of a memory that the run is not testing leaves the run alone
    write_program(march_c(8'h04));
    start_apb(start_cycle);
    traffic_rate[0] = 100;
    reset_collar(0, 5, start_cycle + 40);
    wait_run_end();
    traffic_rate[0] = 0;
    check_outcome();
    traffic(200);
  endtask
endclass
