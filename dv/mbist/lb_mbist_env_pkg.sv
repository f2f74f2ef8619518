// Test environment: expected port state, run tracking, bus steps and register checks
package lb_mbist_env_pkg;
  import lb_mbist_pkg::*;
  import lb_mbist_fault_pkg::*;
  import lb_mbist_model_pkg::*;
  import lb_mbist_tb_pkg::*;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  class lb_mbist_env;
    virtual lb_mbist_tb_if  vif;
    lb_mbist_cfg_t          cfg;
    int unsigned            num_mems;
    lb_mbist_fn_scoreboard  fn;
    lb_mbist_stream_checker stream;
    lb_mbist_run_model      model;

    // Expected port state. own, free and the hold are the test bus bits as each collar sees
    // them at the end of a cycle. Free is low from free_low_from to free_low_until and while
    // the hold is high, and the histories hold cycles n to n - 3 in bits 0 to 3.
    bit                     tracking;
    longint unsigned        run_start;
    longint unsigned        own_from[MAX_MEMS];
    longint unsigned        own_until[MAX_MEMS];
    longint unsigned        free_low_from[MAX_MEMS];
    longint unsigned        free_low_until[MAX_MEMS];
    bit                     post_hold;
    longint unsigned        post_hold_from;
    longint unsigned        post_hold_until;
    logic [MAX_MEMS-1:0]    fn_rst_seen;
    logic [3:0]             free_history[MAX_MEMS];
    logic [3:0]             collar_up_history[MAX_MEMS];
    bit                     done_expected;
    bit                     irq_en_expected;
    bit                     pin_refused_expected;
    lb_mbist_err_e          err_expected;
    longint unsigned        watchdog_limit;

    // Functional traffic, driven by the testbench top
    int unsigned            traffic_rate[MAX_MEMS];
    int unsigned            traffic_writes[MAX_MEMS];
    int unsigned            traffic_pool[MAX_MEMS][$];

    // Program registers as written, and run bookkeeping
    lb_mbist_prog_t         prog_now;
    longint unsigned        release_cycle;
    int unsigned            track_epoch;
    lb_mbist_rec_t          record_before[MAX_MEMS];
    bit                     undefined_before[MAX_MEMS];
    longint unsigned        access_cycle;
    bit                     bus_taken;
    bit                     trace_apb;

    // Records that a controller reset met as they loaded: each bit old, written or zero
    bit                     record_undefined[MAX_MEMS];
    lb_mbist_rec_t          record_old[MAX_MEMS];
    lb_mbist_rec_t          record_new[MAX_MEMS];

    // Each test overrides body
    virtual task body();
    endtask

    function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
      this.vif = vif;
      this.cfg = cfg;
      num_mems = int'(cfg.num_mems);
      fn = new(cfg);
      stream = new(fn);
      model = new(cfg);
      tracking = 1'b0;
      post_hold = 1'b0;
      fn_rst_seen = '0;
      done_expected = 1'b0;
      irq_en_expected = 1'b0;
      pin_refused_expected = 1'b0;
      err_expected = ERR_NONE;
      watchdog_limit = 2_000_000;
      track_epoch = 0;
      bus_taken = 1'b0;
      trace_apb = $test$plusargs("trace_apb");
      prog_now = default_prog(cfg);
      for (int m = 0; m < MAX_MEMS; m++) begin
        own_from[m] = NEVER;
        own_until[m] = NEVER;
        free_low_from[m] = NEVER;
        free_low_until[m] = NEVER;
        free_history[m] = '1;
        collar_up_history[m] = '0;
        record_undefined[m] = 1'b0;
        traffic_rate[m] = 0;
        traffic_writes[m] = 50;
      end
    endfunction

    function longint unsigned now();
      return vif.edge_count;
    endfunction

    // Checks of one cycle, called at its falling edge
    function void monitor();
      longint unsigned cycle_number;
      bit hold;
      cycle_number = vif.edge_count;
      hold = post_hold && cycle_number >= post_hold_from && cycle_number <= post_hold_until;
      for (int m = 0; m < int'(num_mems); m++) begin
        free_history[m] = {free_history[m][2:0], !hold && !(cycle_number >= free_low_from[m] &&
                                                              cycle_number <= free_low_until[m])};
        collar_up_history[m] = {collar_up_history[m][2:0], vif.fn_rst_n[m]};
        if (!vif.fn_rst_n[m] && fn_rst_seen[m]) fn.collar_reset(m, cycle_number);
        if (vif.fn_req[m].valid && vif.fn_rsp[m].ready) fn.accept(m, cycle_number, vif.fn_req[m]);
        fn.respond(m, cycle_number, vif.fn_rsp[m]);
        check_ready(m, cycle_number);
      end
      fn_rst_seen = vif.fn_rst_n;
      stream.check(cycle_number);
      check_busy(cycle_number);
      lb_mbist_report::check(vif.irq == (done_expected && irq_en_expected), cycle_number,
                             $sformatf("irq %0d, expected %0d", vif.irq, done_expected && irq_en_expected));
    endfunction

    // ready is high in cycle n when the collar was out of reset in cycles n - 3 to n and
    // free was high in cycle n - 3
    function void check_ready(int m, longint unsigned cycle_number);
      bit expected;
      expected = &collar_up_history[m] && free_history[m][3];
      lb_mbist_report::check(vif.fn_rsp[m].ready == expected, cycle_number,
                             $sformatf("memory %0d: ready %0d, expected %0d", m, vif.fn_rsp[m].ready, expected));
    endfunction

    function void check_busy(longint unsigned cycle_number);
      bit expected;
      expected = tracking && cycle_number > run_start && !(model.ended && cycle_number >= model.finish);
      lb_mbist_report::check(vif.busy == expected, cycle_number,
                             $sformatf("busy %0d, expected %0d", vif.busy, expected));
    endfunction

    // Cycle alignment. Drivers change their outputs a little after a rising edge.
    task at_posedge(longint unsigned cycle_number);
      while (vif.edge_count < cycle_number) @(posedge vif.clk);
    endtask

    task at_negedge(longint unsigned cycle_number);
      while (vif.edge_count < cycle_number || (vif.edge_count == cycle_number && vif.clk)) begin
        @(negedge vif.clk);
      end
    endtask

    task wait_cycles(longint unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task after_edge();
      @(posedge vif.clk);
      #1;
    endtask

    // APB4 transfer with its access phase in the cycle after the call, or in cycle at. The
    // response is sampled at the falling edge of the access cycle, because PREADY is
    // always high.
    task transfer(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                  logic [3:0] strb, longint unsigned at, output logic [31:0] rdata,
                  output logic slverr);
      while (bus_taken) @(posedge vif.clk);
      bus_taken = 1'b1;
      after_edge();
      while (at != 0 && vif.edge_count + 1 < at) after_edge();
      vif.apb_req.psel = 1'b1;
      vif.apb_req.penable = 1'b0;
      vif.apb_req.pwrite = write;
      vif.apb_req.pprot = 3'($urandom_range(0, 7));
      vif.apb_req.paddr = addr;
      vif.apb_req.pwdata = write ? wdata : 32'($urandom());
      vif.apb_req.pstrb = write ? strb : 4'b0000;
      after_edge();
      vif.apb_req.penable = 1'b1;
      @(negedge vif.clk);
      access_cycle = vif.edge_count;
      rdata = vif.apb_rsp.prdata;
      slverr = vif.apb_rsp.pslverr;
      lb_mbist_report::check(vif.apb_rsp.pready, access_cycle,
                             $sformatf("PREADY low in the access phase at %h", addr));
      if (trace_apb) begin
        $display("cycle %0d: APB %s %h %h%s", access_cycle, write ? "write" : "read", addr,
                 write ? wdata : rdata, slverr ? " PSLVERR" : "");
      end
      after_edge();
      vif.apb_req.psel = 1'b0;
      vif.apb_req.penable = 1'b0;
      bus_taken = 1'b0;
    endtask

    task apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit refused = 1'b0,
                   longint unsigned at = 0);
      logic [31:0] rdata;
      logic slverr;
      transfer(1'b1, addr, data, 4'hF, at, rdata, slverr);
      lb_mbist_report::check(slverr == refused, access_cycle,
                             $sformatf("write of %h to %h: PSLVERR %0d, expected %0d", data, addr,
                                       slverr, refused));
      if (slverr) return;
      if (addr == ADDR_CTRL) irq_en_expected = data[8];
      if (addr == ADDR_STATUS && data[1]) done_expected = 1'b0;
      if (addr == ADDR_STATUS && data[5]) pin_refused_expected = 1'b0;
    endtask

    task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                  input longint unsigned at = 0);
      logic slverr;
      transfer(1'b0, addr, '0, 4'h0, at, data, slverr);
      lb_mbist_report::check(!slverr, access_cycle, $sformatf("read of %h: PSLVERR", addr));
    endtask

    task apb_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string name,
                   logic [31:0] mask = '1);
      logic [31:0] data;
      apb_read(addr, data);
      lb_mbist_report::check((data & mask) == (expected & mask), access_cycle,
                             $sformatf("%s reads %h, expected %h", name, data & mask, expected & mask));
    endtask

    // Programs
    function lb_mbist_prog_t make_prog(logic [31:0] table_words[$], logic [3:0] backgrounds = 4'b0001,
                                       bit row_fast = 1'b0, logic [7:0] memories = 8'h07);
      lb_mbist_prog_t prog;
      prog = '0;
      prog.elements = ELEMENT_COUNT_W'(table_words.size());
      prog.backgrounds = backgrounds;
      prog.row_fast = row_fast;
      prog.memories = memories;
      foreach (table_words[e]) prog.element[e] = table_words[e];
      return prog;
    endfunction

    function lb_mbist_prog_t march_c(logic [7:0] memories = 8'h07, logic [3:0] backgrounds = 4'b0001,
                                     bit row_fast = 1'b0);
      lb_mbist_prog_t prog;
      prog = default_prog(cfg);
      prog.memories = memories;
      prog.backgrounds = backgrounds;
      prog.row_fast = row_fast;
      return prog;
    endfunction

    function lb_mbist_prog_t mats_plus(logic [7:0] memories);
      return make_prog('{march(ORDER_EITHER, "w0"), march(ORDER_UP, "r0w1"), march(ORDER_DOWN, "r1w0")},
                       4'b0001, 1'b0, memories);
    endfunction

    function lb_mbist_prog_t march_x(logic [7:0] memories);
      return make_prog('{march(ORDER_EITHER, "w0"), march(ORDER_UP, "r0w1"), march(ORDER_DOWN, "r1w0"),
                         march(ORDER_EITHER, "r0")}, 4'b0001, 1'b0, memories);
    endfunction

    function lb_mbist_prog_t march_ss(logic [7:0] memories);
      return make_prog('{march(ORDER_EITHER, "w0"), march(ORDER_UP, "r0r0w0r0w1"),
                         march(ORDER_UP, "r1r1w1r1w0"), march(ORDER_DOWN, "r0r0w0r0w1"),
                         march(ORDER_DOWN, "r1r1w1r1w0"), march(ORDER_EITHER, "r0")}, 4'b0001, 1'b0,
                       memories);
    endfunction

    // Writes and reads of the solid background only, which find no fault that needs a 1
    function lb_mbist_prog_t zero_one(logic [7:0] memories);
      return make_prog('{march(ORDER_EITHER, "w0"), march(ORDER_EITHER, "r0")}, 4'b0001, 1'b0,
                       memories);
    endfunction

    function lb_mbist_prog_t retention(logic [7:0] memories, int unsigned pause_cycles);
      return make_prog('{march(ORDER_EITHER, "w0"), pause(pause_cycles), march(ORDER_EITHER, "r0w1"),
                         pause(pause_cycles), march(ORDER_EITHER, "r1")}, 4'b0001, 1'b0, memories);
    endfunction

    task write_program(lb_mbist_prog_t prog);
      apb_write(ADDR_PROG, prog_register(prog));
      for (int e = 0; e < MAX_ELEMENTS; e++) begin
        if (e < int'(prog.elements) || prog.element[e] != prog_now.element[e]) begin
          apb_write(ADDR_ELEMENT + APB_ADDR_W'(4 * e), prog.element[e]);
        end
      end
      prog_now = prog;
    endtask

    // Resets. The block starts unreset. A reset is asserted a little after a rising edge and
    // released a little after another, so cycle c is the first cycle after a release at edge c.
    task power_on(int unsigned cycles);
      #1;
      vif.rst_n = 1'b0;
      vif.fn_rst_n = '0;
      if (cfg.post_enable) begin
        post_hold = 1'b1;
        post_hold_from = 0;
        post_hold_until = NEVER;
      end
      foreach (rams[k]) rams[k].fill_random();
      wait_cycles(cycles);
      #1;
      vif.fn_rst_n = '1;
      wait_cycles(2);
      #1;
      release_controller();
    endtask

    task release_controller();
      vif.rst_n = 1'b1;
      release_cycle = vif.edge_count;
      prog_now = default_prog(cfg);
      irq_en_expected = 1'b0;
      done_expected = 1'b0;
      pin_refused_expected = 1'b0;
      err_expected = ERR_NONE;
      if (cfg.post_enable) begin_tracking(release_cycle, prog_now, 0);
    endtask

    // Controller reset alone, asserted in cycle c. The run ends at once, and every test bus
    // bit has its reset value at the end of cycle c, so a free bit that was to fall in c or
    // later never falls. A memory is under test from cycle t + 2 of its TAKE slot t. A
    // record write on the bus in cycle c leaves that record undefined, an earlier one was
    // never sent. An operation already at the pins in cycle c still reaches the RAM, because
    // the collar is not reset.
    task reset_controller(int unsigned cycles, longint unsigned at = 0);
      longint unsigned asserted;
      if (at > 0) at_posedge(at);
      else @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b0;
      asserted = vif.edge_count;
      track_epoch++;
      for (int m = 0; m < int'(num_mems); m++) begin
        if (tracking && own_from[m] != NEVER) note_take_reset(asserted - own_from[m] + 1);
        if (own_from[m] != NEVER && own_from[m] + 1 <= asserted && own_until[m] >= asserted) fn.forget(m);
        if (own_from[m] != NEVER && own_from[m] >= asserted) own_from[m] = NEVER;
        else if (own_until[m] >= asserted) own_until[m] = asserted - 1;
        if (free_low_from[m] != NEVER && free_low_from[m] >= asserted) free_low_from[m] = NEVER;
        else if (free_low_until[m] >= asserted) free_low_until[m] = asserted - 1;
        if (tracking && model.record_written[m]) begin
          if (model.record_slot[m] >= asserted) begin
            fn.set_record(m, record_before[m], 0);
            record_undefined[m] = undefined_before[m];
          end else if (model.record_slot[m] + 1 == asserted) begin
            mark_record_undefined(m, undefined_before[m] ? record_old[m] | record_before[m] : record_before[m],
                                  model.record[m]);
            note(NOTE_RST_ANALYSIS_RECORD);
          end
        end
        stream.clear_from(m, asserted + 1);
      end
      tracking = 1'b0;
      done_expected = 1'b0;
      irq_en_expected = 1'b0;
      if (cfg.post_enable) begin
        post_hold = 1'b1;
        post_hold_from = asserted;
        post_hold_until = NEVER;
      end
      wait_cycles(cycles);
      #1;
      release_controller();
    endtask

    // The functional port of memory m cannot be predicted until the record is written again
    function void mark_record_undefined(int unsigned m, lb_mbist_rec_t old_record,
                                        lb_mbist_rec_t new_record);
      record_undefined[m] = 1'b1;
      record_old[m] = visible(old_record, cfg.mem[m]);
      record_new[m] = visible(new_record, cfg.mem[m]);
      fn.forget(m);
    endfunction

    task reset_collar(int unsigned m, int unsigned cycles, longint unsigned at = 0);
      if (at > 0) at_posedge(at);
      else @(posedge vif.clk);
      #1;
      vif.fn_rst_n[m] = 1'b0;
      wait_cycles(cycles);
      #1;
      vif.fn_rst_n[m] = 1'b1;
    endtask

    // Starts
    task begin_tracking(longint unsigned start_cycle, lb_mbist_prog_t prog,
                        longint unsigned abort_at);
      tracking = 1'b1;
      run_start = start_cycle;
      model.ended = 1'b0;
      err_expected = ERR_NONE;
      fork
        track_run(start_cycle, prog, abort_at, track_epoch);
      join_none
    endtask

    // An abort offset above zero tells the model of an abort write in cycle s + offset
    task start_apb(output longint unsigned start_cycle, input longint unsigned abort_offset = 0);
      lb_mbist_err_e err;
      longint unsigned abort_at;
      apb_write(ADDR_CTRL, {23'b0, irq_en_expected, 7'b0, 1'b1});
      start_cycle = access_cycle;
      abort_at = abort_offset > 0 ? start_cycle + abort_offset : 0;
      err = check_program(cfg, prog_now);
      if (err != ERR_NONE) begin
        done_expected = 1'b1;
        err_expected = err;
        return;
      end
      done_expected = 1'b0;
      begin_tracking(start_cycle, prog_now, abort_at);
    endtask

    // A start pin edge in cycle at, or in the next cycle when at is 0. An abort offset above
    // zero works as for start_apb.
    task start_pin(output longint unsigned start_cycle, input longint unsigned at = 0,
                   input longint unsigned abort_offset = 0);
      lb_mbist_err_e err;
      if (at > 0) at_posedge(at);
      else @(posedge vif.clk);
      #1;
      vif.start = 1'b1;
      start_cycle = vif.edge_count;
      err = check_program(cfg, prog_now);
      if (err == ERR_NONE) begin_tracking(start_cycle, prog_now, abort_offset > 0 ? start_cycle + abort_offset : 0);
      after_edge();
      vif.start = 1'b0;
      done_expected = err != ERR_NONE;
      if (err != ERR_NONE) err_expected = err;
    endtask

    // The run in progress, memory by memory. A controller reset ends it through the epoch.
    task track_run(longint unsigned start_cycle, lb_mbist_prog_t prog, longint unsigned abort_at,
                   int unsigned epoch);
      int m;
      for (int k = 0; k < MAX_MEMS; k++) begin
        record_before[k] = fn.record[k];
        undefined_before[k] = record_undefined[k];
      end
      model.begin_run(prog, start_cycle, abort_at);
      forever begin
        longint unsigned take;
        lb_mbist_fault_mem spare_copy;
        m = model.next_memory();
        if (m < 0) break;
        take = model.slot;
        own_from[m] = take + 1;
        own_until[m] = NEVER;
        free_low_from[m] = take - 1;
        free_low_until[m] = NEVER;
        at_negedge(take + 2);
        if (epoch != track_epoch) return;
        fn.forget(m);

        // Both arrays are copied after the last functional access and before the first
        // test operation can reach them
        at_negedge(take + T_TAKE + 2);
        if (epoch != track_epoch) return;
        if (present(m, 1'b1)) spare_copy = ram(m, 1'b1).copy();
        else spare_copy = new(m, 1'b1, 1, columns(cfg.mem[m]));
        model.run_memory(m, ram(m, 1'b0).copy(), spare_copy);
        stream.add(m, model.ops[m]);
        if (model.record_written[m]) begin
          fn.set_record(m, model.record[m], 0);
          record_undefined[m] = 1'b0;
        end
        if (!model.given[m]) break;
        own_until[m] = model.give[m];
        free_low_until[m] = model.give[m];
      end
      model.end_run();
      // A memory taken at the abort is given back in slot a + T_PASS + 1. An abort in the
      // cycle before a TAKE slot comes after free fell, which stays low in that cycle alone.
      if (model.aborted) begin
        for (int k = 0; k < MAX_MEMS; k++) begin
          if (model.taken[k] && (!model.given[k] || model.give[k] > abort_at)) begin
            own_until[k] = abort_at + T_PASS + 1;
            free_low_until[k] = abort_at + T_PASS + 1;
          end
        end
        if (model.cancelled_mem >= 0 && model.cancelled_take == abort_at + 1) begin
          free_low_from[model.cancelled_mem] = abort_at;
          free_low_until[model.cancelled_mem] = abort_at;
        end
      end
      // The hold falls in the first cycle with busy low
      if (post_hold && post_hold_until == NEVER) post_hold_until = model.finish - 1;
      at_posedge(model.finish);
      if (epoch != track_epoch) return;
      tracking = 1'b0;
      done_expected = 1'b1;
      note_run();
    endtask

    // Cover point events
    function void note(lb_mbist_note_e which);
      vif.notes[which]++;
    endfunction

    // Controller reset in cycle t + offset of a TAKE slot t
    function void note_take_reset(longint offset);
      case (offset)
        -1: note(NOTE_RST_TAKE_MINUS_1);
        0: note(NOTE_RST_TAKE_0);
        1: note(NOTE_RST_TAKE_PLUS_1);
        2: note(NOTE_RST_TAKE_PLUS_2);
        default: ;
      endcase
    endfunction

    // A run that ended. The model has the schedule, the fails and the repair, and the fault
    // lists say which class a fail came from.
    function void note_run();
      if (model.aborted) begin
        if (model.abort_set) note(abort_phase(model.abort_cycle));
        if (model.cancelled_mem >= 0 && model.cancelled_take == model.abort_cycle + 1) note(NOTE_ABORT_TAKE_MINUS_1);
        return;
      end
      note_program(model.prog);
      for (int m = 0; m < int'(num_mems); m++) begin
        if (!model.prog.memories[m]) continue;
        if (model.result[m] == RESULT_REPAIRED) begin
          case ({|model.record[m].row_valid, |model.record[m].io_valid})
            2'b10: note(NOTE_REPAIR_ROWS);
            2'b01: note(NOTE_REPAIR_IOS);
            2'b11: note(NOTE_REPAIR_BOTH);
            default: ;
          endcase
        end
        if (model.result[m] == RESULT_UNREPAIRABLE) note(model.verify[m] ? NOTE_VERIFY_FAIL : NOTE_NO_REPAIR);
        if (model.fail_raw[m]) note_faults(m);
        if (model.fail_spare[m] && ram(m, 1'b1) != null && ram(m, 1'b1).faults.size() > 0) begin
          note(NOTE_FAULT_SPARE_ROW);
        end
      end
    endfunction

    // A raw fail is credited to a class only when every fault of the macro is of that class
    function void note_faults(int unsigned m);
      fault_t faults[$];
      bit one_kind;
      bit spare_columns;
      faults = ram(m, 1'b0).faults;
      if (faults.size() == 0) return;
      one_kind = 1'b1;
      spare_columns = 1'b1;
      foreach (faults[i]) begin
        one_kind &= faults[i].kind == faults[0].kind;
        spare_columns &= faults[i].kind inside {FAULT_STUCK, FAULT_STUCK_IO, FAULT_TRANSITION, FAULT_RETENTION} &&
                         faults[i].column >= data_bits(cfg.mem[m]);
      end
      if (spare_columns) note(NOTE_FAULT_SPARE_IO);
      if (!one_kind) return;
      case (faults[0].kind)
        FAULT_STUCK: note(NOTE_FAULT_STUCK);
        FAULT_TRANSITION: note(NOTE_FAULT_TRANSITION);
        FAULT_CF_INV: note(NOTE_FAULT_CF_INV);
        FAULT_CF_ID: note(NOTE_FAULT_CF_ID);
        FAULT_CF_STATE: note(NOTE_FAULT_CF_STATE);
        FAULT_AF_ALIAS: note(NOTE_FAULT_AF_ALIAS);
        FAULT_AF_EXTRA: note(NOTE_FAULT_AF_EXTRA);
        FAULT_STUCK_IO: note(NOTE_FAULT_STUCK_IO);
        FAULT_ROW: note(NOTE_FAULT_ROW);
        default: note(NOTE_FAULT_RETENTION);
      endcase
    endfunction

    function bit same_table(lb_mbist_prog_t prog, lb_mbist_prog_t known);
      if (prog.elements != known.elements) return 1'b0;
      for (int e = 0; e < int'(prog.elements); e++) begin
        if (prog.element[e] != known.element[e]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void note_program(lb_mbist_prog_t prog);
      if (same_table(prog, march_c(prog.memories))) note(NOTE_PROG_MARCH_C);
      if (same_table(prog, mats_plus(prog.memories))) note(NOTE_PROG_MATS_PLUS);
      if (same_table(prog, march_x(prog.memories))) note(NOTE_PROG_MARCH_X);
      if (same_table(prog, march_ss(prog.memories))) note(NOTE_PROG_MARCH_SS);
      for (int e = 0; e < int'(prog.elements); e++) begin
        element_t element;
        element = decode(prog.element[e]);
        if (element.pause) begin
          note(NOTE_PROG_RETENTION);
          break;
        end
      end
    endfunction

    // Phase of the schedule that holds slot a, walked from the TAKE slots the model placed
    function lb_mbist_note_e abort_phase(longint unsigned a);
      lb_mbist_note_e phase;
      phase = NOTE_ABORT_START;
      for (int m = 0; m < int'(num_mems); m++) begin
        lb_mbist_mem_t mem;
        longint unsigned bound;
        longint unsigned raw;
        if (!model.taken[m] || a < model.take[m]) continue;
        mem = cfg.mem[m];
        raw = pass_length(model.prog, words(mem));
        bound = model.take[m] + T_TAKE;
        phase = NOTE_ABORT_END;
        if (a < bound) return NOTE_ABORT_TAKE;
        if (mem.spare_rows > 0) begin
          bound += pass_length(model.prog, spare_words(mem));
          if (a < bound) return NOTE_ABORT_SPARE;
          bound += T_PASS;
          if (a < bound) return NOTE_ABORT_DRAIN;
        end
        bound += raw;
        if (a < bound) return NOTE_ABORT_RAW;
        bound += T_ANALYSIS;
        if (a < bound) return NOTE_ABORT_ANALYSIS;
        if (model.verify[m]) begin
          bound += raw;
          if (a < bound) return NOTE_ABORT_VERIFY;
          bound += T_PASS;
          if (a < bound) return NOTE_ABORT_DRAIN;
        end
        bound += T_GIVE;
        if (a < bound) return NOTE_ABORT_GIVE;
      end
      return phase;
    endfunction

    task wait_run_end();
      while (tracking) @(posedge vif.clk);
      @(negedge vif.clk);
    endtask

    // Registers after a run, against the model
    task check_log();
      apb_check(ADDR_LOG_COUNT, model.log_count_register(), "LOG_COUNT");
      foreach (model.log[i]) begin
        logic [95:0] fail;
        fail = 96'(model.log[i].fail);
        apb_write(ADDR_LOG_SEL, i);
        apb_check(ADDR_LOG_TAG, model.log_tag_register(i), $sformatf("LOG_TAG %0d", i));
        apb_check(ADDR_LOG_ADDR, model.log[i].addr, $sformatf("LOG_ADDR %0d", i));
        for (int k = 0; k < 3; k++) begin
          apb_check(ADDR_LOG_FAIL + APB_ADDR_W'(4 * k), fail[32*k+:32], $sformatf("LOG_FAIL[%0d] %0d", k, i));
        end
      end
    endtask

    task check_records();
      for (int m = 0; m < int'(num_mems); m++) begin
        lb_mbist_rec_t shown;
        if (record_undefined[m]) begin
          check_undefined_record(m);
          continue;
        end
        shown = visible(fn.record[m], cfg.mem[m]);
        apb_write(ADDR_REC_SEL, m);
        apb_check(ADDR_REC_VALID, rec_valid_register(shown), $sformatf("REC_VALID of memory %0d", m));
        apb_check(ADDR_REC_ROW01, {shown.row[1], shown.row[0]}, $sformatf("REC_ROW01 of memory %0d", m));
        apb_check(ADDR_REC_ROW23, {shown.row[3], shown.row[2]}, $sformatf("REC_ROW23 of memory %0d", m));
        apb_check(ADDR_REC_IO, rec_io_register(shown), $sformatf("REC_IO of memory %0d", m));
      end
    endtask

    // A bit set in a register of an undefined record must be set in the old or the written one
    task check_undefined_record(int unsigned m);
      lb_mbist_rec_t old_record;
      lb_mbist_rec_t new_record;
      logic [31:0] data;
      logic [31:0] allowed[4];
      logic [APB_ADDR_W-1:0] addr[4];
      string name[4];
      old_record = record_old[m];
      new_record = record_new[m];
      addr = '{ADDR_REC_VALID, ADDR_REC_ROW01, ADDR_REC_ROW23, ADDR_REC_IO};
      name = '{"REC_VALID", "REC_ROW01", "REC_ROW23", "REC_IO"};
      allowed[0] = rec_valid_register(old_record) | rec_valid_register(new_record);
      allowed[1] = {old_record.row[1], old_record.row[0]} | {new_record.row[1], new_record.row[0]};
      allowed[2] = {old_record.row[3], old_record.row[2]} | {new_record.row[3], new_record.row[2]};
      allowed[3] = rec_io_register(old_record) | rec_io_register(new_record);
      apb_write(ADDR_REC_SEL, m);
      for (int i = 0; i < 4; i++) begin
        apb_read(addr[i], data);
        lb_mbist_report::check((data & ~allowed[i]) == 0, access_cycle, $sformatf(
                               "undefined %s of memory %0d reads %h, bits outside the old and written %h",
                               name[i], m, data, allowed[i]));
      end
    endtask

    // A repair must be found exactly when the exhaustive search finds one, with as few spares
    function void check_repair_search();
      for (int m = 0; m < int'(num_mems); m++) begin
        int unsigned fewest;
        bit possible;
        if (!model.record_written[m] || !model.fail_raw[m]) continue;
        possible = exhaustive_repair(cfg.mem[m], model.spare_fail[m], model.raw_fails[m], fewest);
        lb_mbist_report::check(possible == model.found[m], now(), $sformatf(
                               "memory %0d: analysis %s a repair, the exhaustive search %s", m,
                               model.found[m] ? "found" : "did not find", possible ? "finds one" : "finds none"));
        if (possible && model.found[m]) begin
          lb_mbist_report::check(fewest == model.spares[m], now(), $sformatf(
                                 "memory %0d: analysis used %0d spares, the fewest are %0d", m,
                                 model.spares[m], fewest));
          lb_mbist_report::check(record_covers(model.record[m], cfg.mem[m], model.raw_fails[m]), now(),
                                 $sformatf("memory %0d: record %s leaves a failing cell", m,
                                           rec_text(model.record[m])));
        end
      end
    endfunction

    task check_outcome();
      logic [31:0] status;
      status = model.status_register() | {20'b0, 4'(err_expected), 2'b0, pin_refused_expected, 5'b0};
      apb_check(ADDR_STATUS, status, "STATUS");
      apb_check(ADDR_RESULT, model.result_register(), "RESULT");
      apb_check(ADDR_SPARE_FAIL, model.spare_fail_register(), "SPARE_FAIL");
      apb_check(ADDR_FAIL_MAP, model.fail_map_register(), "FAIL_MAP");
      check_log();
      check_records();
      check_repair_search();
      for (int m = 0; m < int'(num_mems); m++) begin
        lb_mbist_report::check(!stream.pending(m), now(),
                               $sformatf("memory %0d: test operations still expected after the run", m));
      end
    endtask

    function void show_run(string label);
      $display("%s: start %0d, %0d cycles, %s, %0d failing reads, log %0d + %0d", label, model.start,
               model.length(), model.aborted ? "aborted" : model.passed() ? "pass" : "fail",
               model.failing_reads, model.log.size(), model.overflow);
      for (int m = 0; m < int'(num_mems); m++) begin
        if (!model.prog.memories[m]) continue;
        $display("  memory %0d: result %0d, fail map %0d%0d%0d, spare rows failed %b, verify %0d, %s", m,
                 model.result[m], model.fail_spare[m], model.fail_raw[m], model.fail_verify[m],
                 model.spare_fail[m], model.verify[m], rec_text(model.record[m]));
      end
    endfunction

    // One run from APB with its outcome checked
    task run_checked(lb_mbist_prog_t prog, string label);
      longint unsigned start_cycle;
      write_program(prog);
      start_apb(start_cycle);
      wait_run_end();
      show_run(label);
      lb_mbist_report::check(model.length() == run_length(cfg, prog, model.verify_mask()) || model.aborted,
                             now(), $sformatf("%s: model length %0d differs from the formula %0d", label,
                                              model.length(), run_length(cfg, prog, model.verify_mask())));
      check_outcome();
    endtask

    // Traffic on every memory for a while, then drained
    task traffic(int unsigned cycles, int unsigned rate = 60);
      for (int m = 0; m < int'(num_mems); m++) traffic_rate[m] = rate;
      wait_cycles(cycles);
      for (int m = 0; m < int'(num_mems); m++) traffic_rate[m] = 0;
      wait_cycles(FN_READ_LAT + 3);
    endtask

    function void address_pool(int m, int unsigned size, int unsigned extra[$] = '{});
      traffic_pool[m].delete();
      for (int i = 0; i < int'(size); i++) traffic_pool[m].push_back($urandom_range(0, words(cfg.mem[m]) - 1));
      foreach (extra[i]) traffic_pool[m].push_back(extra[i]);
    endfunction

    // Faults
    function fault_t stuck(int unsigned word, int unsigned column, bit value);
      fault_t fault;
      fault = new_fault(FAULT_STUCK);
      fault.word = word;
      fault.column = column;
      fault.value = value;
      return fault;
    endfunction

    function fault_t stuck_io(int unsigned column, bit value);
      fault_t fault;
      fault = new_fault(FAULT_STUCK_IO);
      fault.column = column;
      fault.value = value;
      return fault;
    endfunction

    function fault_t row_fault(int unsigned first_word, int unsigned span, bit value);
      fault_t fault;
      fault = new_fault(FAULT_ROW);
      fault.word = first_word;
      fault.span = span;
      fault.value = value;
      return fault;
    endfunction

    function fault_t transition(int unsigned word, int unsigned column, bit rising);
      fault_t fault;
      fault = new_fault(FAULT_TRANSITION);
      fault.word = word;
      fault.column = column;
      fault.rising = rising;
      return fault;
    endfunction

    function fault_t coupling(fault_kind_e kind, int unsigned word, int unsigned column, bit trigger,
                              int unsigned victim_word, int unsigned victim_column, bit value);
      fault_t fault;
      fault = new_fault(kind);
      fault.word = word;
      fault.column = column;
      fault.rising = trigger;
      fault.state = trigger;
      fault.victim_word = victim_word;
      fault.victim_column = victim_column;
      fault.value = value;
      return fault;
    endfunction

    function fault_t decoder(fault_kind_e kind, int unsigned addr, int unsigned word);
      fault_t fault;
      fault = new_fault(kind);
      fault.word = addr;
      fault.victim_word = word;
      return fault;
    endfunction

    function fault_t leak(int unsigned word, int unsigned column, bit value, longint unsigned hold);
      fault_t fault;
      fault = new_fault(FAULT_RETENTION);
      fault.word = word;
      fault.column = column;
      fault.value = value;
      fault.hold = hold;
      return fault;
    endfunction

    function void inject(int unsigned m, bit spare, fault_t fault);
      ram(m, spare).add(fault);
      $display("  fault in memory %0d %s: %s", m, spare ? "spare rows" : "macro", describe(fault));
    endfunction
  endclass

endpackage
