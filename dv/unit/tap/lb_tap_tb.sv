// Unit testbench of the JTAG access path: the TAP and bridge with lb_acc and a
// stand-in for lb_seq, tck asynchronous to clk
`timescale 1ns / 1ps

module lb_tap_tb
  import lb_pkg::*;
  import lb_reg_model_pkg::*;
  import lb_tap_model_pkg::*;
;

  function automatic lb_cfg_t tb_cfg();
    lb_cfg_t cfg;
    cfg                     = LB_CFG_DEFAULT;
    cfg.mfg                 = 1'b1;
    cfg.post_enable         = 1'b0;
    cfg.idcode              = 32'h5A3C_96E1;
    cfg.post.compressed     = 1'b1;
    cfg.post.compactor_mask = 32'h0000_F00F;
    return cfg;
  endfunction

  localparam lb_cfg_t CFG = tb_cfg();
  localparam realtime CLK_PERIOD = 1.667;
  localparam realtime TCK_PERIOD = 37.3;
  // Cycles in Run-Test/Idle after Update-DR, the specification's minimum
  localparam int IDLE_AFTER_UPDATE = 2;
  // Cycles in Run-Test/Idle after a short clk reset, so that the capture comes
  // more than 8 tck plus 6 clk periods after the reset started
  localparam int IDLE_AFTER_REPORT = 9;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic rst_sync_n;

  // clk can be stopped low, as a gated functional clock would be
  bit clk_run = 1'b1;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_PERIOD / 2.0);
      if (clk_run || clk) clk = ~clk;
    end
  end

  // JTAG pins
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  // Register file and bridge
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  lb_prog_t prog;
  lb_status_t status;
  logic busy;
  logic apb_start;
  logic apb_start_ok;
  logic clear_done;
  logic clear_missed;
  logic irq_enable;
  logic jtag_valid;
  logic jtag_write;
  logic [APB_ADDR_W-1:2] jtag_addr;
  logic [APB_DATA_W-1:0] jtag_wdata;
  logic jtag_done;
  logic jtag_error;
  logic [APB_DATA_W-1:0] jtag_rdata;
  logic jtag_start;
  logic jtag_start_ok;
  logic sig_valid;
  logic [INTERVAL_W-1:0] sig_interval;
  logic [MISR_W-1:0] sig_value;

  lb_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  lb_tap_jtag_bfm #(
      .TCK_PERIOD(TCK_PERIOD)
  ) u_bfm (
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  lb_jtag_bridge #(
      .CFG(CFG)
  ) u_bridge (
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .tdi         (tdi),
      .tdo         (tdo),
      .tdo_en      (tdo_en),
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .status      (status),
      .access_valid(jtag_valid),
      .access_write(jtag_write),
      .access_addr (jtag_addr),
      .access_wdata(jtag_wdata),
      .access_done (jtag_done),
      .access_error(jtag_error),
      .access_rdata(jtag_rdata)
  );

  lb_acc #(
      .CFG(CFG)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .apb_req      (apb_req),
      .apb_rsp      (apb_rsp),
      .prog         (prog),
      .status       (status),
      .busy         (busy),
      .apb_start    (apb_start),
      .apb_start_ok (apb_start_ok),
      .clear_done   (clear_done),
      .clear_missed (clear_missed),
      .irq_enable   (irq_enable),
      .jtag_valid   (jtag_valid),
      .jtag_write   (jtag_write),
      .jtag_addr    (jtag_addr),
      .jtag_wdata   (jtag_wdata),
      .jtag_done    (jtag_done),
      .jtag_error   (jtag_error),
      .jtag_rdata   (jtag_rdata),
      .jtag_start   (jtag_start),
      .jtag_start_ok(jtag_start_ok),
      .sig_valid    (sig_valid),
      .sig_interval (sig_interval),
      .sig_value    (sig_value)
  );

  // Stand-in for lb_seq: a run is busy from an accepted start until the bench
  // ends it, and the start accepts come from flops as in the sequencer
  logic seq_busy_q;
  logic seq_post_q;
  logic seq_done_q;
  logic seq_missed_q;
  lb_src_e seq_source_q;
  lb_status_t run_bits;
  bit end_run;
  bit enter_post;
  int jtag_accepts;
  int apb_accepts;

  assign jtag_start_ok = !seq_busy_q;
  assign apb_start_ok  = !seq_busy_q && !jtag_start;
  assign busy          = seq_busy_q;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seq_busy_q   <= 1'b0;
      seq_post_q   <= 1'b0;
      seq_done_q   <= 1'b0;
      seq_missed_q <= 1'b0;
      seq_source_q <= SRC_POST;
    end else begin
      if (jtag_start && jtag_start_ok) begin
        seq_busy_q   <= 1'b1;
        seq_source_q <= SRC_JTAG;
        seq_done_q   <= 1'b0;
        jtag_accepts++;
      end else if (apb_start && apb_start_ok) begin
        seq_busy_q   <= 1'b1;
        seq_source_q <= SRC_APB;
        seq_done_q   <= 1'b0;
        apb_accepts++;
      end else if (enter_post && !seq_busy_q) begin
        seq_busy_q <= 1'b1;
        seq_post_q <= 1'b1;
      end else if (end_run && seq_busy_q) begin
        seq_busy_q <= 1'b0;
        seq_post_q <= 1'b0;
        seq_done_q <= 1'b1;
      end else if (clear_done) begin
        seq_done_q <= 1'b0;
      end
      if (clear_missed) seq_missed_q <= 1'b0;
    end
  end

  always_comb begin
    status              = run_bits;
    status.busy         = seq_busy_q;
    status.done         = seq_done_q;
    status.missed_tick  = seq_missed_q;
    status.post_pending = seq_post_q;
    status.source       = seq_source_q;
  end

  // Checks
  int errors;
  int checks;

  task automatic error(string text);
    errors++;
    if (errors < 40) $display("ERROR @%0t: %s", $time, text);
  endtask

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endtask

  // TAP model, stepped on the pins
  tap_state_e model_state;
  bit visited[NUM_TAP_STATES];
  realtime last_fall;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) model_state <= TEST_LOGIC_RESET;
    else model_state <= tap_next(model_state, tms);
  end

  always @(negedge tck) begin
    last_fall = $realtime;
    if (trst_n) begin
      visited[model_state] = 1'b1;
      checks++;
      if (u_bridge.u_tap.state_q !== 4'(model_state))
        error($sformatf(
              "TAP state %h, model %s", u_bridge.u_tap.state_q, model_state.name()));
      #0.5;
      check(tdo_en === (model_state == SHIFT_DR || model_state == SHIFT_IR), $sformatf(
            "tdo_en %b in %s", tdo_en, model_state.name()));
    end
  end

  // TDO and its enable move only on a falling edge of tck (or in TAP reset)
  always @(tdo or tdo_en) begin
    if (trst_n && $realtime != last_fall) error("tdo changed outside a falling edge of tck");
  end

  // tck loads the response from clk flops once the acknowledge has crossing time
  // behind it. A response that changes less than one clk period before that edge,
  // the bound the constraints give every crossing path, can be taken bit by bit
  // from two values.
  logic [63:0] response_early;
  int late_responses;

  initial begin
    response_early = '0;
    forever begin
      @(posedge tck);
      #(TCK_PERIOD - CLK_PERIOD);
      response_early = 64'({u_bridge.response_result_q, u_bridge.response_data_q});
    end
  end

  always @(posedge tck) begin
    if (trst_n && u_bridge.request_q && u_bridge.acknowledge_seen) begin
      checks++;
      if (64'({u_bridge.response_result_q, u_bridge.response_data_q}) !== response_early) begin
        late_responses++;
        error($sformatf("response changed less than %0.3f ns before tck took it", CLK_PERIOD));
      end
    end
  end

  // Register model
  logic [31:0] model_word[int];
  logic [63:0] model_sig[NUM_INTERVALS];
  bit model_refused;
  bit model_abandoned;
  logic model_busy_before;
  int rw_addresses[$];

  task automatic model_reset_clk();
    foreach (rw_addresses[i]) model_word[rw_addresses[i]] = reset_word(CFG, rw_addresses[i]);
    model_refused = 1'b0;
  endtask

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      foreach (model_sig[k]) model_sig[k] <= '0;
      model_busy_before <= 1'b0;
    end else begin
      model_busy_before <= seq_busy_q;
      if (seq_busy_q && !model_busy_before) foreach (model_sig[k]) model_sig[k] <= '0;
      if (sig_valid) model_sig[sig_interval] <= sig_value;
    end
  end

  function automatic logic [31:0] model_read(int addr);
    if (is_rw(CFG, addr)) return model_word[addr];
    if (addr == A_STATUS) return status_word(status);
    if (addr == A_ID) return id_word(CFG);
    if (is_sig(CFG, addr)) return sig_word(model_sig[(addr-A_SIG)/8], addr);
    return '0;
  endfunction

  // One access as the register table and the access rules give it. The effect
  // on the register words is applied here and the expected capture returned.
  function automatic regacc_t model_access(bit write, int addr, logic [31:0] data, bit start_ok);
    regacc_t expected;
    bit is_start;
    bit refused;
    expected.write = write;
    expected.addr  = 10'(addr >> 2);
    is_start       = write && addr == A_CTRL && data[0];
    refused        = !is_mapped(CFG, addr) || (write && busy && addr != A_CTRL)
        || (is_start && !start_ok);
    expected.result = refused ? RESULT_REFUSED : RESULT_DONE;
    if (write) begin
      expected.data = data;
      if (!refused && is_rw(CFG, addr))
        model_word[addr] = (model_word[addr] & ~rw_mask(addr)) | (data & rw_mask(addr));
      if (is_start) model_refused = refused;
    end else begin
      expected.data = refused ? '0 : model_read(addr);
    end
    return expected;
  endfunction

  // APB driver, one access at a time, setup phase one step after a clk edge
  task automatic apb_idle();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b0;
    apb_req.pprot   = '0;
    apb_req.paddr   = '0;
    apb_req.pwdata  = '0;
    apb_req.pstrb   = '0;
  endtask

  task automatic apb_setup(bit write, int addr, logic [31:0] data);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = 12'(addr);
    apb_req.pwdata  = data;
    apb_req.pstrb   = 4'hF;
  endtask

  // Access phase from the current cycle, returns after the edge that ends it
  task automatic apb_access(output logic [31:0] rdata, output logic err);
    apb_req.penable = 1'b1;
    #0.3;
    check(apb_rsp.pready === 1'b1, "pready low");
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(posedge clk);
    #0.2;
    apb_idle();
  endtask

  task automatic apb(bit write, int addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic err);
    @(posedge clk);
    #0.2;
    apb_setup(write, addr, data);
    @(posedge clk);
    #0.2;
    apb_access(rdata, err);
  endtask

  task automatic apb_read_check(int addr, string where);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    check(!err && rdata === model_read(addr), $sformatf(
          "%s: APB read %03h gave %08h err %b, model %08h", where, addr, rdata, err, model_read(
          addr)));
  endtask

  // REGACC scans. Each scan captures the result of the access before it and
  // starts the next one, so the bench keeps the expected capture in hand.
  regacc_t expect_next;
  bit expect_valid;

  task automatic regacc_scan(bit write, int addr, logic [31:0] data, output regacc_t captured);
    logic [63:0] out;
    regacc_t submitted;
    submitted = '{result: 2'b00, write: write, addr: 10'(addr >> 2), data: data};
    u_bfm.dr_scan(REGACC_LEN, 64'(submitted), out);
    captured = regacc_t'(out[REGACC_LEN-1:0]);
  endtask

  task automatic regacc(bit write, int addr, logic [31:0] data, string where);
    regacc_t captured;
    regacc_scan(write, addr, data, captured);
    if (expect_valid)
      check(captured === expect_next, $sformatf(
            "%s: captured %0d/%b/%03h/%08h, expected %0d/%b/%03h/%08h",
            where,
            captured.result,
            captured.write,
            captured.addr << 2,
            captured.data,
            expect_next.result,
            expect_next.write,
            expect_next.addr << 2,
            expect_next.data
            ));
    expect_next  = model_access(write, addr, data, !busy);
    expect_valid = 1'b1;
    u_bfm.idle(IDLE_AFTER_UPDATE);
  endtask

  task automatic tap_restart_regacc();
    u_bfm.select(CODE_REGACC);
    expect_next  = '0;
    expect_valid = 1'b1;
  endtask

  task automatic status_scan(string where);
    logic [63:0] out;
    logic [7:0] expected;
    u_bfm.idle(4);
    expected = {
      model_abandoned,
      model_refused,
      status.post_pending,
      status.lock,
      status.fail,
      status.pass,
      status.done,
      status.busy
    };
    u_bfm.select(CODE_STATUS);
    u_bfm.dr_scan(STATUS_LEN, 64'($urandom), out);
    check(out[7:0] === expected, $sformatf(
          "%s: STATUS %08b, expected %08b", where, out[7:0], expected));
    u_bfm.select(CODE_REGACC);
  endtask

  task automatic run_end();
    @(posedge clk);
    #0.2;
    end_run = 1'b1;
    @(posedge clk);
    #0.2;
    end_run = 1'b0;
  endtask

  task automatic post_pending();
    @(posedge clk);
    #0.2;
    enter_post = 1'b1;
    @(posedge clk);
    #0.2;
    enter_post = 1'b0;
  endtask

  task automatic signature(int interval, logic [63:0] value);
    @(posedge clk);
    #0.2;
    sig_valid    = 1'b1;
    sig_interval = 3'(interval);
    sig_value    = value;
    @(posedge clk);
    #0.2;
    sig_valid = 1'b0;
  endtask

  // clk-domain reset, asserted at any point of a cycle
  task automatic clk_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(CLK_PERIOD * $urandom_range(0, 99) / 100.0);
    rst_n = 1'b1;
    model_reset_clk();
  endtask

  // Tests

  task automatic test_tap_states();
    bit [31:0] path;
    int length;
    for (int target = 0; target < NUM_TAP_STATES; target++) begin
      for (int tms_value = 0; tms_value < 2; tms_value++) begin
        repeat (5) u_bfm.move(1'b1);
        #1;
        check(model_state == TEST_LOGIC_RESET, "five TMS ones did not reach Test-Logic-Reset");
        length = tap_path(tap_state_e'(target), path);
        for (int i = 0; i < length; i++) u_bfm.move(path[i]);
        #1;
        check(model_state == tap_state_e'(target), "path to a state missed");
        u_bfm.move(bit'(tms_value));
      end
    end
    for (int target = 0; target < NUM_TAP_STATES; target++) begin
      length = tap_path(tap_state_e'(target), path);
      repeat (5) u_bfm.move(1'b1);
      for (int i = 0; i < length; i++) u_bfm.move(path[i]);
      repeat (5) u_bfm.move(1'b1);
      #1;
      check(model_state == TEST_LOGIC_RESET, $sformatf(
            "five TMS ones from %s did not reset", tap_state_e'(target)));
    end
    repeat (3000) u_bfm.move(1'($urandom_range(0, 2) == 0));
    foreach (visited[i]) check(visited[i], $sformatf("TAP state %h never reached", i));
  endtask

  task automatic test_trst();
    logic [63:0] out;
    for (int i = 0; i < 20; i++) begin
      repeat ($urandom_range(1, 40)) u_bfm.move(1'($urandom));
      #(TCK_PERIOD * $urandom_range(0, 99) / 100.0);
      u_bfm.reset_by_trst($urandom_range(100, 6000) / 100.0);
      check(u_bridge.u_tap.state_q === 4'(TEST_LOGIC_RESET), "trst_n did not reset the TAP");
      u_bfm.move(1'b0);
      u_bfm.dr_scan(IDCODE_LEN + 8, {$urandom, $urandom}, out);
      check(out[IDCODE_LEN-1:0] === CFG.idcode, $sformatf(
            "IDCODE %08h after trst_n", out[IDCODE_LEN-1:0]));
    end
  endtask

  task automatic test_data_registers();
    logic [63:0] in;
    logic [63:0] out;
    logic [3:0] captured;

    // IDCODE from Test-Logic-Reset, and its length
    u_bfm.reset_by_tms();
    in = {$urandom, $urandom};
    u_bfm.dr_scan(IDCODE_LEN + 8, in, out);
    check(out[IDCODE_LEN-1:0] === CFG.idcode && out[IDCODE_LEN+:8] === in[7:0], $sformatf(
          "IDCODE scan %h", out));
    u_bfm.ir_scan(CODE_IDCODE, captured);
    u_bfm.dr_scan(IDCODE_LEN, in, out);
    check(out[IDCODE_LEN-1:0] === CFG.idcode, "IDCODE by instruction");

    // BYPASS on every code that names no register
    for (int code = 0; code < 16; code++) begin
      if (code == CODE_IDCODE || code == CODE_REGACC || code == CODE_STATUS) continue;
      u_bfm.ir_scan(4'(code), captured);
      in = {$urandom, $urandom};
      u_bfm.dr_scan(40, in, out);
      check(out[0] === 1'b0 && out[39:1] === in[38:0], $sformatf("BYPASS on code %b", code));
    end

    // STATUS and REGACC lengths
    u_bfm.ir_scan(CODE_STATUS, captured);
    in = {$urandom, $urandom};
    u_bfm.dr_scan(STATUS_LEN + 8, in, out);
    check(out[STATUS_LEN+:8] === in[7:0], "STATUS length");
    // The last 45 bits shifted in are a read of ID
    u_bfm.ir_scan(CODE_REGACC, captured);
    in = '0;
    in[7:0] = 8'($urandom);
    in[8+32+:10] = 10'(A_ID >> 2);
    u_bfm.dr_scan(REGACC_LEN + 8, in, out);
    check(out[REGACC_LEN+:8] === in[7:0], "REGACC length");
    u_bfm.idle(IDLE_AFTER_UPDATE);
    expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
    expect_valid = 1'b1;
  endtask

  task automatic test_status_register();
    for (int i = 0; i < 6; i++) begin
      run_bits = lb_status_t'({$urandom, $urandom});
      status_scan("STATUS random bits");
    end
    run_bits = '0;
  endtask

  task automatic test_register_classes();
    int others[$];
    others = '{A_STATUS, A_ID, 'h00C, 'h04C, 'h0FC, 'h18C, 'h1BC, 'h240, 'h2FC, 'h340, 'h3FC, 'hFFC};
    for (int k = 0; k < NUM_INTERVALS; k++) signature(k, {$urandom, $urandom});
    for (int k = 0; k < 2 * NUM_INTERVALS; k++) others.push_back(A_SIG + 4 * k);

    // Every RW register written by JTAG and read back by JTAG and APB
    foreach (rw_addresses[i]) begin
      if (rw_addresses[i] == A_CTRL) continue;
      regacc(1'b1, rw_addresses[i], $urandom, "RW write");
      regacc(1'b0, rw_addresses[i], $urandom, "RW read");
    end
    regacc(1'b0, A_ID, '0, "flush");
    foreach (rw_addresses[i]) apb_read_check(rw_addresses[i], "JTAG-written register");

    // Read-only, unmapped and signature addresses
    foreach (others[i]) begin
      regacc(1'b1, others[i], $urandom & ~32'h82, "other write");
      regacc(1'b0, others[i], $urandom, "other read");
    end

    // CTRL without START, and the W1C bits of STATUS
    regacc(1'b1, A_CTRL, 32'h0000_0006, "CTRL write");
    regacc(1'b0, A_CTRL, '0, "CTRL read");
    regacc(1'b1, A_CTRL, 32'h0000_0000, "CTRL clear");
    regacc(1'b0, A_ID, '0, "flush");
  endtask

  task automatic test_start_and_lock();
    // Accepted JTAG start
    regacc(1'b1, A_CTRL, 32'h0000_0003, "JTAG start");
    regacc(1'b0, A_STATUS, '0, "STATUS after JTAG start");
    check(seq_busy_q && seq_source_q == SRC_JTAG && jtag_accepts == 1, "JTAG start not taken");
    status_scan("after an accepted start");

    // Busy rise cleared the signatures
    for (int k = 0; k < 2 * NUM_INTERVALS; k++) regacc(1'b0, A_SIG + 4 * k, '0, "SIG after start");

    // Locked while busy
    foreach (rw_addresses[i]) regacc(1'b1, rw_addresses[i], $urandom & ~32'h1, "locked write");
    regacc(1'b1, A_STATUS, 32'h0000_0082, "locked STATUS");
    regacc(1'b1, A_SIG, $urandom, "locked SIG");
    regacc(1'b0, A_CTRL, '0, "CTRL while busy");
    regacc(1'b1, A_CTRL, 32'h0000_0007, "refused start");
    regacc(1'b0, A_CTRL, '0, "CTRL after refused start");
    regacc(1'b0, A_ID, '0, "flush");
    check(jtag_accepts == 1, "refused start taken");
    status_scan("after a refused start");
    foreach (rw_addresses[i]) apb_read_check(rw_addresses[i], "locked register");

    // DONE and its W1C clear
    run_end();
    regacc(1'b0, A_STATUS, '0, "STATUS with DONE");
    regacc(1'b1, A_STATUS, 32'h0000_0002, "DONE clear");
    regacc(1'b0, A_STATUS, '0, "STATUS after clear");

    // POST pending refuses a JTAG start as well
    post_pending();
    regacc(1'b1, A_CTRL, 32'h0000_0001, "start under POST");
    regacc(1'b0, A_ID, '0, "flush");
    check(jtag_accepts == 1, "start taken under POST");
    run_end();
    regacc(1'b1, A_CTRL, 32'h0000_0001, "start after POST");
    regacc(1'b0, A_ID, '0, "flush");
    check(jtag_accepts == 2, "start after POST not taken");
    status_scan("after a second start");
    run_end();
  endtask

  // STATUS bit 6 follows JTAG starts only. Other accesses leave it as it is,
  // whether accepted or refused, and so does a read of CTRL with bit 0 set.
  task automatic test_refused_flag();
    post_pending();
    regacc(1'b1, A_CTRL, 32'h0000_0001, "start under POST");
    regacc(1'b0, A_ID, '0, "flush");
    run_end();
    regacc(1'b1, A_SHIFT, $urandom, "write after a refused start");
    regacc(1'b0, A_CTRL, 32'h0000_0001, "CTRL read with bit 0 set");
    regacc(1'b0, A_ID, '0, "flush");
    status_scan("refused flag after other accesses");

    regacc(1'b1, A_CTRL, 32'h0000_0001, "accepted start");
    regacc(1'b1, A_SHIFT, $urandom, "locked write");
    regacc(1'b1, 'h00C, $urandom, "unmapped write");
    regacc(1'b0, A_ID, '0, "flush");
    status_scan("clear flag after refused accesses");
    run_end();
  endtask

  // RESULT 1 while in flight, then the access ends
  task automatic test_busy_capture();
    regacc_t captured;
    regacc_scan(1'b1, A_SHIFT, 32'h0003_0055, captured);
    expect_next = model_access(1'b1, A_SHIFT, 32'h0003_0055, !busy);
    regacc_scan(1'b0, A_ID, '0, captured);
    check(captured.result === RESULT_BUSY && captured.write && captured.addr == A_SHIFT >> 2,
          $sformatf("capture right after update gave RESULT %0d", captured.result));
    check(captured.data === 32'h0003_0055, $sformatf(
          "write in flight captured DATA %08h, expected the written 00030055", captured.data));
    u_bfm.idle(IDLE_AFTER_UPDATE);
    expect_next = model_access(1'b0, A_ID, '0, 1'b1);
    regacc(1'b0, A_SHIFT, '0, "after busy capture");
    regacc(1'b0, A_ID, '0, "flush");

    // A read in flight captures DATA zero, right after a read that returned ID
    regacc_scan(1'b0, A_SHIFT, '0, captured);
    check(captured === expect_next && captured.data !== '0, $sformatf(
          "read before a busy read captured %0d/%08h, expected %0d/%08h", captured.result,
          captured.data, expect_next.result, expect_next.data));
    expect_next = model_access(1'b0, A_SHIFT, '0, 1'b1);
    regacc_scan(1'b0, A_ID, '0, captured);
    check(captured.result === RESULT_BUSY && captured.write === 1'b0
          && captured.addr == A_SHIFT >> 2 && captured.data === '0, $sformatf(
          "read right after update captured %0d/%b/%03h/%08h, expected 1/0/%03h/00000000",
          captured.result, captured.write, captured.addr << 2, captured.data, A_SHIFT));
    u_bfm.idle(IDLE_AFTER_UPDATE);
    expect_next = model_access(1'b0, A_ID, '0, 1'b1);
    regacc(1'b0, A_SHIFT, '0, "after busy read capture");
    regacc(1'b0, A_ID, '0, "flush");
  endtask

  // APB and JTAG in one cycle: the bench waits until clk is about to take the
  // request and lines an APB access phase up with the first cycle of the
  // JTAG access (lag 0) or with the cycle after it (lag 1).
  task automatic collide(bit jtag_write_op, bit apb_write_op, int addr, int lag,
                         logic [31:0] jtag_data, logic [31:0] apb_data, output logic [31:0] apb_rdata,
                         output logic apb_err);
    regacc_t captured;
    regacc_scan(jtag_write_op, addr, jtag_data, captured);
    do begin
      @(posedge clk);
      #0.1;
    end while (!(u_bridge.u_sync_request.meta === 1'b1 && u_bridge.request_seen === 1'b0));
    repeat (lag + 1) @(posedge clk);
    #0.2;
    apb_setup(apb_write_op, addr, apb_data);
    @(posedge clk);
    #0.2;
    if (lag == 0) check(jtag_valid === 1'b1, "collision missed the first JTAG cycle");
    apb_access(apb_rdata, apb_err);
  endtask

  task automatic test_collisions();
    logic [31:0] apb_rdata;
    logic apb_err;
    logic [31:0] old_word;
    logic [31:0] jtag_data;
    logic [31:0] apb_data;
    regacc_t expected_jtag;
    for (int lag = 0; lag < 2; lag++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int addr;
        addr      = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
        jtag_data = $urandom;
        apb_data  = $urandom;
        old_word  = model_word[addr];
        regacc(1'b0, A_ID, '0, "before collision");
        case (kind)
          0: begin  // both write
            collide(1'b1, 1'b1, addr, lag, jtag_data, apb_data, apb_rdata, apb_err);
            check(!apb_err, "APB write refused in a collision");
            void'(model_access(1'b1, addr, apb_data, 1'b1));
            expected_jtag = model_access(1'b1, addr, jtag_data, 1'b1);
          end
          1: begin  // APB reads, JTAG writes
            collide(1'b1, 1'b0, addr, lag, jtag_data, '0, apb_rdata, apb_err);
            check(!apb_err && apb_rdata === old_word, $sformatf(
                  "APB read in a collision gave %08h, expected the old %08h", apb_rdata, old_word));
            expected_jtag = model_access(1'b1, addr, jtag_data, 1'b1);
          end
          2: begin  // APB writes, JTAG reads
            collide(1'b0, 1'b1, addr, lag, '0, apb_data, apb_rdata, apb_err);
            void'(model_access(1'b1, addr, apb_data, 1'b1));
            expected_jtag = model_access(1'b0, addr, '0, 1'b1);
          end
          default: begin  // both start a run, APB first
            addr = A_CTRL;
            collide(1'b1, 1'b1, A_CTRL, lag, 32'h0000_0001, 32'h0000_0001, apb_rdata, apb_err);
            check(!apb_err && seq_busy_q && seq_source_q == SRC_APB, "APB start lost a collision");
            model_word[A_CTRL] = '0;
            expected_jtag = model_access(1'b1, A_CTRL, 32'h0000_0001, 1'b0);
          end
        endcase
        u_bfm.idle(IDLE_AFTER_UPDATE);
        expect_next = expected_jtag;
        regacc(1'b0, addr, '0, "after collision");
        regacc(1'b0, A_ID, '0, "flush");
        apb_read_check(addr, "after collision");
        if (kind == 3) begin
          status_scan("after a start collision");
          run_end();
        end
      end
    end
  endtask

  // JTAG accesses under back-to-back APB traffic, each port on its own registers
  task automatic test_traffic();
    int apb_set[$];
    int jtag_set[$];
    bit jtag_finished;
    foreach (rw_addresses[i]) begin
      if (rw_addresses[i] == A_CTRL) continue;
      if (i % 2 == 0) apb_set.push_back(rw_addresses[i]);
      else jtag_set.push_back(rw_addresses[i]);
    end
    jtag_finished = 1'b0;
    fork
      begin
        for (int i = 0; i < 150; i++) begin
          regacc(1'($urandom), jtag_set[$urandom_range(0, jtag_set.size() - 1)], $urandom,
                 "under APB traffic");
        end
        regacc(1'b0, A_ID, '0, "flush");
        jtag_finished = 1'b1;
      end
      begin
        logic [31:0] rdata;
        logic        err;
        int          addr;
        logic [31:0] data;
        @(posedge clk);
        #0.2;
        while (!jtag_finished) begin
          addr = apb_set[$urandom_range(0, apb_set.size() - 1)];
          data = $urandom;
          apb_setup(1'($urandom), addr, data);
          @(posedge clk);
          #0.2;
          if (apb_req.pwrite) begin
            apb_access(rdata, err);
            check(!err, "APB write refused under traffic");
            void'(model_access(1'b1, addr, data, 1'b1));
          end else begin
            apb_access(rdata, err);
            check(!err && rdata === model_word[addr], $sformatf(
                  "APB read %03h under traffic gave %08h, model %08h", addr, rdata, model_word[addr]));
          end
          // Back to back half of the time, the next setup in the cycle after
          if ($urandom_range(0, 1) == 0) begin
            repeat ($urandom_range(1, 3)) @(posedge clk);
            #0.2;
          end
        end
      end
    join
  endtask

  // TAP reset alone in mid-access: the write is performed whole or not at all
  task automatic test_tap_reset();
    logic [31:0] rdata;
    logic err;
    int performed;
    int dropped;
    int addr;
    logic [31:0] old_word;
    logic [31:0] new_word;
    regacc_t captured;
    performed = 0;
    dropped   = 0;
    for (int i = 0; i < 40; i++) begin
      addr     = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
      old_word = model_word[addr];
      new_word = $urandom;
      regacc_scan(1'b1, addr, new_word, captured);
      if (i % 4 == 3) begin
        // Test-Logic-Reset through TMS, after a few cycles in Run-Test/Idle
        u_bfm.idle($urandom_range(0, 2));
        repeat (5) u_bfm.move(1'b1);
      end else if (i % 4 == 0) begin
        // Stepped across the first clk period after the update edge, where the
        // request crosses, so that some resets drop it
        #(CLK_PERIOD * (i / 4) / 8.0);
        u_bfm.reset_by_trst($urandom_range(50, 4000) / 100.0);
      end else begin
        #(2 * TCK_PERIOD * $urandom_range(0, 99) / 100.0);
        u_bfm.reset_by_trst($urandom_range(50, 4000) / 100.0);
      end
      u_bfm.move(1'b0);
      u_bfm.idle(8);
      apb(1'b0, addr, '0, rdata, err);
      if (rdata === (old_word & rw_mask(addr))) begin
        dropped++;
      end else begin
        void'(model_access(1'b1, addr, new_word, 1'b1));
        check(rdata === model_word[addr], $sformatf(
              "TAP reset left %03h at %08h, neither %08h nor %08h",
              addr,
              rdata,
              old_word,
              model_word[addr]
              ));
        performed++;
      end
      model_abandoned = 1'b0;
      tap_restart_regacc();
      regacc(1'b0, addr, '0, "first access after TAP reset");
      regacc(1'b0, A_ID, '0, "flush");
    end
    $display("TAP reset in mid-access: %0d performed, %0d dropped", performed, dropped);
    check(performed > 0 && dropped > 0, "TAP resets did not cover both outcomes");
  endtask

  // clk reset in the cycle in which the access just updated reaches a phase of
  // the handshake
  task automatic reset_in_phase(int phase);
    bit seen;
    seen = 1'b0;
    while (!seen) begin
      @(posedge clk);
      #0.1;
      case (phase)
        0, 4: seen = u_bridge.request_q && !u_bridge.request_seen && !jtag_valid;
        1, 5: seen = jtag_valid;
        2: seen = u_bridge.acknowledge_q && u_bridge.request_q;
        default: seen = u_bridge.acknowledge_q && !u_bridge.request_q;
      endcase
    end
    // The reset comes before the end of the cycle in which the phase was seen
    #(CLK_PERIOD * $urandom_range(0, 85) / 100.0);
    clk_reset($urandom_range(1, 5));
  endtask

  // clk reset at each phase of the handshake. An access that has not reached
  // tck as done is never performed after the reset, and captures RESULT 3.
  // Phases 4 and 5 repeat 0 and 1 with a JTAG start.
  task automatic test_clk_reset_phases();
    regacc_t captured;
    regacc_t performed;
    int addr;
    logic [31:0] data;
    int accepts_before;
    int read_takes;
    int read_abandons;
    for (int phase = 0; phase < 6; phase++) begin
      for (int repeat_index = 0; repeat_index < 6; repeat_index++) begin
        addr = (phase >= 4) ? A_CTRL : rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
        data = (phase >= 4) ? 32'h0000_0003 : $urandom;
        accepts_before = jtag_accepts;
        regacc_scan(1'b1, addr, data, captured);
        fork
          reset_in_phase(phase);
          u_bfm.idle(IDLE_AFTER_UPDATE + 2);
        join
        u_bfm.idle(IDLE_AFTER_UPDATE);
        regacc_scan(1'b0, A_ID, '0, captured);
        check(captured.write && captured.addr == addr >> 2 && captured.data == data, $sformatf(
              "phase %0d: capture names another access", phase));
        case (phase)
          2:
          check(captured.result === RESULT_ABANDONED || captured.result === RESULT_DONE,
                $sformatf("phase 2: RESULT %0d", captured.result));
          3:
          check(captured.result === RESULT_DONE, $sformatf(
                "phase 3: RESULT %0d, expected 0", captured.result));
          default:
          check(captured.result === RESULT_ABANDONED, $sformatf(
                "phase %0d: RESULT %0d, expected 3", phase, captured.result));
        endcase
        if (captured.result === RESULT_ABANDONED) model_abandoned = 1'b1;
        check(!seq_busy_q && jtag_accepts == accepts_before,
              "a start in flight was taken at or after the reset");
        expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
        expect_valid = 1'b1;
        u_bfm.idle(IDLE_AFTER_UPDATE);
        apb_read_check(addr, "after a clk reset");
        regacc(1'b1, addr, data & ~32'h1, "access after a clk reset");
        regacc(1'b0, addr, '0, "read back after a clk reset");
        regacc(1'b0, A_ID, '0, "flush");
      end
    end

    // Reads through phases 0 to 3. The register holds a non-zero word and the
    // read before returned ID, so an abandoned read must clear DATA.
    read_takes    = 0;
    read_abandons = 0;
    for (int phase = 0; phase < 4; phase++) begin
      for (int repeat_index = 0; repeat_index < 6; repeat_index++) begin
        addr = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
        do data = $urandom; while ((data & rw_mask(addr)) == '0);
        regacc(1'b1, addr, data, "write before a read in a clk reset");
        regacc(1'b0, A_ID, '0, "ID before a read in a clk reset");
        regacc_scan(1'b0, addr, '0, captured);
        check(captured === expect_next, "capture before a read in a clk reset");
        performed = model_access(1'b0, addr, '0, 1'b1);
        fork
          reset_in_phase(phase);
          u_bfm.idle(IDLE_AFTER_UPDATE + 2);
        join
        u_bfm.idle(IDLE_AFTER_UPDATE);
        regacc_scan(1'b0, A_ID, '0, captured);
        check(captured.write === 1'b0 && captured.addr == addr >> 2, $sformatf(
              "read phase %0d: capture names another access", phase));
        case (phase)
          2:
          check(captured.result === RESULT_ABANDONED || captured.result === RESULT_DONE,
                $sformatf("read phase 2: RESULT %0d", captured.result));
          3:
          check(captured.result === RESULT_DONE, $sformatf(
                "read phase 3: RESULT %0d, expected 0", captured.result));
          default:
          check(captured.result === RESULT_ABANDONED, $sformatf(
                "read phase %0d: RESULT %0d, expected 3", phase, captured.result));
        endcase
        if (captured.result === RESULT_ABANDONED) begin
          read_abandons++;
          model_abandoned = 1'b1;
          check(captured.data === '0, $sformatf(
                "read phase %0d: abandoned read of %03h captured DATA %08h, expected 00000000",
                phase, addr, captured.data));
        end else if (captured.result === RESULT_DONE) begin
          read_takes++;
          check(captured.data === performed.data, $sformatf(
                "read phase %0d: read of %03h captured DATA %08h, model %08h", phase, addr,
                captured.data, performed.data));
        end
        expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
        expect_valid = 1'b1;
        u_bfm.idle(IDLE_AFTER_UPDATE);
        apb_read_check(addr, "after a clk reset in a read");
        regacc(1'b0, addr, '0, "read after a clk reset");
        regacc(1'b0, A_ID, '0, "flush");
      end
    end
    $display("clk reset in a read: %0d results taken, %0d abandoned", read_takes, read_abandons);
    status_scan("abandoned flag");

    // Test-Logic-Reset clears the abandoned flag
    repeat (5) u_bfm.move(1'b1);
    u_bfm.move(1'b0);
    model_abandoned = 1'b0;
    status_scan("abandoned flag after Test-Logic-Reset");
    expect_next = '0;
  endtask

  // clk stops with the acknowledge high. tck takes the result, and a new
  // access, with or without a TAP reset before it, waits for the acknowledge
  // to fall once clk runs again, instead of taking the old response.
  task automatic test_clk_stopped();
    regacc_t captured;
    int first_addr;
    int second_addr;
    logic [31:0] first_data;
    logic [31:0] second_data;
    for (int variant = 0; variant < 2; variant++) begin
      first_addr  = 'h030;
      second_addr = 'h034;
      first_data  = $urandom;
      second_data = $urandom;
      regacc(1'b0, A_ID, '0, "before clk stop");
      regacc_scan(1'b1, first_addr, first_data, captured);
      expect_next = model_access(1'b1, first_addr, first_data, 1'b1);
      do @(posedge clk); while (!u_bridge.acknowledge_q);
      clk_run = 1'b0;
      u_bfm.idle(IDLE_AFTER_UPDATE);
      if (variant == 1) begin
        u_bfm.reset_by_trst(30.0);
        u_bfm.move(1'b0);
        tap_restart_regacc();
      end
      regacc_scan(1'b1, second_addr, second_data, captured);
      check(captured === expect_next, "capture with clk stopped");
      expect_next = model_access(1'b1, second_addr, second_data, 1'b1);
      u_bfm.idle(IDLE_AFTER_UPDATE);
      regacc_scan(1'b0, A_ID, '0, captured);
      check(captured.result === RESULT_BUSY && captured.addr == second_addr >> 2, $sformatf(
            "access with clk stopped captured RESULT %0d", captured.result));
      u_bfm.idle(IDLE_AFTER_UPDATE);
      // The acknowledge falls first, so this access takes longer
      clk_run = 1'b1;
      u_bfm.idle(IDLE_AFTER_UPDATE + 4);
      regacc(1'b0, A_ID, '0, "after clk restart");
      apb_read_check(first_addr, "first access around clk stop");
      apb_read_check(second_addr, "second access around clk stop");
    end
  endtask

  // Update-DR while clk is held in reset: RESULT 3, never performed, and a
  // second update while that access is in flight is ignored
  task automatic test_update_in_reset();
    regacc_t captured;
    logic [31:0] data;
    regacc(1'b0, A_ID, '0, "before long reset");
    data = $urandom;
    rst_n = 1'b0;
    regacc_scan(1'b1, A_SHIFT, data, captured);
    u_bfm.idle(IDLE_AFTER_UPDATE);
    regacc_scan(1'b1, 'h014, $urandom, captured);
    check(captured.result === RESULT_BUSY, "access under reset not busy");
    u_bfm.idle(IDLE_AFTER_UPDATE);
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    model_reset_clk();
    u_bfm.idle(IDLE_AFTER_UPDATE);
    regacc_scan(1'b0, A_ID, '0, captured);
    check(captured.result === RESULT_ABANDONED && captured.addr == A_SHIFT >> 2
          && captured.data == data, $sformatf(
          "update under reset captured %0d at %03h", captured.result, captured.addr << 2));
    model_abandoned = 1'b1;
    u_bfm.idle(IDLE_AFTER_UPDATE);
    expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
    expect_valid = 1'b1;
    apb_read_check(A_SHIFT, "update under reset");
    apb_read_check('h014, "ignored update");
    regacc(1'b0, A_ID, '0, "flush");
  endtask

  // Release of a clk reset swept across an Update-DR. An update taken before
  // the release is abandoned, one taken more than 5 tck plus 6 clk periods
  // after it is served, and in between either outcome is allowed as long as
  // RESULT and register agree.
  realtime update_time;

  always @(posedge tck) begin
    if (u_bridge.u_tap.regacc_update) update_time = $realtime;
  end

  task automatic test_access_after_reset();
    regacc_t captured;
    logic [31:0] data;
    logic [31:0] rdata;
    logic err;
    realtime release_time;
    realtime lead;
    bit performed;
    int served;
    int abandoned;
    served    = 0;
    abandoned = 0;
    for (int i = 0; i < 32; i++) begin
      data = $urandom;
      regacc(1'b0, A_ID, '0, "before the release sweep");
      rst_n = 1'b0;
      fork
        regacc_scan(1'b1, 'h020, data, captured);
        begin
          repeat (40 + i % 13) @(posedge tck);
          #(TCK_PERIOD * $urandom_range(0, 99) / 100.0);
          rst_n        = 1'b1;
          release_time = $realtime;
        end
      join
      #1;
      lead = release_time - update_time;
      model_reset_clk();
      u_bfm.idle(IDLE_AFTER_UPDATE);
      regacc_scan(1'b0, A_ID, '0, captured);
      apb(1'b0, 'h020, '0, rdata, err);
      performed = rdata !== model_word['h020];
      check(captured.addr == 'h020 >> 2 && captured.data == data, "sweep capture names another access");
      if (captured.result === RESULT_DONE) begin
        served++;
        check(performed, "RESULT 0 but the write was not performed");
        void'(model_access(1'b1, 'h020, data, 1'b1));
      end else if (captured.result === RESULT_ABANDONED) begin
        abandoned++;
        model_abandoned = 1'b1;
        check(!performed, "RESULT 3 but the write was performed");
      end else begin
        error($sformatf("sweep: RESULT %0d", captured.result));
      end
      if (-lead > 5 * TCK_PERIOD + 6 * CLK_PERIOD)
        check(captured.result === RESULT_DONE, $sformatf(
              "update %0.1f ns after the release not served", -lead));
      if (lead > 0)
        check(captured.result === RESULT_ABANDONED, $sformatf(
              "update %0.1f ns before the release not abandoned", lead));
      expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
      expect_valid = 1'b1;
      u_bfm.idle(IDLE_AFTER_UPDATE);
    end
    regacc(1'b0, A_ID, '0, "flush");
    $display("release sweep: %0d served, %0d abandoned", served, abandoned);
    check(served > 0 && abandoned > 0, "release sweep did not cover both outcomes");
  endtask

  // An access whose request is not yet up when a short clk reset starts: right
  // after Update-DR, and while the acknowledge of the access before it is still
  // high because clk is stopped. Either way the access was in flight at the
  // reset, so it reads RESULT 3 and is never performed.
  task automatic test_reset_before_request();
    regacc_t captured;
    int addr;
    logic [31:0] data;
    logic [31:0] first_data;
    for (int i = 0; i < 24; i++) begin
      addr = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
      data = $urandom;
      regacc(1'b0, A_ID, '0, "before a reset ahead of the request");
      regacc_scan(1'b1, addr, data, captured);
      check(captured === expect_next, "capture before a reset ahead of the request");
      // Reset and release both come right after the update edge, with the request already up
      #(0.5 + 0.25 * $urandom_range(0, 20));
      clk_reset($urandom_range(1, 3));
      u_bfm.idle(IDLE_AFTER_REPORT);
      regacc_scan(1'b0, A_ID, '0, captured);
      check(captured.result === RESULT_ABANDONED && captured.write && captured.addr == addr >> 2
            && captured.data == data, $sformatf(
            "reset %0d right after Update-DR: RESULT %0d for %03h", i, captured.result,
            captured.addr << 2));
      if (captured.result === RESULT_ABANDONED) model_abandoned = 1'b1;
      expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
      expect_valid = 1'b1;
      u_bfm.idle(IDLE_AFTER_UPDATE);
      apb_read_check(addr, "reset right after Update-DR");
    end

    for (int i = 0; i < 4; i++) begin
      addr       = 'h030 + 4 * (i % 2);
      first_data = $urandom;
      data       = $urandom;
      regacc(1'b0, A_ID, '0, "before clk stop");
      regacc_scan(1'b1, 'h038, first_data, captured);
      check(captured === expect_next, "capture before clk stop");
      expect_next = model_access(1'b1, 'h038, first_data, 1'b1);
      do @(posedge clk); while (!u_bridge.acknowledge_q);
      clk_run = 1'b0;
      u_bfm.idle(IDLE_AFTER_UPDATE);
      regacc_scan(1'b1, addr, data, captured);
      check(captured === expect_next, "capture with clk stopped");
      u_bfm.idle($urandom_range(0, 3));
      #(TCK_PERIOD * $urandom_range(0, 99) / 100.0);
      // A short reset, over before tck can raise the request
      rst_n   = 1'b0;
      clk_run = 1'b1;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #(CLK_PERIOD * $urandom_range(0, 99) / 100.0);
      rst_n = 1'b1;
      model_reset_clk();
      u_bfm.idle(IDLE_AFTER_REPORT);
      regacc_scan(1'b0, A_ID, '0, captured);
      check(captured.result === RESULT_ABANDONED && captured.write && captured.addr == addr >> 2
            && captured.data == data, $sformatf(
            "update with the old acknowledge high, then a reset: RESULT %0d for %03h",
            captured.result, captured.addr << 2));
      if (captured.result === RESULT_ABANDONED) model_abandoned = 1'b1;
      expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
      expect_valid = 1'b1;
      u_bfm.idle(IDLE_AFTER_UPDATE);
      apb_read_check(addr, "update with the old acknowledge high");
      apb_read_check('h038, "access before the clk stop");
    end
    regacc(1'b0, A_ID, '0, "flush");
  endtask

  // A clk reset in the last clk periods before the tck edge that takes a result.
  // The access was performed, so the capture is its own result or RESULT 3, and
  // the response that tck takes must not move under it.
  task automatic test_reset_at_take();
    regacc_t captured;
    regacc_t performed;
    int addr;
    logic [31:0] data;
    realtime lead;
    int takes;
    int abandons;
    takes    = 0;
    abandons = 0;
    for (int i = 0; i < 40; i++) begin
      addr = rw_addresses[$urandom_range(1, rw_addresses.size() - 1)];
      data = $urandom;
      regacc(1'b1, addr, data, "value before a reset at the take");
      regacc(1'b0, A_ID, '0, "flush before a reset at the take");
      lead = (i < 32) ? 0.1 + 0.1 * (i % 16) : 0.5 * CLK_PERIOD * (i - 30);
      regacc_scan(i % 2 == 1, addr, ~data, captured);
      check(captured === expect_next, "capture before a reset at the take");
      performed = model_access(i % 2 == 1, addr, ~data, 1'b1);
      do begin
        @(posedge tck);
        #0.1;
      end while (u_bridge.acknowledge_seen !== 1'b1);
      #(TCK_PERIOD - 0.1 - lead);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #(CLK_PERIOD * $urandom_range(0, 99) / 100.0);
      rst_n = 1'b1;
      model_reset_clk();
      u_bfm.idle(IDLE_AFTER_REPORT);
      regacc_scan(1'b0, A_ID, '0, captured);
      if (captured.result === RESULT_ABANDONED) begin
        abandons++;
        model_abandoned = 1'b1;
        check(captured.write === performed.write && captured.addr === performed.addr
              && captured.data === (performed.write ? performed.data : '0), $sformatf(
              "reset %0.2f ns before the take: RESULT 3 with %b/%03h/%08h", lead, captured.write,
              captured.addr << 2, captured.data));
      end else begin
        takes++;
        check(captured === performed, $sformatf(
              "reset %0.2f ns before the take: captured %0d/%08h, expected %0d/%08h or RESULT 3",
              lead, captured.result, captured.data, performed.result, performed.data));
      end
      expect_next  = model_access(1'b0, A_ID, '0, 1'b1);
      expect_valid = 1'b1;
      u_bfm.idle(IDLE_AFTER_UPDATE);
      apb_read_check(addr, "after a reset at the take");
    end
    regacc(1'b0, A_ID, '0, "flush");
    $display("reset at the take: %0d results taken, %0d abandoned, %0d taken as they changed", takes,
             abandons, late_responses);
  endtask

  initial begin
    errors       = 0;
    checks       = 0;
    jtag_accepts = 0;
    apb_accepts  = 0;
    late_responses = 0;
    run_bits     = '0;
    end_run      = 1'b0;
    enter_post   = 1'b0;
    sig_valid    = 1'b0;
    sig_interval = '0;
    sig_value    = '0;
    expect_valid = 1'b0;
    model_abandoned = 1'b0;
    apb_idle();

    for (int addr = 0; addr < 'h1000; addr += 4) if (is_rw(CFG, addr)) rw_addresses.push_back(addr);
    model_reset_clk();

    rst_n = 1'b0;
    #20;
    rst_n = 1'b1;
    u_bfm.reset_start();

    $display("TAP states");
    test_tap_states();
    $display("trst_n");
    test_trst();

    // Random TMS may have sent REGACC accesses, so both domains start again
    u_bfm.idle(20);
    clk_reset(3);
    u_bfm.reset_by_trst(20.0);
    u_bfm.move(1'b0);
    jtag_accepts = 0;
    apb_accepts  = 0;
    u_bfm.idle(20);
    $display("data registers");
    test_data_registers();
    $display("STATUS register");
    test_status_register();
    $display("register classes");
    test_register_classes();
    $display("start and lock");
    test_start_and_lock();
    $display("refused start flag");
    test_refused_flag();
    $display("busy capture");
    test_busy_capture();
    $display("APB and JTAG collisions");
    test_collisions();
    $display("JTAG under APB traffic");
    test_traffic();
    $display("TAP reset in mid-access");
    test_tap_reset();
    $display("clk reset at each handshake phase");
    test_clk_reset_phases();
    $display("update under clk reset");
    test_update_in_reset();
    $display("first access after a clk reset");
    test_access_after_reset();
    $display("clk stopped");
    test_clk_stopped();
    $display("clk reset before the request rises");
    test_reset_before_request();
    $display("clk reset at the take of a result");
    test_reset_at_take();

    errors += u_bfm.errors;
    checks += u_bfm.checks;
    $display("lb_tap_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

  initial begin
    #50ms;
    $display("time-out");
    $display("FAIL");
    $fatal(1);
  end

endmodule
