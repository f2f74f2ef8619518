// Register file with an APB4 slave and, in the manufacturing build, a second
// port for JTAG. Every APB access completes in its access phase, so read data
// and error are combinational from the registers and an address and one-hot
// word select that were registered in the cycle before the access. A JTAG
// access is served in a cycle with no APB access phase, chosen one cycle ahead
// from the APB setup phase, and then goes through the same decode and rules.
// While a run is busy only CTRL can be written, and a START write is taken
// only when lb_seq says it can win.
module lb_acc
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    parameter type apb_req_t = lb_pkg::apb_req_t,
    parameter type apb_rsp_t = lb_pkg::apb_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // pprot is ignored because every register is open to every access type
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp,

    output lb_prog_t   prog,
    input  lb_status_t status,
    input  logic       busy,

    output logic apb_start,
    input  logic apb_start_ok,
    output logic clear_done,
    output logic clear_missed,
    output logic irq_enable,

    // JTAG access port (manufacturing build)
    input  logic                  jtag_valid,
    input  logic                  jtag_write,
    input  logic [APB_ADDR_W-1:2] jtag_addr,
    input  logic [APB_DATA_W-1:0] jtag_wdata,
    output logic                  jtag_done,
    output logic                  jtag_error,
    output logic [APB_DATA_W-1:0] jtag_rdata,
    output logic                  jtag_start,
    input  logic                  jtag_start_ok,

    // Interval signatures (manufacturing build)
    input logic                  sig_valid,
    input logic [INTERVAL_W-1:0] sig_interval,
    input logic [    MISR_W-1:0] sig_value
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHIFT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_EN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED01 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED23 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_EXIT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GNT_TIMEOUT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY_DELAY = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMER_PRESCALE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMER_PERIOD = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMP_MASK = 12'h044;

  // Table regions, selected by the address bits above the table index
  localparam logic [5:0] REGION_SEED = 6'b000100;  // 0x100, 8 bytes per interval
  localparam logic [6:0] REGION_HOLD_SEED = 7'b0001010;  // 0x140, 4 bytes per interval
  localparam logic [6:0] REGION_XMASK = 7'b0001011;  // 0x160, 4 bytes per interval
  localparam logic [5:0] REGION_WPLANE = 6'b000110;  // 0x180, 16 bytes per set
  localparam logic [5:0] REGION_GOLDEN = 6'b001000;  // 0x200, 8 bytes per interval
  localparam logic [5:0] REGION_SIG = 6'b001100;  // 0x300, 8 bytes per interval

  // ID register
  localparam logic [15:0] ID_MAGIC = 16'h4C42;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_PERIOD_EN = 1;
  localparam int unsigned CTRL_IRQ_EN = 2;

  // STATUS W1C bits
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_MISSED_TICK = 7;

  // MODE bits
  localparam int unsigned MODE_COMPRESSED = 0;

  // Request fields
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic     [   APB_ADDR_W-1:0]             paddr;
  logic     [   APB_DATA_W-1:0]             pwdata;
  logic     [       STRB_W-1:0]             pstrb;
  logic                                     transfer;

  // Selected access, APB or JTAG
  logic                                     jtag_slot;
  logic                                     jtag_slot_next;
  logic     [   APB_ADDR_W-1:0]             addr_next;
  logic     [   APB_ADDR_W-1:0]             addr_q;
  logic                                     access;
  logic                                     write;
  logic     [   APB_ADDR_W-1:0]             addr;
  logic     [   APB_DATA_W-1:0]             wdata;
  logic     [       STRB_W-1:0]             strb;
  logic                                     start_ok;

  // Decode
  logic     [   INTERVAL_W-1:0]             interval_index;
  logic     [       WSET_W-1:0]             wset_index;
  logic     [              1:0]             plane_index;
  logic                                     upper_word;
  logic                                     mapped;
  logic     [   APB_DATA_W-1:0]             read_word;

  // Write path
  logic     [   APB_DATA_W-1:0]             strobe_mask;
  logic     [   APB_DATA_W-1:0]             write_word;
  logic                                     start_request;
  logic                                     write_locked;
  logic                                     start_refused;
  logic                                     access_error;
  logic                                     write_accept;

  // Registers
  lb_prog_t                                 prog_q;
  logic                                     irq_enable_q;
  logic     [NUM_INTERVALS-1:0][MISR_W-1:0] signature;

  assign psel     = apb_req.psel;
  assign penable  = apb_req.penable;
  assign pwrite   = apb_req.pwrite;
  assign paddr    = apb_req.paddr;
  assign pwdata   = apb_req.pwdata;
  assign pstrb    = apb_req.pstrb;

  // The slave holds pready low in reset, so no transfer completes then.
  assign transfer = psel && penable && rst_n;

  // JTAG slot. An APB access phase always follows a setup phase, so a cycle
  // after one without setup is free, and the JTAG port gets it. The START
  // request is a flop for the same cycle, as lb_seq needs.
  if (CFG.mfg) begin : g_jtag_slot
    logic apb_setup;
    logic jtag_slot_q;
    logic jtag_start_q;
    logic slot_next;

    assign apb_setup = psel && !penable;
    assign slot_next = jtag_valid && !jtag_slot_q && !apb_setup;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jtag_slot_q  <= 1'b0;
        jtag_start_q <= 1'b0;
      end else begin
        jtag_slot_q <= slot_next;
        jtag_start_q <= slot_next && jtag_write && ({jtag_addr, 2'b00} == ADDR_CTRL)
            && jtag_wdata[CTRL_START];
      end
    end

    assign jtag_slot      = jtag_slot_q;
    assign jtag_slot_next = slot_next;
    assign jtag_start     = jtag_start_q;
  end else begin : g_no_jtag_slot
    assign jtag_slot      = 1'b0;
    assign jtag_slot_next = 1'b0;
    assign jtag_start     = 1'b0;
  end

  // Access address, one cycle ahead. APB holds paddr from the setup phase
  // through the access phase, and the JTAG address is held while the slot is
  // pending, so the decode can start at a flop. The flop has no reset because
  // a setup phase may fall in the last cycle of a reset.
  assign addr_next = jtag_slot_next ? {jtag_addr, 2'b00} : paddr;

  always_ff @(posedge clk) begin
    addr_q <= addr_next;
  end

  assign access         = transfer || jtag_slot;
  assign write          = jtag_slot ? jtag_write : pwrite;
  assign addr           = addr_q;
  assign wdata          = jtag_slot ? jtag_wdata : pwdata;
  assign strb           = jtag_slot ? '1 : pstrb;
  assign start_ok       = jtag_slot ? jtag_start_ok : apb_start_ok;

  assign interval_index = addr[5:3];
  assign wset_index     = addr[5:4];
  assign plane_index    = addr[3:2];
  assign upper_word     = addr[2];

  // Read view. Every mapped word has an entry in read_words, and read_sel_q
  // holds the one-hot match of the next access address, taken in the same
  // cycle as addr_q. The read data is then an AND-OR of register bits with one
  // flop per word, with no address decode after the clock edge. The flops have
  // no reset for the same reason as addr_q.
  localparam int unsigned READ_CTRL = 0;
  localparam int unsigned READ_STATUS = 1;
  localparam int unsigned READ_ID = 2;
  localparam int unsigned READ_SHIFT = 3;
  localparam int unsigned READ_WINDOW = 4;
  localparam int unsigned READ_COUNT = 5;
  localparam int unsigned READ_HOLD = 6;
  localparam int unsigned READ_HOLD_EN = 7;
  localparam int unsigned READ_SCHED01 = 8;
  localparam int unsigned READ_SCHED23 = 9;
  localparam int unsigned READ_EXIT = 10;
  localparam int unsigned READ_GNT_TIMEOUT = 11;
  localparam int unsigned READ_RETRY_DELAY = 12;
  localparam int unsigned READ_TIMER_PRESCALE = 13;
  localparam int unsigned READ_TIMER_PERIOD = 14;
  localparam int unsigned READ_MODE = 15;
  localparam int unsigned READ_COMP_MASK = 16;
  localparam int unsigned READ_SEED = 17;  // two words per interval
  localparam int unsigned READ_HOLD_SEED = READ_SEED + 2 * NUM_INTERVALS;
  localparam int unsigned READ_XMASK = READ_HOLD_SEED + NUM_INTERVALS;
  localparam int unsigned READ_WPLANE = READ_XMASK + NUM_INTERVALS;  // one word per plane
  localparam int unsigned READ_GOLDEN = READ_WPLANE + WCODE_W * NUM_WSETS;
  localparam int unsigned READ_SIG = READ_GOLDEN + 2 * NUM_INTERVALS;
  localparam int unsigned NUM_READ = READ_SIG + 2 * NUM_INTERVALS;

  localparam logic [READ_SEED-1:0][APB_ADDR_W-1:0] NAMED_ADDR = {
    ADDR_COMP_MASK,
    ADDR_MODE,
    ADDR_TIMER_PERIOD,
    ADDR_TIMER_PRESCALE,
    ADDR_RETRY_DELAY,
    ADDR_GNT_TIMEOUT,
    ADDR_EXIT,
    ADDR_SCHED23,
    ADDR_SCHED01,
    ADDR_HOLD_EN,
    ADDR_HOLD,
    ADDR_COUNT,
    ADDR_WINDOW,
    ADDR_SHIFT,
    ADDR_ID,
    ADDR_STATUS,
    ADDR_CTRL
  };

  // Address of read word index. Table words lie at 4-byte steps from the
  // region base; a weight set takes 16 bytes, of which the last word is free.
  function automatic logic [APB_ADDR_W-1:0] read_address(int unsigned index);
    if (index < READ_SEED) begin
      return NAMED_ADDR[index];
    end else if (index < READ_HOLD_SEED) begin
      return {REGION_SEED, 6'd0} + APB_ADDR_W'(4 * (index - READ_SEED));
    end else if (index < READ_XMASK) begin
      return {REGION_HOLD_SEED, 5'd0} + APB_ADDR_W'(4 * (index - READ_HOLD_SEED));
    end else if (index < READ_WPLANE) begin
      return {REGION_XMASK, 5'd0} + APB_ADDR_W'(4 * (index - READ_XMASK));
    end else if (index < READ_GOLDEN) begin
      return {REGION_WPLANE, 6'd0} + APB_ADDR_W'(16 * ((index - READ_WPLANE) / WCODE_W))
          + APB_ADDR_W'(4 * ((index - READ_WPLANE) % WCODE_W));
    end else if (index < READ_SIG) begin
      return {REGION_GOLDEN, 6'd0} + APB_ADDR_W'(4 * (index - READ_GOLDEN));
    end else begin
      return {REGION_SIG, 6'd0} + APB_ADDR_W'(4 * (index - READ_SIG));
    end
  endfunction

  // MODE, COMP_MASK and the signatures exist in the manufacturing build only.
  function automatic logic read_present(int unsigned index);
    if (index == READ_MODE || index == READ_COMP_MASK || index >= READ_SIG) begin
      return CFG.mfg;
    end
    return 1'b1;
  endfunction

  logic [NUM_READ-1:0]                 read_sel_next;
  logic [NUM_READ-1:0]                 read_sel_q;
  logic [NUM_READ-1:0][APB_DATA_W-1:0] read_words;

  for (genvar index = 0; index < NUM_READ; index++) begin : g_read_sel
    localparam logic [APB_ADDR_W-1:0] WORD_ADDR = read_address(index);
    localparam logic WORD_PRESENT = read_present(index);
    assign read_sel_next[index] = WORD_PRESENT && addr_next == WORD_ADDR;
  end

  always_ff @(posedge clk) begin
    read_sel_q <= read_sel_next;
  end

  always_comb begin
    read_words                             = '0;

    read_words[READ_CTRL][CTRL_PERIOD_EN]  = prog_q.period_enable;
    read_words[READ_CTRL][CTRL_IRQ_EN]     = irq_enable_q;

    read_words[READ_STATUS][0]             = status.busy;
    read_words[READ_STATUS][1]             = status.done;
    read_words[READ_STATUS][2]             = status.pass;
    read_words[READ_STATUS][3]             = status.fail;
    read_words[READ_STATUS][4]             = status.aborted;
    read_words[READ_STATUS][5]             = status.timeout;
    read_words[READ_STATUS][6]             = status.lock;
    read_words[READ_STATUS][7]             = status.missed_tick;
    read_words[READ_STATUS][8]             = status.post_pending;
    read_words[READ_STATUS][10:9]          = status.source;
    read_words[READ_STATUS][15:12]         = status.err;
    read_words[READ_STATUS][23:16]         = status.fail_map;

    read_words[READ_ID][31:16]             = ID_MAGIC;
    read_words[READ_ID][15:8]              = ID_VERSION;
    read_words[READ_ID][0]                 = CFG.mfg;

    read_words[READ_SHIFT][8:0]            = prog_q.shift_len;
    read_words[READ_SHIFT][20:16]          = prog_q.shift_div;

    read_words[READ_WINDOW][7:0]           = prog_q.window;
    read_words[READ_WINDOW][9:8]           = prog_q.core_pulses;
    read_words[READ_WINDOW][11:10]         = prog_q.half_pulses;
    read_words[READ_WINDOW][15:12]         = prog_q.stagger;
    read_words[READ_WINDOW][19:16]         = prog_q.se_lead;
    read_words[READ_WINDOW][23:20]         = prog_q.se_trail;
    read_words[READ_WINDOW][27:24]         = prog_q.se_settle;
    read_words[READ_WINDOW][31:28]         = prog_q.so_release;

    read_words[READ_COUNT][15:0]           = prog_q.patterns;
    read_words[READ_COUNT][19:16]          = prog_q.intervals;

    read_words[READ_HOLD][3:0]             = prog_q.hold_density;
    read_words[READ_HOLD_EN]               = prog_q.hold_enable;
    read_words[READ_SCHED01]               = {prog_q.run_length[1], prog_q.run_length[0]};
    read_words[READ_SCHED23]               = {prog_q.run_length[3], prog_q.run_length[2]};

    read_words[READ_EXIT][7:0]             = prog_q.rereset;
    read_words[READ_EXIT][15:8]            = prog_q.iso_hold;

    read_words[READ_GNT_TIMEOUT][23:0]     = prog_q.grant_timeout;
    read_words[READ_RETRY_DELAY][23:0]     = prog_q.retry_delay;
    read_words[READ_TIMER_PRESCALE][15:0]  = prog_q.timer_prescale;
    read_words[READ_TIMER_PERIOD]          = prog_q.timer_period;

    read_words[READ_MODE][MODE_COMPRESSED] = prog_q.compressed;
    read_words[READ_COMP_MASK]             = prog_q.compactor_mask;

    for (int unsigned n = 0; n < NUM_INTERVALS; n++) begin
      read_words[READ_SEED+2*n]          = prog_q.seed[n][31:0];
      read_words[READ_SEED+2*n+1]        = prog_q.seed[n][63:32];
      read_words[READ_HOLD_SEED+n][15:0] = prog_q.hold_seed[n];
      read_words[READ_XMASK+n]           = prog_q.x_mask[n];
      read_words[READ_GOLDEN+2*n]        = prog_q.golden[n][31:0];
      read_words[READ_GOLDEN+2*n+1]      = prog_q.golden[n][63:32];
      read_words[READ_SIG+2*n]           = signature[n][31:0];
      read_words[READ_SIG+2*n+1]         = signature[n][63:32];
    end

    for (int unsigned set = 0; set < NUM_WSETS; set++) begin
      for (int unsigned plane = 0; plane < WCODE_W; plane++) begin
        read_words[READ_WPLANE+WCODE_W*set+plane] = prog_q.weight_plane[set][plane];
      end
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned index = 0; index < NUM_READ; index++) begin
      read_word = read_word | (read_words[index] & {APB_DATA_W{read_sel_q[index]}});
    end
  end

  assign mapped = |read_sel_q;

  // Byte strobes
  for (genvar byte_index = 0; byte_index < STRB_W; byte_index++) begin : g_strobe
    assign strobe_mask[8*byte_index+:8] = {8{strb[byte_index]}};
  end

  assign write_word = (read_word & ~strobe_mask) | (wdata & strobe_mask);

  // Access errors
  assign start_request = addr == ADDR_CTRL && write && strb[0] && wdata[CTRL_START];
  assign write_locked = write && busy && addr != ADDR_CTRL;
  assign start_refused = start_request && !start_ok;
  assign access_error = !mapped || write_locked || start_refused;
  assign write_accept = access && write && !access_error;

  // Run control strobes
  assign apb_start = write_accept && start_request && !jtag_slot;
  assign clear_done = write_accept && addr == ADDR_STATUS && strb[0] && wdata[STATUS_DONE];
  assign clear_missed = write_accept && addr == ADDR_STATUS && strb[0] && wdata[STATUS_MISSED_TICK];

  // Program registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_q       <= CFG.post;
      irq_enable_q <= 1'b0;
    end else begin
      // The field build has no MODE register, so these keep their POST values.
      if (!CFG.mfg) begin
        prog_q.compressed     <= CFG.post.compressed;
        prog_q.compactor_mask <= CFG.post.compactor_mask;
      end

      if (write_accept) begin
        unique case (addr)
          ADDR_CTRL: begin
            prog_q.period_enable <= write_word[CTRL_PERIOD_EN];
            irq_enable_q         <= write_word[CTRL_IRQ_EN];
          end
          ADDR_SHIFT: begin
            prog_q.shift_len <= write_word[8:0];
            prog_q.shift_div <= write_word[20:16];
          end
          ADDR_WINDOW: begin
            prog_q.window      <= write_word[7:0];
            prog_q.core_pulses <= write_word[9:8];
            prog_q.half_pulses <= write_word[11:10];
            prog_q.stagger     <= write_word[15:12];
            prog_q.se_lead     <= write_word[19:16];
            prog_q.se_trail    <= write_word[23:20];
            prog_q.se_settle   <= write_word[27:24];
            prog_q.so_release  <= write_word[31:28];
          end
          ADDR_COUNT: begin
            prog_q.patterns  <= write_word[15:0];
            prog_q.intervals <= write_word[19:16];
          end
          ADDR_HOLD: begin
            prog_q.hold_density <= write_word[3:0];
          end
          ADDR_HOLD_EN: begin
            prog_q.hold_enable <= write_word;
          end
          ADDR_SCHED01: begin
            prog_q.run_length[0] <= write_word[15:0];
            prog_q.run_length[1] <= write_word[31:16];
          end
          ADDR_SCHED23: begin
            prog_q.run_length[2] <= write_word[15:0];
            prog_q.run_length[3] <= write_word[31:16];
          end
          ADDR_EXIT: begin
            prog_q.rereset  <= write_word[7:0];
            prog_q.iso_hold <= write_word[15:8];
          end
          ADDR_GNT_TIMEOUT: begin
            prog_q.grant_timeout <= write_word[23:0];
          end
          ADDR_RETRY_DELAY: begin
            prog_q.retry_delay <= write_word[23:0];
          end
          ADDR_TIMER_PRESCALE: begin
            prog_q.timer_prescale <= write_word[15:0];
          end
          ADDR_TIMER_PERIOD: begin
            prog_q.timer_period <= write_word;
          end
          ADDR_MODE: begin
            prog_q.compressed <= write_word[MODE_COMPRESSED];
          end
          ADDR_COMP_MASK: begin
            prog_q.compactor_mask <= write_word;
          end
          default: begin
            if (addr[11:6] == REGION_SEED) begin
              if (upper_word) begin
                prog_q.seed[interval_index][63:32] <= write_word;
              end else begin
                prog_q.seed[interval_index][31:0] <= write_word;
              end
            end else if (addr[11:5] == REGION_HOLD_SEED) begin
              prog_q.hold_seed[addr[4:2]] <= write_word[15:0];
            end else if (addr[11:5] == REGION_XMASK) begin
              prog_q.x_mask[addr[4:2]] <= write_word;
            end else if (addr[11:6] == REGION_WPLANE) begin
              prog_q.weight_plane[wset_index][plane_index] <= write_word;
            end else if (addr[11:6] == REGION_GOLDEN) begin
              if (upper_word) begin
                prog_q.golden[interval_index][63:32] <= write_word;
              end else begin
                prog_q.golden[interval_index][31:0] <= write_word;
              end
            end
          end
        endcase
      end
    end
  end

  assign prog       = prog_q;
  assign irq_enable = irq_enable_q;

  // Interval signatures, cleared when BUSY rises
  if (CFG.mfg) begin : g_signatures
    logic                                 busy_q;
    logic [NUM_INTERVALS-1:0][MISR_W-1:0] signature_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q      <= 1'b0;
        signature_q <= '0;
      end else begin
        busy_q <= busy;
        if (busy && !busy_q) begin
          signature_q <= '0;
        end
        if (sig_valid) begin
          signature_q[sig_interval] <= sig_value;
        end
      end
    end

    assign signature = signature_q;
  end else begin : g_no_signatures
    assign signature = '0;
  end

  // JTAG response, read in the slot cycle
  assign jtag_done  = jtag_slot;
  assign jtag_error = access_error;
  assign jtag_rdata = read_word;

  // Response
  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = rst_n;
    apb_rsp.pslverr = transfer && access_error;
    apb_rsp.prdata  = (transfer && !pwrite) ? read_word : '0;
  end

`ifndef SYNTHESIS
  logic     [APB_ADDR_W+APB_DATA_W:0] request_view;
  lb_prog_t                           locked_view;

  assign request_view = {paddr, pwrite, pwdata};

  always_comb begin
    locked_view               = prog_q;
    locked_view.period_enable = 1'b0;
  end

  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_enable_needs_select :
  assert property (p_enable_needs_select);

  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
        request_view
    );
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access);

  property p_start_allowed;
    @(posedge clk) disable iff (!rst_n) apb_start |-> apb_start_ok && !busy;
  endproperty
  a_start_allowed :
  assert property (p_start_allowed);

  property p_start_sets_busy;
    @(posedge clk) disable iff (!rst_n) apb_start |=> busy;
  endproperty
  a_start_sets_busy :
  assert property (p_start_sets_busy);

  property p_locked_while_busy;
    @(posedge clk) disable iff (!rst_n) busy |=> $stable(
        locked_view
    );
  endproperty
  a_locked_while_busy :
  assert property (p_locked_while_busy);

  property p_slot_without_apb;
    @(posedge clk) disable iff (!rst_n) jtag_slot |-> !transfer && jtag_valid;
  endproperty
  a_slot_without_apb :
  assert property (p_slot_without_apb);

  property p_jtag_start_in_slot;
    @(posedge clk) disable iff (!rst_n) jtag_start |-> jtag_slot && start_request;
  endproperty
  a_jtag_start_in_slot :
  assert property (p_jtag_start_in_slot);

  property p_jtag_start_sets_busy;
    @(posedge clk) disable iff (!rst_n) jtag_start && jtag_start_ok |=> busy;
  endproperty
  a_jtag_start_sets_busy :
  assert property (p_jtag_start_sets_busy);
`endif

endmodule
