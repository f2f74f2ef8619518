// Exact run length and address order of several programs
class lb_mbist_run_length extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task order_example();
    int unsigned order_row[$];
    int unsigned order_column[$];
    int unsigned expected[$];
    int unsigned got[$];

    // Four rows of two words, as in the specification's Address order section
    up_order(4, 2, 1'b0, order_row, order_column);
    foreach (order_row[i]) got.push_back(order_row[i] * 2 + order_column[i]);
    expected = '{0, 1, 2, 3, 4, 5, 6, 7};
    lb_mbist_report::check(got == expected, 0, "column-fast up order differs from 0, 1, ..., 7");
    got.delete();
    up_order(4, 2, 1'b1, order_row, order_column);
    foreach (order_row[i]) got.push_back(order_row[i] * 2 + order_column[i]);
    expected = '{0, 2, 4, 6, 1, 3, 5, 7};
    lb_mbist_report::check(got == expected, 0, "row-fast up order differs from 0, 2, 4, 6, 1, 3, 5, 7");
  endtask

  // A program's length from the formula, and the addresses of its first element on one
  // memory in the order the pins saw them
  task length_case(lb_mbist_prog_t prog, string label, bit use_pin = 1'b0);
    longint unsigned start_cycle;
    write_program(prog);
    if (use_pin) start_pin(start_cycle);
    else start_apb(start_cycle);
    wait_run_end();
    show_run(label);
    lb_mbist_report::check(model.length() == run_length(cfg, prog, model.verify_mask()), now(),
                           $sformatf("%s: model length %0d, formula %0d", label, model.length(),
                                     run_length(cfg, prog, model.verify_mask())));
    check_outcome();
  endtask

  task body();
    lb_mbist_prog_t prog;
    watchdog_limit = 600_000;
    order_example();
    power_on(5);

    // One element, one background, every memory, from the start pin
    length_case(make_prog('{march(ORDER_EITHER, "w0")}), "one element", 1'b1);

    // Sixteen elements with pauses, every background, row-fast, memories 1 and 2
    prog = make_prog('{march(ORDER_EITHER, "w1"), pause(1), march(ORDER_DOWN, "r1w0r0"),
                       march(ORDER_UP, "r0w1"), pause(37), march(ORDER_DOWN, "r1r1w0w1w0r0"),
                       march(ORDER_UP, "r0"), march(ORDER_UP, "w1"), march(ORDER_DOWN, "r1w0"),
                       pause(2), march(ORDER_EITHER, "r0w0r0"), march(ORDER_DOWN, "w1r1"),
                       march(ORDER_UP, "r1w0r0w1"), march(ORDER_DOWN, "r1"), pause(100),
                       march(ORDER_EITHER, "r1w0")}, 4'b1111, 1'b1, 8'h06);
    length_case(prog, "sixteen elements, four backgrounds, row-fast");

    // Down elements column-fast and row-fast on two backgrounds
    prog = make_prog('{march(ORDER_DOWN, "w0"), march(ORDER_DOWN, "r0w1"), march(ORDER_UP, "r1")},
                     4'b1010, 1'b0, 8'h05);
    length_case(prog, "down order, checkerboard and column stripe");
    prog.row_fast = 1'b1;
    length_case(prog, "down order row-fast, checkerboard and column stripe");

    // A long pause and the row stripe
    length_case(make_prog('{march(ORDER_EITHER, "w1"), pause(5000), march(ORDER_EITHER, "r1")},
                          4'b0100, 1'b0, 8'h04), "long pause, row stripe");

    // Verify passes: memory 1 repaired, memory 2 unrepairable
    clear_all_faults();
    inject(1, 1'b0, stuck(77, 12, 1'b1));
    inject(2, 1'b0, stuck(9, 4, 1'b0));
    length_case(march_c(8'h06, 4'b0110), "verify on memory 1");
    lb_mbist_report::check(model.verify[1] && !model.verify[2], now(), "expected one verify pass, on memory 1");
    clear_all_faults();

    // March C- on memory 0 row-fast, eight words a row
    length_case(march_c(8'h01, 4'b0001, 1'b1), "March C- row-fast on memory 0");
  endtask
endclass
