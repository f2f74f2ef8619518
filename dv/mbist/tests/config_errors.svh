// Configuration check: every error code, the lowest of several, and only the first ELEMENTS checked
class lb_mbist_config_errors extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task config_case(lb_mbist_prog_t prog, lb_mbist_err_e expected, string label,
                             bit use_pin = 1'b0);
    longint unsigned start_cycle;
    logic [31:0] result_before;
    logic [31:0] fail_map_before;
    lb_mbist_report::check(check_program(cfg, prog) == expected, now(),
                           $sformatf("%s: the model gives code %0d, expected %0d", label,
                                     check_program(cfg, prog), expected));
    apb_read(ADDR_RESULT, result_before);
    apb_read(ADDR_FAIL_MAP, fail_map_before);
    write_program(prog);
    if (use_pin) start_pin(start_cycle);
    else start_apb(start_cycle);
    if (expected == ERR_NONE) begin
      wait_run_end();
      check_outcome();
      return;
    end
    wait_cycles(4);
    apb_check(ADDR_STATUS, {20'b0, 4'(expected), 4'b0, 1'b1, 1'b0, 1'b1, 1'b0}, $sformatf("STATUS after %s", label),
              32'h0000_0F0F);
    apb_check(ADDR_RESULT, result_before, $sformatf("RESULT after %s", label));
    apb_check(ADDR_FAIL_MAP, fail_map_before, $sformatf("FAIL_MAP after %s", label));
  endtask

  task body();
    lb_mbist_prog_t prog;
    watchdog_limit = 100_000;
    power_on(5);
    apb_write(ADDR_CTRL, 32'h0000_0100);

    // A passing run first, so that the result registers have values to keep
    clear_all_faults();
    inject(2, 1'b0, stuck(3, 3, 1'b1));
    run_checked(march_c(8'h04), "run before the checks");
    clear_all_faults();

    prog = march_c(8'h04);
    prog.elements = 0;
    config_case(prog, ERR_ELEMENTS, "no element");
    prog.elements = 17;
    config_case(prog, ERR_ELEMENTS, "17 elements", 1'b1);
    prog.elements = 31;
    config_case(prog, ERR_ELEMENTS, "31 elements");

    prog = march_c(8'h04);
    prog.element[2] = march(ORDER_UP, "");
    config_case(prog, ERR_NO_OP, "an element with no operation");
    prog = march_c(8'h04);
    prog.element[3][4:2] = 3'd7;
    config_case(prog, ERR_OP_COUNT, "seven operations");
    prog = march_c(8'h04);
    prog.element[5][1:0] = 2'd3;
    config_case(prog, ERR_ORDER, "order 3");
    prog = march_c(8'h04);
    prog.element[1] = pause(0);
    config_case(prog, ERR_PAUSE, "an empty pause");
    prog = march_c(8'h04);
    prog.backgrounds = 4'b0000;
    config_case(prog, ERR_BACKGROUND, "no background", 1'b1);
    prog = march_c(8'h00);
    config_case(prog, ERR_MEMORY, "no memory");
    prog = march_c(8'h0C);
    config_case(prog, ERR_MEMORY, "memory 3 of 3");

    // Several errors show the lowest code
    prog = march_c(8'h80, 4'b0000);
    prog.element[4][1:0] = 2'd3;
    prog.element[2] = pause(0);
    config_case(prog, ERR_ORDER, "order, pause, background and memory errors");
    prog.element[0][4:2] = 3'd0;
    config_case(prog, ERR_NO_OP, "and an element with no operation");

    // Elements past ELEMENTS are not checked, and a pause ignores the March fields
    prog = make_prog('{march(ORDER_EITHER, "w1"), pause(3) | 32'h0F00_0003, march(ORDER_DOWN, "r1")},
                     4'b0001, 1'b0, 8'h04);
    prog.element[3] = 32'h0000_0003;
    prog.element[9] = pause(0);
    config_case(prog, ERR_NONE, "errors past ELEMENTS");
  endtask
endclass
