// JTAG register access while the POST of the reset release waits for its grant, short
// enough for the synthesized netlist, whose POST program is the long default one

  task automatic gls_jtag();
    logic [APB_ADDR_W-1:0] list[$];
    lb_mfg_regacc_t reply;
    watchdog_limit = 2_000_000;
    sb.check(CFG.post_enable, 0, "gls_jtag needs the build with POST");

    // POST requested at the release and never granted
    u_pmu.grant_enable = 1'b0;
    reset_block(5);
    sb.arm(CFG.post, SRC_POST);
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    reset_tap();
    check_idcode_selected("after trst_n");
    jtag_read_check(ADDR_ID);

    // Program registers: JTAG writes refused while the POST is pending, values unchanged
    lb_mfg_regs::mfg_program_addresses(list);
    foreach (list[i]) begin
      jtag_write(list[i], fresh_value(regs.value(list[i])));
      jtag_read_check(list[i]);
      apb_read_check(list[i]);
    end
    foreach (UNMAPPED[i]) jtag_read_check(UNMAPPED[i]);

    // A start from either side is refused
    jtag_start_attempt(reply);
    sb.check(reply.result == RESULT_REFUSED, edge_count,
             $sformatf("JTAG start with the POST pending: result %0d", reply.result));
    jtag_refused_expected = 1'b1;
    refused_known = 1'b1;
    apb_write(ADDR_CTRL, 32'(1 << CTRL_START));
    jtag_status_check(STATUS_BUSY_REFUSED);
    apb_read_check(ADDR_STATUS, 32'h0000_0101);
    $display("%0d: %0d program registers, %0d unmapped addresses", edge_count, list.size(),
             $size(UNMAPPED));
  endtask
