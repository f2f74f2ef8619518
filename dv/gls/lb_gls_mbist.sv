// Synthesized lb_mbist_top: the POST repairs memory 1, then traffic on every port. With
// +xreset=N the run ends N cycles after the reset and checks only that no control output is X.
module lb_gls_mbist;
  timeunit 1ns; timeprecision 10ps;

  // Default memory set and the fixed phase lengths of a run
  localparam integer NUM_MEMS = 3;
  localparam integer T_START = 2;
  localparam integer T_TAKE = 4;
  localparam integer T_PASS = 8;
  localparam integer T_ANALYSIS = 12;
  localparam integer T_GIVE = 2;
  localparam integer T_END = 2;
  localparam integer FN_READ_LAT = 3;

  // March C- has ten operations a word
  localparam integer MARCH_OPS = 10;

  // Traffic after the POST
  localparam integer RANDOM_CYCLES = 3000;
  localparam integer SEED = 20240;

  // Port layout of the flattened structs
  localparam integer FN_REQ_W = 82;
  localparam integer FN_RSP_W = 66;
  localparam integer SHADOW_WORDS = 2048 + 256 + 64;

  // Stuck-at-1 cells of memory 1 (word, columns). Row 40 needs a spare row, and column 5,
  // failing in rows 5 and 33, needs a spare IO.
  localparam integer FAULT_WORD_A = 20;
  localparam integer FAULT_WORD_B = 132;
  localparam integer FAULT_WORD_C = 160;
  localparam [33:0] FAULT_COLS_A = 34'h0_0000_0020;
  localparam [33:0] FAULT_COLS_B = 34'h0_0000_0020;
  localparam [33:0] FAULT_COLS_C = 34'h0_0000_0007;
  localparam integer REPAIR_ROW = 40;
  localparam integer REPAIR_COLUMN = 5;

  // Register addresses
  localparam [11:0] ADDR_CTRL = 12'h000;
  localparam [11:0] ADDR_STATUS = 12'h004;
  localparam [11:0] ADDR_RESULT = 12'h008;
  localparam [11:0] ADDR_SPARE_FAIL = 12'h00C;
  localparam [11:0] ADDR_FAIL_MAP = 12'h010;
  localparam [11:0] ADDR_CONFIG = 12'h014;
  localparam [11:0] ADDR_LOG_COUNT = 12'h080;
  localparam [11:0] ADDR_LOG_SEL = 12'h084;
  localparam [11:0] ADDR_LOG_TAG = 12'h088;
  localparam [11:0] ADDR_LOG_ADDR = 12'h08C;
  localparam [11:0] ADDR_LOG_FAIL = 12'h090;
  localparam [11:0] ADDR_REC_SEL = 12'h0A0;
  localparam [11:0] ADDR_REC_VALID = 12'h0A4;
  localparam [11:0] ADDR_REC_ROW01 = 12'h0A8;
  localparam [11:0] ADDR_REC_ROW23 = 12'h0AC;
  localparam [11:0] ADDR_REC_IO = 12'h0B0;

  reg                             clk;
  reg                             rst_n;
  reg     [         NUM_MEMS-1:0] fn_rst_n;
  reg     [                 53:0] apb_req;
  wire    [                 33:0] apb_rsp;
  reg                             start;
  wire                            busy;
  wire                            irq;
  reg     [NUM_MEMS*FN_REQ_W-1:0] fn_req;
  wire    [NUM_MEMS*FN_RSP_W-1:0] fn_rsp;

  integer                         cycle;
  integer                         errors;
  integer                         unknown;
  integer                         unknown_before;
  integer                         checked;
  reg                             reset_seen;
  integer                         seed;
  integer                         xreset_cycles;

  // Run and port state
  integer                         release_cycle;
  integer                         post_length;
  integer                         busy_first;
  integer                         busy_last;
  integer                         busy_cycles;
  reg                             traffic_on;
  integer                         traffic_cycles;
  integer                         next_address   [    NUM_MEMS];
  integer                         reads_checked;
  integer                         writes_taken;

  // Testbench memories and expected read returns
  reg     [                 63:0] shadow         [SHADOW_WORDS];
  reg                             expect_valid   [  NUM_MEMS*8];
  reg     [                 63:0] expect_data    [  NUM_MEMS*8];

  lb_mbist_top dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .fn_rst_n(fn_rst_n),
      .apb_req (apb_req),
      .apb_rsp (apb_rsp),
      .start   (start),
      .busy    (busy),
      .irq     (irq),
      .fn_req  (fn_req),
      .fn_rsp  (fn_rsp)
  );

  // Geometry
  function integer addr_bits(input integer m);
    addr_bits = (m == 0) ? 11 : (m == 1) ? 8 : 6;
  endfunction

  function integer data_bits(input integer m);
    data_bits = (m == 0) ? 39 : (m == 1) ? 32 : 21;
  endfunction

  function integer spare_rows(input integer m);
    spare_rows = (m == 2) ? 0 : 2;
  endfunction

  function integer col_bits(input integer m);
    col_bits = (m == 0) ? 3 : (m == 1) ? 2 : 1;
  endfunction

  function integer shadow_base(input integer m);
    shadow_base = (m == 0) ? 0 : (m == 1) ? 2048 : 2304;
  endfunction

  function [63:0] data_mask(input integer m);
    data_mask = (64'd1 << data_bits(m)) - 64'd1;
  endfunction

  // Run length of the POST, memory 1 with a verify pass
  function integer memory_cycles(input integer m, input integer verify);
    integer words;
    words = 1 << addr_bits(m);
    memory_cycles = T_TAKE + MARCH_OPS * words + T_ANALYSIS + T_GIVE;
    if (spare_rows(m) > 0) memory_cycles += MARCH_OPS * (spare_rows(m) << col_bits(m)) + T_PASS;
    if (verify) memory_cycles += MARCH_OPS * words + T_PASS;
  endfunction

  // Column placement of memory 1 with column REPAIR_COLUMN named: data bit d goes to the
  // (d + 1)-th column that is not named, and the unused columns hold zero
  function [33:0] placed_word(input [63:0] data);
    integer d;
    integer column;
    placed_word = 34'h0;
    column = 0;
    for (d = 0; d < 32; d = d + 1) begin
      if (column == REPAIR_COLUMN) column = column + 1;
      placed_word[column] = data[d];
      column = column + 1;
    end
  endfunction

  // Port fields
  function ready_of(input integer m);
    ready_of = fn_rsp[m*FN_RSP_W+65];
  endfunction

  function rvalid_of(input integer m);
    rvalid_of = fn_rsp[m*FN_RSP_W+64];
  endfunction

  function [63:0] rdata_of(input integer m);
    rdata_of = fn_rsp[m*FN_RSP_W+:64];
  endfunction

  task automatic fail(input [8*96-1:0] message);
    errors = errors + 1;
    if (errors <= 20) $display("cycle %0d: %0s", cycle, message);
  endtask

  // 600 MHz
  initial clk = 1'b0;
  always #(0.84ns) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Progress, since a gate-level POST takes minutes
  always @(posedge clk) begin
    if (cycle > 0 && cycle % 2000 == 0) $display("cycle %0d", cycle);
  end

  // Control outputs, every falling edge. Before the reset they must show X, or the run did
  // not start from X, and from the reset on they must be known.
  always @(negedge clk) begin : control_check
    integer m;
    reg [2*NUM_MEMS-1:0] handshake;
    for (m = 0; m < NUM_MEMS; m = m + 1) begin
      handshake[2*m+:2] = {ready_of(m), rvalid_of(m)};
    end
    if (!reset_seen) begin
      if ((^{busy, irq, apb_rsp, handshake}) === 1'bx) unknown_before = unknown_before + 1;
    end else begin
      checked = checked + 1;
      if ((^{busy, irq, apb_rsp, handshake}) === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display(
              "cycle %0d: unknown output busy %b irq %b apb_rsp %b ready/rvalid %b",
              cycle,
              busy,
              irq,
              apb_rsp,
              handshake
          );
      end
    end
  end

  // Run length and the POST hold on every functional port
  always @(negedge clk) begin : run_check
    integer m;
    if (release_cycle >= 0) begin
      if (busy === 1'b1) begin
        if (busy_first < 0) busy_first = cycle;
        busy_last   = cycle;
        busy_cycles = busy_cycles + 1;
      end
      // The hold falls in the first idle cycle e and reaches ready through the collar's
      // synchronizer, so ready is low through e + 2 and high in e + 3
      for (m = 0; m < NUM_MEMS; m = m + 1) begin
        if (busy_last < 0 || cycle <= busy_last + 3) begin
          if (ready_of(m) !== 1'b0) fail("ready high before e + 3 after the POST");
        end else if (cycle == busy_last + 4 && busy !== 1'b1) begin
          if (ready_of(m) !== 1'b1) fail("ready low in e + 3 after the POST");
        end
      end
    end
  end

  // Functional traffic, driven a little after each rising edge. Every memory first gets a
  // write to each word, then a random mix of reads and writes, half of them on a few words
  // around the repaired cells. Address bits above the memory's own are random.
  always @(posedge clk) begin : traffic
    integer m;
    integer words;
    integer address;
    integer slot;
    reg valid;
    reg write;
    reg [63:0] data;
    reg [15:0] high_bits;
    #(0.3ns);
    for (m = 0; m < NUM_MEMS; m = m + 1) begin
      words = 1 << addr_bits(m);
      valid = 1'b0;
      write = 1'b0;
      address = 0;
      data = {$random(seed), $random(seed)};
      high_bits = $random(seed);
      if (traffic_on && next_address[m] < words) begin
        valid   = 1'b1;
        write   = 1'b1;
        address = next_address[m];
      end else if (traffic_on && traffic_cycles < RANDOM_CYCLES) begin
        valid = ($random(seed) & 3) != 0;
        write = $random(seed) & 1;
        if ($random(seed) & 1) begin
          address = $unsigned($random(seed)) % words;
        end else if (m == 1) begin
          case ($unsigned(
              $random(seed)
          ) % 6)
            0: address = FAULT_WORD_A;
            1: address = FAULT_WORD_B;
            2: address = FAULT_WORD_C + ($unsigned($random(seed)) % 4);
            3: address = FAULT_WORD_A + 1;
            4: address = 4 * REPAIR_ROW - 1;
            default: address = words - 1;
          endcase
        end else begin
          address = $unsigned($random(seed)) % 4;
        end
      end
      fn_req[m*FN_REQ_W+:FN_REQ_W] = {
        valid, write, (high_bits << addr_bits(m)) | address[15:0], data
      };

      // Taken in this cycle
      if (valid && ready_of(m) === 1'b1) begin
        if (write) begin
          shadow[shadow_base(m)+address] = data & data_mask(m);
          writes_taken = writes_taken + 1;
          if (next_address[m] < words) next_address[m] = next_address[m] + 1;
        end else begin
          slot = m * 8 + (cycle + FN_READ_LAT) % 8;
          expect_valid[slot] = 1'b1;
          expect_data[slot] = shadow[shadow_base(m)+address];
        end
      end
    end
    if (traffic_on && next_address[0] >= 2048) traffic_cycles = traffic_cycles + 1;
  end

  // Read returns, exactly FN_READ_LAT cycles after acceptance and in no other cycle
  always @(negedge clk) begin : read_check
    integer m;
    integer slot;
    if (traffic_on) begin
      for (m = 0; m < NUM_MEMS; m = m + 1) begin
        slot = m * 8 + cycle % 8;
        if (expect_valid[slot]) begin
          if (rvalid_of(m) !== 1'b1) begin
            fail("read not answered");
          end else if (rdata_of(m) !== expect_data[slot]) begin
            fail("read data mismatch");
            $display("  memory %0d read %h, expected %h", m, rdata_of(m), expect_data[slot]);
          end
          reads_checked = reads_checked + 1;
          expect_valid[slot] = 1'b0;
        end else if (rvalid_of(m) !== 1'b0) begin
          fail("rvalid without a read");
        end
      end
    end
  end

  // APB, setup and access phase, read data taken in the access phase
  task automatic apb_access(input write, input [11:0] address, input [31:0] wdata,
                            output [31:0] rdata);
    @(posedge clk);
    #(0.3ns);
    apb_req = {1'b1, 1'b0, write, 3'b000, address, wdata, 4'hF};
    @(posedge clk);
    #(0.3ns);
    apb_req[52] = 1'b1;
    @(negedge clk);
    rdata = apb_rsp[33:2];
    if (apb_rsp[1:0] !== 2'b10) fail("APB access not completed cleanly");
    @(posedge clk);
    #(0.3ns);
    apb_req = 54'h0;
  endtask

  task automatic apb_write(input [11:0] address, input [31:0] wdata);
    reg [31:0] ignored;
    apb_access(1'b1, address, wdata, ignored);
  endtask

  task automatic apb_check(input [11:0] address, input [31:0] expected, input [8*16-1:0] name);
    reg [31:0] data;
    apb_access(1'b0, address, 32'h0, data);
    if (data !== expected) begin
      errors = errors + 1;
      $display("cycle %0d: %0s reads %h, expected %h", cycle, name, data, expected);
    end
  endtask

  // Fail log entry: memory 1, raw pass, solid background, operation 0
  task automatic log_check(input integer entry, input integer element, input integer address,
                           input [33:0] fail_vector);
    apb_write(ADDR_LOG_SEL, entry);
    apb_check(ADDR_LOG_TAG, (element << 12) | (1 << 4) | 1, "LOG_TAG");
    apb_check(ADDR_LOG_ADDR, address, "LOG_ADDR");
    apb_check(ADDR_LOG_FAIL, fail_vector[31:0], "LOG_FAIL[0]");
    apb_check(ADDR_LOG_FAIL + 4, {30'h0, fail_vector[33:32]}, "LOG_FAIL[1]");
    apb_check(ADDR_LOG_FAIL + 8, 32'h0, "LOG_FAIL[2]");
  endtask

  // Macro contents after the traffic
  task automatic macro_check;
    integer address;
    integer misplaced;
    reg [33:0] expected;
    misplaced = 0;
    for (address = 0; address < 2048; address = address + 1) begin
      if (dut.\g_collar[0].u_collar.u_macro.g_macro.g_2048x39.u_macro .model.array[address]
          !== shadow[address][38:0])
        misplaced = misplaced + 1;
    end
    for (address = 0; address < 256; address = address + 1) begin
      // The replaced row keeps the zeros of the raw pass's last write
      expected = (address >> 2 == REPAIR_ROW) ? 34'h0 : placed_word(shadow[2048+address]);
      if (dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.array[address]
          !== expected)
        misplaced = misplaced + 1;
    end
    for (address = 0; address < 64; address = address + 1) begin
      if (dut.\g_collar[2].u_collar.u_macro.g_macro.g_64x21.u_macro .model.array[address]
          !== shadow[2304+address][20:0])
        misplaced = misplaced + 1;
    end
    if (misplaced > 0) begin
      errors = errors + 1;
      $display("%0d macro words differ from the column placement of the record", misplaced);
    end
  endtask

  initial begin : main
    integer m;
    integer k;
    reg [31:0] data;

    // Inputs known from time 0 except the resets, which start at X
    rst_n = 1'bx;
    fn_rst_n = {NUM_MEMS{1'bx}};
    apb_req = 54'h0;
    start = 1'b0;
    fn_req = {NUM_MEMS * FN_REQ_W{1'b0}};
    cycle = 0;
    errors = 0;
    unknown = 0;
    unknown_before = 0;
    checked = 0;
    reset_seen = 1'b0;
    seed = SEED;
    if (!$value$plusargs("xreset=%d", xreset_cycles)) xreset_cycles = 0;
    release_cycle = -1;
    post_length = T_START + memory_cycles(0, 0) + memory_cycles(1, 1) + memory_cycles(2, 0) + T_END;
    busy_first = -1;
    busy_last = -1;
    busy_cycles = 0;
    traffic_on = 1'b0;
    traffic_cycles = 0;
    reads_checked = 0;
    writes_taken = 0;
    for (m = 0; m < NUM_MEMS; m = m + 1) next_address[m] = 0;
    for (k = 0; k < NUM_MEMS * 8; k = k + 1) expect_valid[k] = 1'b0;

    // Faults of memory 1
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_mask[FAULT_WORD_A] =
        FAULT_COLS_A;
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_value[FAULT_WORD_A] =
        FAULT_COLS_A;
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_mask[FAULT_WORD_B] =
        FAULT_COLS_B;
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_value[FAULT_WORD_B] =
        FAULT_COLS_B;
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_mask[FAULT_WORD_C] =
        FAULT_COLS_C;
    dut.\g_collar[1].u_collar.u_macro.g_macro.g_256x34.u_macro .model.stuck_value[FAULT_WORD_C] =
        FAULT_COLS_C;

    // Reset, both sides together. The release a little after the edge of cycle s makes s
    // the POST's start cycle.
    repeat (3) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b0;
    fn_rst_n = {NUM_MEMS{1'b0}};
    reset_seen = 1'b1;
    repeat (4) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    fn_rst_n = {NUM_MEMS{1'b1}};
    release_cycle = cycle;

    // From X, every control output known through the reset, the POST start and an APB read
    if (xreset_cycles > 0) begin
      repeat (8) @(posedge clk);
      apb_check(ADDR_CONFIG, 32'h0000_2713, "CONFIG");
      while (cycle < release_cycle + xreset_cycles) @(posedge clk);
      @(negedge clk);
      $display("%0d cycles with an unknown control output before the reset", unknown_before);
      $display("%0d cycles checked from the reset on, %0d with an unknown control output", checked,
               unknown);
      if (errors == 0 && unknown == 0 && unknown_before > 0 && busy_first == release_cycle + 1)
        $display("PASS");
      else $display("FAIL");
      $finish(0);
    end

    // POST
    wait (busy_first >= 0);
    wait (busy_last >= 0 && busy === 1'b0);
    @(negedge clk);
    @(negedge clk);
    $display("POST: busy in cycles s + %0d to s + %0d, %0d cycles, formula %0d",
             busy_first - release_cycle, busy_last - release_cycle, busy_cycles, post_length);
    if (busy_first != release_cycle + 1 || busy_last != release_cycle + post_length
        || busy_cycles != post_length) begin
      errors = errors + 1;
      $display("POST length differs from the formula");
    end

    // Traffic runs while the results are read
    traffic_on = 1'b1;

    apb_check(ADDR_STATUS, 32'h0000_0006, "STATUS");
    apb_check(ADDR_RESULT, 32'h0000_0019, "RESULT");
    apb_check(ADDR_SPARE_FAIL, 32'h0, "SPARE_FAIL");
    apb_check(ADDR_FAIL_MAP, 32'h0000_0200, "FAIL_MAP");
    apb_check(ADDR_CONFIG, 32'h0000_2713, "CONFIG");

    // Nine failing reads in the raw pass of memory 1, three per faulty word
    apb_check(ADDR_LOG_COUNT, 32'h0001_0008, "LOG_COUNT");
    log_check(0, 1, FAULT_WORD_A, FAULT_COLS_A);
    log_check(1, 1, FAULT_WORD_B, FAULT_COLS_B);
    log_check(2, 1, FAULT_WORD_C, FAULT_COLS_C);
    log_check(3, 3, FAULT_WORD_C, FAULT_COLS_C);
    log_check(4, 3, FAULT_WORD_B, FAULT_COLS_B);
    log_check(5, 3, FAULT_WORD_A, FAULT_COLS_A);
    log_check(6, 5, FAULT_WORD_A, FAULT_COLS_A);
    log_check(7, 5, FAULT_WORD_B, FAULT_COLS_B);

    // Record of memory 1: spare row 0 for row 40, spare IO 0 for column 5
    for (m = 0; m < NUM_MEMS; m = m + 1) begin
      apb_write(ADDR_REC_SEL, m);
      apb_check(ADDR_REC_VALID, (m == 1) ? 32'h0000_0101 : 32'h0, "REC_VALID");
      apb_check(ADDR_REC_ROW01, (m == 1) ? REPAIR_ROW : 32'h0, "REC_ROW01");
      apb_check(ADDR_REC_ROW23, 32'h0, "REC_ROW23");
      apb_check(ADDR_REC_IO, (m == 1) ? REPAIR_COLUMN : 32'h0, "REC_IO");
    end

    // DONE raises irq once it is enabled
    if (irq !== 1'b0) fail("irq high with IRQ_EN clear");
    apb_write(ADDR_CTRL, 32'h0000_0100);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with DONE and IRQ_EN set");
    apb_write(ADDR_STATUS, 32'h0000_0002);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high after DONE was cleared");

    wait (traffic_cycles >= RANDOM_CYCLES);
    repeat (FN_READ_LAT + 2) @(negedge clk);
    traffic_on = 1'b0;
    macro_check();

    $display("%0d writes and %0d reads checked", writes_taken, reads_checked);
    $display("%0d cycles checked from the reset on, %0d with an unknown control output", checked,
             unknown);
    if (errors == 0 && unknown == 0 && reads_checked > 1000) $display("PASS");
    else $display("FAIL");
    $finish(0);
  end

  // Watchdog
  initial begin
    #(60000 * 1.68ns);
    $display("watchdog: cycle %0d", cycle);
    $display("FAIL");
    $finish(0);
  end

endmodule
