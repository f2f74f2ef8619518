// POST of the reset program on a fault-free memory set
class lb_mbist_post_default extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    logic [31:0] data;
    lb_mbist_prog_t prog;
    longint unsigned operations;
    watchdog_limit = 40_000;
    lb_mbist_report::check(cfg.post_enable, 0, "post_default runs on the POST build");
    prog = default_prog(cfg);

    // Wrappers as the specification's Ports section names them
    for (int m = 0; m < num_mems; m++) begin
      lb_mbist_report::check(present(m, 1'b0) && ram(m, 1'b0).words == words(cfg.mem[m]) &&
                             ram(m, 1'b0).width == columns(cfg.mem[m]), 0,
                             $sformatf("memory %0d: no macro wrapper of %0d x %0d", m, words(cfg.mem[m]),
                                       columns(cfg.mem[m])));
      if (cfg.mem[m].spare_rows > 0) begin
        lb_mbist_report::check(present(m, 1'b1) && ram(m, 1'b1).words == spare_words(cfg.mem[m]) &&
                               ram(m, 1'b1).width == columns(cfg.mem[m]), 0,
                               $sformatf("memory %0d: no spare-row wrapper of %0d x %0d", m,
                                         spare_words(cfg.mem[m]), columns(cfg.mem[m])));
      end
    end

    // Requests are offered all through the POST, and none may be taken
    for (int m = 0; m < num_mems; m++) begin
      address_pool(m, 24);
      traffic_rate[m] = 50;
    end

    // Served from the reset values in the first cycle after the release, the POST's start cycle
    fork
      power_on(5);
      apb_read(ADDR_CONFIG, data, 5 + 2);
    join
    lb_mbist_report::check(access_cycle == release_cycle, access_cycle,
                           "CONFIG read was not in the first cycle after the release");
    lb_mbist_report::check(data == {17'b0, 7'(width(cfg)), 3'b0, 1'b1, 4'(num_mems)}, access_cycle,
                           $sformatf("CONFIG reads %h", data));
    apb_check(ADDR_PROG, 32'h0007_0106, "PROG");
    apb_check(ADDR_ELEMENT + 12'h00, 32'h0000_0026, "ELEMENT[0]");
    apb_check(ADDR_ELEMENT + 12'h04, 32'h0000_0188, "ELEMENT[1]");
    apb_check(ADDR_ELEMENT + 12'h08, 32'h0000_00C8, "ELEMENT[2]");
    apb_check(ADDR_ELEMENT + 12'h0C, 32'h0000_0189, "ELEMENT[3]");
    apb_check(ADDR_ELEMENT + 12'h10, 32'h0000_00C9, "ELEMENT[4]");
    apb_check(ADDR_ELEMENT + 12'h14, 32'h0000_0006, "ELEMENT[5]");
    for (int e = 6; e < MAX_ELEMENTS; e++) apb_check(ADDR_ELEMENT + 12'(4 * e), 0, $sformatf("ELEMENT[%0d]", e));
    apb_check(ADDR_STATUS, 32'h0000_0001, "STATUS during POST");

    wait_run_end();
    for (int m = 0; m < num_mems; m++) traffic_rate[m] = 0;
    show_run("POST");

    // Exact length, by the model's schedule and by the formula
    lb_mbist_report::check(model.length() == 23_994, now(),
                           $sformatf("POST model length %0d, expected 23994", model.length()));
    lb_mbist_report::check(run_length(cfg, prog, '0) == 23_994, now(), "formula does not give 23994");
    lb_mbist_report::check(model.start == release_cycle, now(), "POST did not start at the release");
    operations = 0;
    for (int m = 0; m < num_mems; m++) operations += model.ops[m].size();
    lb_mbist_report::check(operations == 23_920 && stream.matched == operations, now(),
                           $sformatf("%0d operations predicted, %0d seen at the pins", operations,
                                     stream.matched));
    check_outcome();
    apb_check(ADDR_RESULT, 32'h0000_0015, "RESULT");

    // DONE is set and irq waits for IRQ_EN
    apb_check(ADDR_CTRL, 32'h0, "CTRL");
    apb_write(ADDR_CTRL, 32'h0000_0100);
    apb_check(ADDR_CTRL, 32'h0000_0100, "CTRL with IRQ_EN");
    lb_mbist_report::check(vif.irq, now(), "irq low with DONE and IRQ_EN set");
    apb_write(ADDR_STATUS, 32'h0000_0002);
    apb_check(ADDR_STATUS, 32'h0000_0004, "STATUS after DONE is cleared");
    lb_mbist_report::check(!vif.irq, now(), "irq high after DONE was cleared");
    apb_check(ADDR_PROG, 32'h0007_0106, "PROG after POST");

    // Functional traffic after the release, with empty records
    traffic(3000);
    for (int m = 0; m < num_mems; m++) begin
      $display("memory %0d: %0d writes, %0d reads answered", m, fn.writes[m], fn.answered[m]);
      lb_mbist_report::check(fn.answered[m] > 100, now(), $sformatf("memory %0d served too few reads", m));
    end
  endtask
endclass
