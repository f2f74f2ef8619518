// Aborts at random points of a run, then traffic on the memories given back
class lb_mbist_abort_random extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned start_cycle;
    longint unsigned offset;
    lb_mbist_prog_t prog;
    int unsigned iterations;
    watchdog_limit = 400_000;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 10;
    power_on(5);
    prog = march_c(8'h06);
    write_program(prog);
    for (int i = 0; i < int'(iterations); i++) begin
      clear_all_faults();
      if (i % 2 == 1) inject(1, 1'b0, stuck($urandom_range(0, 255), $urandom_range(0, 33), 1'($urandom())));
      offset = $urandom_range(3, run_length(cfg, prog, '0) - 1);
      start_apb(start_cycle, offset);
      apb_write(ADDR_CTRL, {23'b0, irq_en_expected, 6'b0, 2'b10}, 1'b0, start_cycle + offset);
      wait_run_end();
      show_run($sformatf("abort %0d cycles after the start", offset));
      lb_mbist_report::check(model.aborted && model.finish == start_cycle + offset + T_ABORT + 1, now(),
                             "the model did not take the abort");
      check_outcome();
      clear_all_faults();
      traffic(200);
    end
  endtask
endclass
