// A response with no request awaiting it: dropped, PROTOCOL_ERROR, no containment
class lb_ls_protocol_error extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    logic slverr;
    watchdog_limit = 20_000;
    system.latency_min = 1;
    system.latency_max = 4;
    power_on(3);
    wait_cycles(200);
    drain();

    // With nothing outstanding, idle cores
    prog.halt = 1'b1;
    wait_cycles(10);
    system.spurious[now()+3] = 1'b1;
    wait_cycles(10);
    read_expect(ADDR_STATUS, 32'h0000_0208, 32'h0000_0F0F,
                "STATUS after a response with none awaited");
    apb_write(ADDR_STATUS, 32'h0000_0008, slverr);
    read_expect(ADDR_STATUS, 32'h0000_0200, 32'h0000_0F0F, "STATUS after clearing PROTOCOL_ERROR");

    // Traffic after it goes on as before
    prog.halt = 1'b0;
    wait_cycles(300);
    drain();
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
