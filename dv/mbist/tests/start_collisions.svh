// Starts, program and record writes that meet a run, and an abort in the last busy cycle
class lb_mbist_start_collisions extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    longint unsigned start_cycle;
    longint unsigned pin_cycle;
    lb_mbist_prog_t prog;
    watchdog_limit = 200_000;
    power_on(5);
    clear_all_faults();

    // A repair on memory 1 gives a record that must survive the refused writes
    inject(1, 1'b0, stuck_io(9, 1'b1));
    run_checked(march_c(8'h02), "repair before the collisions");
    clear_all_faults();

    // While busy: APB START, program and record writes are refused and change nothing
    prog = march_c(8'h06);
    write_program(prog);
    start_apb(start_cycle);
    apb_write(ADDR_CTRL, 32'h0000_0001, 1'b1);
    apb_write(ADDR_CTRL, 32'h0000_0101, 1'b1);
    apb_write(ADDR_PROG, 32'h0001_0101, 1'b1);
    apb_write(ADDR_ELEMENT + 12'h004, 32'h0000_0006, 1'b1);
    apb_write(ADDR_REC_SEL, 32'h1);
    apb_write(ADDR_REC_VALID, 32'h0000_0001, 1'b1);
    apb_write(ADDR_REC_ROW01, 32'h0000_0005, 1'b1);
    apb_write(ADDR_REC_ROW23, 32'h0000_0006, 1'b1);
    apb_write(ADDR_REC_IO, 32'h0000_0003, 1'b1);
    apb_write(ADDR_REC_COMMIT, 32'h0000_0001, 1'b1);
    apb_write(ADDR_CTRL, 32'h0000_0100);

    // Design review MB5: record writes at random points of the run
    for (int i = 0; i < 12; i++) begin
      wait_cycles($urandom_range(1, 300));
      if (!tracking || (model.ended && now() + 6 >= model.finish)) break;
      apb_write(ADDR_REC_VALID + 12'(4 * $urandom_range(0, 4)), $urandom(), 1'b1);
    end

    // A pin start while busy sets PIN_REFUSED
    wait_cycles(20);
    if (tracking) begin
      after_edge();
      vif.start = 1'b1;
      after_edge();
      vif.start = 1'b0;
      pin_refused_expected = 1'b1;
    end
    wait_run_end();
    check_outcome();
    apb_check(ADDR_PROG, prog_register(prog), "PROG after refused writes");
    apb_check(ADDR_ELEMENT + 12'h004, prog.element[1], "ELEMENT[1] after refused writes");
    apb_write(ADDR_STATUS, 32'h0000_0022);
    apb_check(ADDR_STATUS, 32'h0000_0004, "STATUS after clearing DONE and PIN_REFUSED", 32'h0000_0F3F);

    // START and ABORT together while idle do nothing
    apb_write(ADDR_CTRL, 32'h0000_0103);
    wait_cycles(10);
    apb_check(ADDR_STATUS, 32'h0000_0004, "STATUS after START and ABORT while idle", 32'h0000_0F3F);

    // Pin and APB start in one cycle: the pin is taken and the APB start refused. A
    // program write in the start cycle is refused too.
    prog = march_c(8'h04);
    write_program(prog);
    pin_cycle = now() + 6;
    fork
      start_pin(start_cycle, pin_cycle);
      apb_write(ADDR_CTRL, 32'h0000_0101, 1'b1, pin_cycle);
    join
    wait_run_end();
    check_outcome();
    pin_cycle = now() + 6;
    fork
      start_pin(start_cycle, pin_cycle);
      apb_write(ADDR_PROG, 32'h0004_0106, 1'b1, pin_cycle);
    join
    wait_run_end();
    check_outcome();
    apb_check(ADDR_PROG, prog_register(prog), "PROG after a write in the start cycle");

    // An abort in the last busy cycle is ignored
    start_apb(start_cycle, run_length(cfg, prog, '0));
    apb_write(ADDR_CTRL, 32'h0000_0102, 1'b0, start_cycle + run_length(cfg, prog, '0));
    wait_run_end();
    lb_mbist_report::check(!model.aborted, now(), "the model took an abort in the last busy cycle");
    check_outcome();
  endtask
endclass
