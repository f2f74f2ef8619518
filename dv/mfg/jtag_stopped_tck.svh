// REGACC updates with tck stopped low in Run-Test/Idle after the edge that leaves Update-DR

  localparam logic [APB_ADDR_W-1:0] STOPPED_TARGET = 12'h228;
  localparam logic [APB_ADDR_W-1:0] STOPPED_NEIGHBOUR = 12'h22C;
  localparam int unsigned STOPPED_ROUNDS = 3;

  // An access is served in the first clk cycle without an APB access phase from u + 4, u
  // being the cycle of the tck edge that raises the request. With the metastability model
  // on, the synchronizer can add one cycle.
  localparam int STOPPED_SERVICE = 4;

  // clk cycles that tck stays stopped, and the longer stop of the first write
  localparam int STOPPED_HOLD = 2000;
  localparam int STOPPED_FIRST_HOLD = 10000;

  typedef struct {
    int                    offset;
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [31:0]           rdata;
    bit                    ready;
    bit                    slverr;
  } stopped_apb_t;

  function automatic stopped_apb_t stopped_op(int offset, bit write, logic [APB_ADDR_W-1:0] addr,
                                              logic [31:0] wdata = '0);
    stopped_apb_t op;
    op.offset = offset;
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    op.rdata = '0;
    op.ready = 1'b0;
    op.slverr = 1'b0;
    return op;
  endfunction

  // clk cycle of the next edge that leaves Update-DR, that is the cycle begun by the last
  // rising edge of clk at or before it. Returns just after a rising edge of clk.
  task automatic stopped_update_cycle(output longint unsigned cycle);
    realtime edge_time;
    @(u_jtag.update_dr_left);
    edge_time = $realtime;
    @(posedge clk);
    cycle = $realtime == edge_time ? edge_count : edge_count - 1;
  endtask

  task automatic stopped_wait_cycle(longint unsigned cycle);
    sb.check(edge_count <= cycle, edge_count,
             $sformatf("testbench: cycle %0d already passed", cycle));
    while (edge_count < cycle) @(posedge clk);
  endtask

  // APB transfers with their access phases at the given clk cycles after base. Two access
  // phases two cycles apart are driven back to back, which the APB driver cannot do.
  task automatic stopped_apb(longint unsigned base, ref stopped_apb_t ops[$]);
    apb_req_t request;
    for (int i = 0; i < ops.size(); i++) begin
      if (i == 0 || ops[i].offset != ops[i-1].offset + 2) begin
        stopped_wait_cycle(base + longint'(ops[i].offset - 1));
        #(0.1ns);
      end
      request = '0;
      request.psel = 1'b1;
      request.pwrite = ops[i].write;
      request.paddr = ops[i].addr;
      request.pwdata = ops[i].write ? ops[i].wdata : '0;
      request.pstrb = ops[i].write ? 4'hF : 4'h0;
      apb_direct_req = request;
      apb_direct = 1'b1;
      @(posedge clk);
      #(0.1ns);
      request.penable = 1'b1;
      apb_direct_req = request;
      @(negedge clk);
      sb.check(edge_count == base + longint'(ops[i].offset), edge_count,
               $sformatf("testbench: access phase in cycle %0d, not u + %0d", edge_count,
                         ops[i].offset));
      ops[i].ready = apb_rsp.pready;
      ops[i].rdata = apb_rsp.prdata;
      ops[i].slverr = apb_rsp.pslverr;
      sb.check(ops[i].ready && !ops[i].slverr, edge_count,
               $sformatf("APB %s %h in u + %0d: pready %0b pslverr %0b",
                         ops[i].write ? "write" : "read", ops[i].addr, ops[i].offset,
                         ops[i].ready, ops[i].slverr));
      @(posedge clk);
      #(0.1ns);
      if (i + 1 == ops.size() || ops[i+1].offset != ops[i].offset + 2) begin
        apb_direct_req = '0;
        apb_direct = 1'b0;
      end
    end
  endtask

  function automatic int stopped_free_cycle(input stopped_apb_t ops[$], int from);
    int cycle;
    bit taken;
    cycle = from;
    do begin
      taken = 1'b0;
      foreach (ops[i]) if (ops[i].offset == cycle) taken = 1'b1;
      if (taken) cycle++;
    end while (taken);
    return cycle;
  endfunction

  // Service cycles allowed, as offsets from u
  function automatic void stopped_window(input stopped_apb_t ops[$], output int first,
                                         output int last);
    first = stopped_free_cycle(ops, STOPPED_SERVICE);
    last = $test$plusargs("lb_sync_random") ? stopped_free_cycle(ops, STOPPED_SERVICE + 1) : first;
  endfunction

  function automatic string stopped_window_text(int first, int last);
    return first == last ? $sformatf("u+%0d", first) : $sformatf("u+%0d or u+%0d", first, last);
  endfunction

  function automatic string stopped_ops_text(input stopped_apb_t ops[$]);
    string text;
    text = "";
    foreach (ops[i]) begin
      text = {text, $sformatf(" u+%0d %s %h %h", ops[i].offset, ops[i].write ? "wr" : "rd",
                              ops[i].addr, ops[i].write ? ops[i].wdata : ops[i].rdata)};
    end
    return text;
  endfunction

  // A register's value in a clk cycle, from the APB writes before it
  function automatic logic [31:0] stopped_value_in(input stopped_apb_t ops[$],
                                                   logic [APB_ADDR_W-1:0] addr,
                                                   logic [31:0] old, int cycle);
    logic [31:0] value;
    value = old;
    foreach (ops[i]) begin
      if (ops[i].write && ops[i].addr == addr && ops[i].offset < cycle) value = ops[i].wdata;
    end
    return value;
  endfunction

  // The APB reads of addr against a JTAG write served in the given cycle
  function automatic bit stopped_write_fits(input stopped_apb_t ops[$],
                                            logic [APB_ADDR_W-1:0] addr, logic [31:0] old,
                                            logic [31:0] value, int service);
    foreach (ops[i]) begin
      if (!ops[i].write && ops[i].addr == addr &&
          ops[i].rdata != (ops[i].offset > service ? value : old)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void stopped_check_write(string label, longint unsigned update,
                                              input stopped_apb_t ops[$],
                                              logic [APB_ADDR_W-1:0] addr, logic [31:0] old,
                                              logic [31:0] value);
    int first;
    int last;
    stopped_window(ops, first, last);
    sb.check(stopped_write_fits(ops, addr, old, value, first) ||
             stopped_write_fits(ops, addr, old, value, last), edge_count,
             $sformatf({"%s: JTAG write %h = %h, Update-DR left in cycle u = %0d, expected",
                        " served in %s (reads %h up to it, %h after), APB got:%s"}, label, addr,
                       value, update, stopped_window_text(first, last), old, value,
                       stopped_ops_text(ops)));
  endfunction

  // The outcome of the stopped access, captured once tck runs again
  task automatic stopped_capture(string label, bit write, logic [APB_ADDR_W-1:0] addr,
                                 output lb_mfg_regacc_t reply);
    u_jtag.idle(JTAG_IDLE);
    regacc_scan(regacc_request(1'b0, ADDR_ID, '0), reply);
    u_jtag.idle(JTAG_IDLE);
    sb.check(reply.result == RESULT_DONE && reply.write == write &&
             reply.addr == addr[APB_ADDR_W-1:2], edge_count,
             $sformatf("%s: captured result %0d for %s %h, expected result 0 for %s %h", label,
                       reply.result, reply.write ? "write" : "read", {reply.addr, 2'b00},
                       write ? "write" : "read", addr));
  endtask

  // tck restarts at a random phase against clk
  task automatic stopped_restart(longint unsigned stop_rises);
    wait_cycles($urandom_range(1, 8));
    #(real'($urandom_range(1, 165)) * 0.01ns);
    sb.check(u_jtag.rises == stop_rises, edge_count,
             $sformatf("testbench: %0d tck edges while stopped", u_jtag.rises - stop_rises));
    u_jtag.hold_low = 1'b0;
  endtask

  // One REGACC scan whose update takes effect at the edge into Run-Test/Idle, then tck held
  // low for hold clk cycles, with the APB transfers timed from that edge
  task automatic stopped_scan(lb_mfg_regacc_t request, ref stopped_apb_t ops[$], input int hold,
                              output longint unsigned update);
    lb_mfg_regacc_t ignored;
    longint unsigned stop_rises;
    if (ir_loaded != IR_REGACC) jtag_ir(IR_REGACC);
    fork
      begin
        regacc_scan(request, ignored);
        u_jtag.hold_low = 1'b1;
        stop_rises = u_jtag.rises;
      end
      begin
        stopped_update_cycle(update);
        stopped_apb(update, ops);
      end
    join
    stopped_wait_cycle(update + longint'(hold));
    stopped_restart(stop_rises);
  endtask

  // A write, read back over APB around its service cycle and once more while tck is
  // still stopped
  task automatic stopped_write(logic [31:0] value, int hold);
    stopped_apb_t ops[$];
    lb_mfg_regacc_t reply;
    longint unsigned update;
    logic [31:0] old;
    old = regs.value(STOPPED_TARGET);
    ops = '{
        stopped_op(3, 1'b0, STOPPED_TARGET),
        stopped_op(5, 1'b0, STOPPED_TARGET),
        stopped_op(7, 1'b0, STOPPED_TARGET),
        stopped_op(hold - 2, 1'b0, STOPPED_TARGET)
    };
    stopped_scan(regacc_request(1'b1, STOPPED_TARGET, value), ops, hold, update);
    stopped_check_write("stopped write", update, ops, STOPPED_TARGET, old, value);
    stopped_capture("stopped write", 1'b1, STOPPED_TARGET, reply);
    sb.check(reply.data == value, edge_count,
             $sformatf("stopped write: captured data %h, expected %h", reply.data, value));
    regs.store(STOPPED_TARGET, value);
    apb_read_check(STOPPED_TARGET);
  endtask

  // A read, with APB writes to the register just before, in and long after its service
  // window. It must return the value of its service cycle.
  task automatic stopped_read(bit in_window);
    stopped_apb_t ops[$];
    lb_mfg_regacc_t reply;
    longint unsigned update;
    logic [31:0] old;
    logic [31:0] values[3];
    logic [31:0] first_value;
    logic [31:0] last_value;
    int first;
    int last;
    string label;
    label = in_window ? "read against APB writes in its window" : "stopped read";
    old = regs.value(STOPPED_TARGET);
    values[0] = fresh_value(old);
    values[1] = fresh_value(values[0]);
    values[2] = fresh_value(values[1]);
    if (in_window) begin
      ops = '{
          stopped_op(4, 1'b1, STOPPED_TARGET, values[0]),
          stopped_op(6, 1'b1, STOPPED_TARGET, values[1]),
          stopped_op(STOPPED_HOLD - 2, 1'b1, STOPPED_TARGET, values[2])
      };
    end else begin
      ops = '{
          stopped_op(3, 1'b1, STOPPED_TARGET, values[0]),
          stopped_op(5, 1'b1, STOPPED_TARGET, values[1]),
          stopped_op(STOPPED_HOLD - 2, 1'b1, STOPPED_TARGET, values[2])
      };
    end
    stopped_scan(regacc_request(1'b0, STOPPED_TARGET, '0), ops, STOPPED_HOLD, update);
    regs.store(STOPPED_TARGET, values[2]);
    stopped_capture(label, 1'b0, STOPPED_TARGET, reply);
    stopped_window(ops, first, last);
    first_value = stopped_value_in(ops, STOPPED_TARGET, old, first);
    last_value  = stopped_value_in(ops, STOPPED_TARGET, old, last);
    sb.check(reply.data == first_value || reply.data == last_value, edge_count,
             $sformatf({"%s: JTAG read %h, Update-DR left in cycle u = %0d, expected served in",
                        " %s (data %h or %h), got %h, APB:%s"}, label, STOPPED_TARGET, update,
                       stopped_window_text(first, last), first_value, last_value, reply.data,
                       stopped_ops_text(ops)));
    apb_read_check(STOPPED_TARGET);
  endtask

  // APB access phases in the service window: the write waits for the first cycle without
  // one. A setup phase alone does not hold it back.
  task automatic stopped_write_in_window(bit setup_only);
    stopped_apb_t ops[$];
    lb_mfg_regacc_t reply;
    longint unsigned update;
    logic [31:0] old;
    logic [31:0] value;
    string label;
    label = setup_only ? "write with an APB setup phase in u+4" : "write against APB reads";
    old = regs.value(STOPPED_TARGET);
    value = fresh_value(old);
    if (setup_only) begin
      ops = '{stopped_op(5, 1'b0, STOPPED_TARGET), stopped_op(7, 1'b0, STOPPED_TARGET)};
    end else begin
      ops = '{
          stopped_op(2, 1'b0, STOPPED_TARGET),
          stopped_op(4, 1'b0, STOPPED_TARGET),
          stopped_op(6, 1'b0, STOPPED_TARGET),
          stopped_op(8, 1'b0, STOPPED_NEIGHBOUR),
          stopped_op(10, 1'b0, STOPPED_TARGET)
      };
    end
    stopped_scan(regacc_request(1'b1, STOPPED_TARGET, value), ops, STOPPED_HOLD, update);
    stopped_check_write(label, update, ops, STOPPED_TARGET, old, value);
    stopped_capture(label, 1'b1, STOPPED_TARGET, reply);
    regs.store(STOPPED_TARGET, value);
    apb_read_check(STOPPED_TARGET);
    apb_read_check(STOPPED_NEIGHBOUR);
  endtask

  // Two writes with the fewest tck edges between their updates for which the second is
  // not in flight behind the first: three tck cycles in Run-Test/Idle after the first, so
  // the next capture holds its result. The second scan either shifts a new write in, or
  // goes from Capture-DR straight to Exit1-DR and so repeats the write it captured, with
  // an APB write in between to show that it is done again. tck is stopped after the
  // second update only.
  task automatic stopped_back_to_back(bit short_path);
    stopped_apb_t first_ops[$];
    stopped_apb_t second_ops[$];
    lb_mfg_regacc_t captured;
    lb_mfg_regacc_t reply;
    longint unsigned first_update;
    longint unsigned second_update;
    longint unsigned stop_rises;
    logic [31:0] old;
    logic [31:0] first_value;
    logic [31:0] apb_value;
    logic [31:0] second_value;
    string label;
    label = short_path ? "back-to-back repeat" : "back-to-back scans";
    old = regs.value(STOPPED_TARGET);
    first_value = fresh_value(old);
    apb_value = fresh_value(first_value);
    second_value = short_path ? first_value : fresh_value(first_value);
    first_ops = '{
        stopped_op(3, 1'b0, STOPPED_TARGET),
        stopped_op(5, 1'b0, STOPPED_TARGET),
        stopped_op(7, 1'b0, STOPPED_TARGET),
        stopped_op(60, 1'b1, STOPPED_TARGET, apb_value)
    };
    second_ops = '{
        stopped_op(3, 1'b0, STOPPED_TARGET),
        stopped_op(5, 1'b0, STOPPED_TARGET),
        stopped_op(7, 1'b0, STOPPED_TARGET),
        stopped_op(STOPPED_HOLD - 2, 1'b0, STOPPED_TARGET)
    };
    if (ir_loaded != IR_REGACC) jtag_ir(IR_REGACC);
    fork
      begin
        regacc_scan(regacc_request(1'b1, STOPPED_TARGET, first_value), captured);
        u_jtag.idle(3);
        if (short_path) begin
          u_jtag.dr_capture_update();
        end else begin
          regacc_scan(regacc_request(1'b1, STOPPED_TARGET, second_value), captured);
          sb.check(captured.result == RESULT_DONE && captured.write &&
                   captured.addr == STOPPED_TARGET[APB_ADDR_W-1:2] && captured.data == first_value,
                   edge_count,
                   $sformatf("%s: capture after three idle cycles gave result %0d data %h", label,
                             captured.result, captured.data));
        end
        u_jtag.hold_low = 1'b1;
        stop_rises = u_jtag.rises;
      end
      begin
        stopped_update_cycle(first_update);
        stopped_apb(first_update, first_ops);
        stopped_update_cycle(second_update);
        stopped_apb(second_update, second_ops);
      end
    join
    stopped_check_write({label, ", first update"}, first_update, first_ops, STOPPED_TARGET, old,
                        first_value);
    stopped_check_write({label, ", second update"}, second_update, second_ops, STOPPED_TARGET,
                        apb_value, second_value);
    $display("%0d: %s, updates %0d cycles apart", edge_count, label,
             second_update - first_update);
    stopped_wait_cycle(second_update + STOPPED_HOLD);
    stopped_restart(stop_rises);
    stopped_capture(label, 1'b1, STOPPED_TARGET, reply);
    sb.check(reply.data == second_value, edge_count,
             $sformatf("%s: captured data %h, expected %h", label, reply.data, second_value));
    regs.store(STOPPED_TARGET, second_value);
    apb_read_check(STOPPED_TARGET);
  endtask

  // A JTAG start: BUSY and SOURCE read over APB from the cycle after the service cycle
  task automatic stopped_start();
    stopped_apb_t ops[$];
    lb_mfg_regacc_t reply;
    longint unsigned update;
    logic [31:0] ctrl;
    int first;
    int last;
    bit fits[2];
    ctrl = regs.value(ADDR_CTRL);
    ctrl[CTRL_START] = 1'b1;
    ops = '{
        stopped_op(3, 1'b0, ADDR_STATUS),
        stopped_op(5, 1'b0, ADDR_STATUS),
        stopped_op(7, 1'b0, ADDR_STATUS),
        stopped_op(40, 1'b0, ADDR_STATUS)
    };
    expect_run(regs.prog, SRC_JTAG, null);
    stopped_scan(regacc_request(1'b1, ADDR_CTRL, ctrl), ops, STOPPED_HOLD, update);
    stopped_window(ops, first, last);
    for (int n = 0; n < 2; n++) begin
      fits[n] = 1'b1;
      foreach (ops[i]) begin
        if (ops[i].offset > (n == 0 ? first : last)) begin
          if (!ops[i].rdata[0] || ops[i].rdata[10:9] != SRC_JTAG) fits[n] = 1'b0;
        end else if (ops[i].rdata[0]) begin
          fits[n] = 1'b0;
        end
      end
    end
    sb.check(fits[0] || fits[1], edge_count,
             $sformatf({"JTAG start, Update-DR left in cycle u = %0d, expected accepted in",
                        " %s (BUSY and SOURCE JTAG after it), STATUS got:%s"}, update,
                       stopped_window_text(first, last), stopped_ops_text(ops)));
    stopped_capture("stopped start", 1'b1, ADDR_CTRL, reply);
    jtag_refused_expected = 1'b0;
    refused_known = 1'b1;
    run_accepted();
    wait_run();
    apb_read_check(ADDR_STATUS);
  endtask

  task automatic jtag_stopped_tck();
    watchdog_limit = 3_000_000;
    sb.check(CFG.post_enable, 0, "jtag_stopped_tck needs the build with POST");

    // POST first
    reset_block(5);
    sb.arm(CFG.post, SRC_POST);
    window_pulses = int'(CFG.post.core_pulses) + int'(CFG.post.half_pulses) + 2;
    reset_tap();
    wait_run();
    apb_read_check(ADDR_STATUS);
    jtag_ir(IR_REGACC);

    for (int unsigned round = 0; round < STOPPED_ROUNDS; round++) begin
      if (round == 0) stopped_write(32'h1234_5678, STOPPED_FIRST_HOLD);
      else stopped_write(fresh_value(regs.value(STOPPED_TARGET)), STOPPED_HOLD);
      stopped_read(1'b0);
      stopped_write_in_window(1'b0);
      stopped_write_in_window(1'b1);
      stopped_read(1'b1);
      stopped_back_to_back(1'b0);
      stopped_back_to_back(1'b1);
      stopped_start();
      $display("%0d: round %0d done", edge_count, round);
    end
    jtag_status_check(8'h7F);
  endtask

