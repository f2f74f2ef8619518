// Design review LS5: interrupts and responses given in random cycles reach the main core
// one cycle later and the checker N cycles after that
class lb_ls_ls5_input_timing extends lb_ls_env;

  function new(virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  task body();
    rsp_t given[longint unsigned];
    longint unsigned x;
    int unsigned responses;
    int unsigned interrupts;
    watchdog_limit = 20_000;
    power_on(3);
    system.irq_pct = 20;
    system.ready_pct = 70;
    system.latency_min = 1;
    system.latency_max = 9;

    responses = 0;
    interrupts = 0;
    repeat (2000) begin
      @(negedge vif.clk);
      x = now();
      given[x] = vif.sys_rsp;
      if (given.exists(x - 1)) begin
        lb_ls_report::check(
            vif.main_rsp.irq == given[x-1].irq && vif.main_rsp.rdata == given[x-1].rdata &&
                            vif.main_rsp.error == given[x-1].error && vif.main_rsp.rvalid == given[x-1].rvalid,
            x, $sformatf(
            "main_rsp %h, the system gave %h one cycle earlier", vif.main_rsp, given[x-1]));
        if (given[x-1].rvalid) responses++;
        if (given[x-1].irq != '0) interrupts++;
      end
      if (given.exists(x - delay - 1)) begin
        lb_ls_report::check(
            vif.chk_rsp.irq == given[x-delay-1].irq && vif.chk_rsp.rdata == given[x-delay-1].rdata &&
                            vif.chk_rsp.error == given[x-delay-1].error &&
                            vif.chk_rsp.rvalid == given[x-delay-1].rvalid,
            x, $sformatf(
            "chk_rsp %h, the system gave %h %0d cycles earlier",
            vif.chk_rsp,
            given[x-delay-1],
            delay + 1
            ));
        given.delete(x - delay - 1);
      end
    end
    lb_ls_report::check(responses > 500 && interrupts > 100, now(), $sformatf(
                        "%0d responses and %0d interrupt cycles seen", responses, interrupts));
    system.irq_pct = 0;
    drain();
    lb_ls_report::check(first_error == NEVER, now(), "the error pair showed an error");
  endtask

endclass
