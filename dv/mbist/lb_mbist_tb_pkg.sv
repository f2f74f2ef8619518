// Scoreboards of the memory BIST testbench
package lb_mbist_tb_pkg;
  import lb_mbist_pkg::*;
  import lb_mbist_fault_pkg::*;
  import lb_mbist_model_pkg::*;

  localparam int unsigned SHOWN_ERRORS = 40;

  // The POST build runs the default configuration, the other build the same without POST
  function automatic lb_mbist_cfg_t tb_cfg();
    lb_mbist_cfg_t cfg;
    cfg = LB_MBIST_CFG_DEFAULT;
`ifdef LB_MBIST_TB_NO_POST
    cfg.post_enable = 1'b0;
`endif
    return cfg;
  endfunction

  class lb_mbist_report;
    static int unsigned errors;
    static longint unsigned checks;

    static function void error(longint unsigned cycle, string text);
      errors++;
      if (errors <= SHOWN_ERRORS) $display("ERROR cycle %0d: %s", cycle, text);
      else if (errors == SHOWN_ERRORS + 1) $display("further errors are counted, not shown");
    endfunction

    static function void check(bit ok, longint unsigned cycle, string text);
      checks++;
      if (!ok) error(cycle, text);
    endfunction
  endclass

  // Run events that only the testbench knows. The environment counts each one in the
  // interface, and the cover module turns a change of a count into a hit.
  typedef enum int {
    NOTE_FAULT_STUCK,
    NOTE_FAULT_TRANSITION,
    NOTE_FAULT_CF_INV,
    NOTE_FAULT_CF_ID,
    NOTE_FAULT_CF_STATE,
    NOTE_FAULT_AF_ALIAS,
    NOTE_FAULT_AF_EXTRA,
    NOTE_FAULT_STUCK_IO,
    NOTE_FAULT_ROW,
    NOTE_FAULT_RETENTION,
    NOTE_FAULT_SPARE_IO,
    NOTE_FAULT_SPARE_ROW,
    NOTE_PROG_MARCH_C,
    NOTE_PROG_MATS_PLUS,
    NOTE_PROG_MARCH_X,
    NOTE_PROG_MARCH_SS,
    NOTE_PROG_RETENTION,
    NOTE_REPAIR_ROWS,
    NOTE_REPAIR_IOS,
    NOTE_REPAIR_BOTH,
    NOTE_NO_REPAIR,
    NOTE_VERIFY_FAIL,
    NOTE_ABORT_START,
    NOTE_ABORT_TAKE,
    NOTE_ABORT_SPARE,
    NOTE_ABORT_RAW,
    NOTE_ABORT_ANALYSIS,
    NOTE_ABORT_VERIFY,
    NOTE_ABORT_DRAIN,
    NOTE_ABORT_GIVE,
    NOTE_ABORT_END,
    NOTE_RST_TEST_WRITE,
    NOTE_RST_ANALYSIS_RECORD,
    NOTE_RST_COMMIT_RECORD,
    NOTE_RST_FIRST_READY,
    NOTE_FN_RST_FIRST_READY,
    NOTE_RST_TAKE_MINUS_1,
    NOTE_RST_TAKE_0,
    NOTE_RST_TAKE_PLUS_1,
    NOTE_RST_TAKE_PLUS_2,
    NOTE_ABORT_TAKE_MINUS_1,
    NUM_NOTES
  } lb_mbist_note_e;

  // Expected functional access at the wrapper pins. An access accepted in the cycle after a
  // record commit may use either record, so both placements are kept.
  typedef struct {
    longint unsigned accepted;
    bit              write;
    bit              spare;
    int unsigned     addr;
    word_t           wdata;
    bit              either;
    bit              other_spare;
    int unsigned     other_addr;
    word_t           other_wdata;
    bit              optional;
  } fn_pin_t;

  typedef struct {
    longint unsigned due;
    int unsigned     addr;
    bit              known;
    data_t           data;
  } fn_read_t;

  // Functional ports: shadow contents, read returns and the accesses they cause
  class lb_mbist_fn_scoreboard;
    lb_mbist_cfg_t   cfg;
    data_t           shadow[MAX_MEMS][int unsigned];
    fn_read_t        pending[MAX_MEMS][$];
    fn_pin_t         pins[MAX_MEMS][$];
    lb_mbist_rec_t   record[MAX_MEMS];
    lb_mbist_rec_t   previous[MAX_MEMS];
    longint unsigned record_from[MAX_MEMS];
    bit              check_data[MAX_MEMS];
    longint unsigned reads[MAX_MEMS];
    longint unsigned writes[MAX_MEMS];
    longint unsigned answered[MAX_MEMS];

    function new(lb_mbist_cfg_t cfg);
      this.cfg = cfg;
      for (int m = 0; m < MAX_MEMS; m++) begin
        record[m] = '0;
        previous[m] = '0;
        record_from[m] = 0;
        check_data[m] = 1'b1;
      end
    endfunction

    function data_t data_mask(int unsigned m);
      return data_bits(cfg.mem[m]) >= MAX_DATA_W ? '1 : (data_t'(1) << data_bits(cfg.mem[m])) - 1;
    endfunction

    function void forget(int unsigned m);
      shadow[m].delete();
    endfunction

    // Record held by the collar, applied to accesses accepted from cycle from on. A new
    // placement moves every word, so the contents are forgotten.
    function void set_record(int unsigned m, lb_mbist_rec_t rec, longint unsigned from);
      if (rec != record[m]) shadow[m].delete();
      previous[m] = record[m];
      record[m] = rec;
      record_from[m] = from;
    endfunction

    function void accept(int unsigned m, longint unsigned cycle, lb_mbist_fn_req_t req);
      lb_mbist_mem_t mem;
      fn_pin_t pin;
      int unsigned addr;
      data_t data;
      mem = cfg.mem[m];
      addr = int'(req.addr) & (words(mem) - 1);
      data = req.wdata & data_mask(m);
      pin.accepted = cycle;
      pin.write = req.write;
      pin.optional = 1'b0;
      if (cycle + 1 < record_from[m]) begin
        locate(previous[m], mem, addr, pin.spare, pin.addr);
        pin.wdata = req.write ? place(previous[m], mem, data) : '0;
      end else begin
        locate(record[m], mem, addr, pin.spare, pin.addr);
        pin.wdata = req.write ? place(record[m], mem, data) : '0;
      end
      pin.either = cycle + 1 == record_from[m];
      locate(previous[m], mem, addr, pin.other_spare, pin.other_addr);
      pin.other_wdata = req.write ? place(previous[m], mem, data) : '0;
      pins[m].push_back(pin);
      if (req.write) begin
        writes[m]++;
        if (pin.either && (pin.spare != pin.other_spare || pin.addr != pin.other_addr ||
                           pin.wdata != pin.other_wdata)) begin
          shadow[m].delete(addr);
        end else begin
          shadow[m][addr] = data;
        end
      end else begin
        fn_read_t read;
        reads[m]++;
        read.due = cycle + FN_READ_LAT;
        read.addr = addr;
        read.known = check_data[m] && shadow[m].exists(addr) && !pin.either;
        read.data = read.known ? shadow[m][addr] : '0;
        pending[m].push_back(read);
      end
    endfunction

    function void respond(int unsigned m, longint unsigned cycle, lb_mbist_fn_rsp_t rsp);
      bit due;
      while (pending[m].size() > 0 && pending[m][0].due < cycle) begin
        lb_mbist_report::error(cycle, $sformatf("memory %0d: read of %0d accepted in cycle %0d was not answered",
                                                m, pending[m][0].addr, pending[m][0].due - FN_READ_LAT));
        void'(pending[m].pop_front());
      end
      due = pending[m].size() > 0 && pending[m][0].due == cycle;
      lb_mbist_report::check(rsp.rvalid == due, cycle,
                             $sformatf("memory %0d: rvalid %0d, expected %0d", m, rsp.rvalid, due));
      if (rsp.rvalid) begin
        lb_mbist_report::check((rsp.rdata & ~data_mask(m)) == 0, cycle,
                               $sformatf("memory %0d: rdata %h has bits at and above D", m, rsp.rdata));
      end
      if (rsp.rvalid && due) begin
        fn_read_t read;
        read = pending[m].pop_front();
        answered[m]++;
        if (read.known) begin
          lb_mbist_report::check(rsp.rdata == read.data, cycle,
                                 $sformatf("memory %0d: read of %0d returned %h, expected %h", m,
                                           read.addr, rsp.rdata, read.data));
        end
      end
    endfunction

    // A collar reset in cycle x: no read is answered, and accesses on their way to the
    // RAM may or may not arrive
    function void collar_reset(int unsigned m, longint unsigned cycle);
      pending[m].delete();
      foreach (pins[m][i]) begin
        pins[m][i].optional = 1'b1;
        if (pins[m][i].write) shadow[m].delete(int'(pins[m][i].addr));
      end
      if (record[m] != '0) shadow[m].delete();
      record[m] = '0;
      previous[m] = '0;
      record_from[m] = 0;
    endfunction

    function bit pin_matches(fn_pin_t pin, bit spare, access_t access, bit other);
      bit want_spare;
      int unsigned want_addr;
      word_t want_wdata;
      want_spare = other ? pin.other_spare : pin.spare;
      want_addr = other ? pin.other_addr : pin.addr;
      want_wdata = other ? pin.other_wdata : pin.wdata;
      return spare == want_spare && access.write == pin.write && access.addr == want_addr &&
          (!pin.write || access.wdata == want_wdata);
    endfunction

    // A wrapper access that is no test operation must be the oldest functional access
    function void pin_access(int unsigned m, bit spare, access_t access);
      while (pins[m].size() > 0 && pins[m][0].optional && !pin_matches(pins[m][0], spare, access, 1'b0)) begin
        void'(pins[m].pop_front());
      end
      if (pins[m].size() == 0) begin
        lb_mbist_report::error(access.cycle, $sformatf(
                               "memory %0d %s wrapper: unexpected %s of %0d (wdata %h)", m,
                               spare ? "spare-row" : "macro", access.write ? "write" : "read",
                               access.addr, access.wdata));
        return;
      end
      begin
        fn_pin_t pin;
        pin = pins[m].pop_front();
        lb_mbist_report::check(pin_matches(pin, spare, access, 1'b0) || (pin.either && pin_matches(pin, spare, access, 1'b1)),
                               access.cycle, $sformatf(
                               "memory %0d: functional %s accepted in cycle %0d reached the %s wrapper at %0d with %h, expected the %s wrapper at %0d with %h",
                               m, pin.write ? "write" : "read", pin.accepted, spare ? "spare-row" : "macro",
                               access.addr, access.wdata, pin.spare ? "spare-row" : "macro", pin.addr,
                               pin.wdata));
        lb_mbist_report::check(access.cycle == pin.accepted + 1, access.cycle, $sformatf(
                               "memory %0d: functional access accepted in cycle %0d reached the RAM in cycle %0d",
                               m, pin.accepted, access.cycle));
      end
    endfunction

    function void pin_deadline(longint unsigned now);
      for (int m = 0; m < MAX_MEMS; m++) begin
        while (pins[m].size() > 0 && pins[m][0].accepted + 1 < now) begin
          if (!pins[m][0].optional) begin
            lb_mbist_report::error(now, $sformatf(
                                   "memory %0d: functional access accepted in cycle %0d never reached the RAM",
                                   m, pins[m][0].accepted));
          end
          void'(pins[m].pop_front());
        end
      end
    endfunction
  endclass

  // Test operations at the wrapper pins, cycle for cycle against the model
  class lb_mbist_stream_checker;
    pin_op_t               expected[int unsigned][$];
    lb_mbist_fn_scoreboard fn;
    longint unsigned       matched;
    bit                    drop_from_collar[MAX_MEMS];

    function new(lb_mbist_fn_scoreboard fn);
      this.fn = fn;
    endfunction

    function void add(int unsigned m, const ref pin_op_t ops[$]);
      foreach (ops[i]) expected[key(m, ops[i].spare)].push_back(ops[i]);
    endfunction

    function void clear(int unsigned m);
      expected[key(m, 1'b0)].delete();
      expected[key(m, 1'b1)].delete();
    endfunction

    // Operations that a controller reset in cycle x stops
    function void clear_from(int unsigned m, longint unsigned cycle);
      for (int spare = 0; spare < 2; spare++) begin
        if (!expected.exists(key(m, spare))) continue;
        while (expected[key(m, spare)].size() > 0 && expected[key(m, spare)][$].cycle >= cycle) begin
          void'(expected[key(m, spare)].pop_back());
        end
      end
    endfunction

    function bit pending(int unsigned m);
      return expected.exists(key(m, 1'b0)) && expected[key(m, 1'b0)].size() > 0 ||
          expected.exists(key(m, 1'b1)) && expected[key(m, 1'b1)].size() > 0;
    endfunction

    function string op_text(bit write, int unsigned addr, word_t wdata);
      return write ? $sformatf("write %0d <- %h", addr, wdata) : $sformatf("read %0d", addr);
    endfunction

    // Every access of the cycles before now
    function void check(longint unsigned now);
      foreach (rams[k]) begin
        lb_mbist_fault_mem ram;
        ram = rams[k];
        while (ram.accesses.size() > 0 && ram.accesses[0].cycle < now) begin
          access_t access;
          access = ram.accesses.pop_front();
          while (expected.exists(k) && expected[k].size() > 0 && expected[k][0].cycle < access.cycle) begin
            missing(ram, expected[k].pop_front(), now);
          end
          if (expected.exists(k) && expected[k].size() > 0 && expected[k][0].cycle == access.cycle) begin
            pin_op_t op;
            op = expected[k].pop_front();
            matched++;
            lb_mbist_report::check(op.write == access.write && op.addr == access.addr &&
                                   (!op.write || op.wdata == access.wdata), access.cycle, $sformatf(
                                   "memory %0d %s wrapper cycle %0d: %s, expected %s", ram.index,
                                   ram.spare ? "spare-row" : "macro", access.cycle,
                                   op_text(access.write, access.addr, access.wdata),
                                   op_text(op.write, op.addr, op.wdata)));
          end else begin
            fn.pin_access(ram.index, ram.spare, access);
          end
        end
        while (expected.exists(k) && expected[k].size() > 0 && expected[k][0].cycle < now) begin
          missing(ram, expected[k].pop_front(), now);
        end
      end
      fn.pin_deadline(now);
    endfunction

    function void missing(lb_mbist_fault_mem ram, pin_op_t op, longint unsigned now);
      if (drop_from_collar[ram.index]) return;
      lb_mbist_report::error(now, $sformatf("memory %0d %s wrapper cycle %0d: no access, expected %s",
                                            ram.index, ram.spare ? "spare-row" : "macro", op.cycle,
                                            op_text(op.write, op.addr, op.wdata)));
    endfunction
  endclass

endpackage
