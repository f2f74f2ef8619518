// Register map: unlisted addresses, strobes, read-only writes, unlisted bits, and the start pin
// held through a reset

class lb_mbist_register_map extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task refused_access(logic write, logic [APB_ADDR_W-1:0] addr, logic [3:0] strb, string label);
    logic [31:0] data;
    logic slverr;
    transfer(write, addr, 32'hFFFF_FFFF, strb, 0, data, slverr);
    lb_mbist_report::check(slverr, access_cycle, $sformatf("%s: no PSLVERR", label));
  endtask

  task body();
    logic [31:0] data;
    longint unsigned start_cycle;
    lb_mbist_prog_t prog;
    watchdog_limit = 50_000;
    power_on(5);

    // Addresses not listed and partial strobes are refused
    refused_access(1'b0, 12'h018, 4'h0, "read of 0x018");
    refused_access(1'b1, 12'h01C, 4'hF, "write of 0x01C");
    refused_access(1'b0, 12'h09C, 4'h0, "read of 0x09C");
    refused_access(1'b1, 12'h0B8, 4'hF, "write of 0x0B8");
    refused_access(1'b0, 12'h100, 4'h0, "read of 0x100");
    refused_access(1'b1, ADDR_PROG, 4'h7, "PROG write with three strobes");
    refused_access(1'b1, ADDR_ELEMENT, 4'h1, "ELEMENT write with one strobe");
    refused_access(1'b1, ADDR_CTRL, 4'hE, "CTRL write without strobe 0");
    apb_check(ADDR_PROG, prog_register(default_prog(cfg)), "PROG after refused writes");
    apb_check(ADDR_ELEMENT, default_prog(cfg).element[0], "ELEMENT[0] after refused writes");
    apb_check(ADDR_STATUS, 32'h0, "STATUS after a refused START");

    // Writes to read-only registers are ignored without error
    apb_write(ADDR_RESULT, 32'hFFFF_FFFF);
    apb_write(ADDR_SPARE_FAIL, 32'hFFFF_FFFF);
    apb_write(ADDR_FAIL_MAP, 32'hFFFF_FFFF);
    apb_write(ADDR_CONFIG, 32'h0);
    apb_write(ADDR_LOG_COUNT, 32'hFFFF_FFFF);
    apb_write(ADDR_LOG_TAG, 32'hFFFF_FFFF);
    apb_check(ADDR_RESULT, 32'h0, "RESULT");
    apb_check(ADDR_SPARE_FAIL, 32'h0, "SPARE_FAIL");
    apb_check(ADDR_FAIL_MAP, 32'h0, "FAIL_MAP");
    apb_check(ADDR_CONFIG, {17'b0, 7'(width(cfg)), 3'b0, cfg.post_enable, 4'(num_mems)}, "CONFIG");
    apb_check(ADDR_LOG_COUNT, 32'h0, "LOG_COUNT");

    // Unlisted bits read as zero
    apb_write(ADDR_PROG, 32'hFFFF_FFFF);
    apb_check(ADDR_PROG, 32'h00FF_1F1F, "PROG with every bit written");
    apb_write(ADDR_ELEMENT + 12'h03C, 32'hFFFF_FFFF);
    apb_check(ADDR_ELEMENT + 12'h03C, 32'h80FF_FFFF, "ELEMENT[15] with every bit written");
    apb_write(ADDR_LOG_SEL, 32'hFFFF_FFFF);
    apb_check(ADDR_LOG_SEL, 32'h0000_0007, "LOG_SEL");
    apb_write(ADDR_REC_SEL, 32'hFFFF_FFFF);
    apb_check(ADDR_REC_SEL, 32'h0000_0007, "REC_SEL");
    apb_write(ADDR_CTRL, 32'hFFFF_FFFC);
    apb_check(ADDR_CTRL, 32'h0000_0100, "CTRL with IRQ_EN written");
    apb_write(ADDR_CTRL, 32'h0000_0000);
    apb_write(ADDR_STATUS, 32'hFFFF_FFFF);
    apb_check(ADDR_STATUS, 32'h0, "STATUS after every bit written");
    apb_write(ADDR_REC_SEL, 32'h0);
    prog = default_prog(cfg);
    prog.element[15] = 32'h80FF_FFFF;
    prog_now = prog;
    prog_now.elements = 5'h1F;
    prog_now.backgrounds = 4'hF;
    prog_now.row_fast = 1'b1;
    prog_now.memories = 8'hFF;

    // An abort while idle does nothing
    apb_write(ADDR_CTRL, 32'h0000_0002);
    wait_cycles(10);
    apb_check(ADDR_STATUS, 32'h0, "STATUS after an abort while idle");

    // A start pin held high through a controller reset starts nothing at the release
    write_program(march_c(8'h04));
    fork
      reset_controller(5);
      begin
        wait_cycles(3);
        #1;
        vif.start = 1'b1;
      end
    join
    wait_cycles(20);
    apb_check(ADDR_STATUS, 32'h0, "STATUS after the pin was held through the reset");
    after_edge();
    vif.start = 1'b0;
    wait_cycles(2);
    start_pin(start_cycle);
    wait_run_end();
    check_outcome();
  endtask
endclass
