// APB4 register file of the memory BIST. It holds the program, the staged
// repair record and the selects of the fail log and record views, and shows
// the sequencer's status, the fail log and the collars' records. The address
// is decoded into a one-hot word select in the cycle before the access, so
// read data and error in the access phase are an AND-OR of register bits.
// Writes that could meet a run are refused while a start is blocked.
module lb_mbist_regs
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    parameter type apb_req_t = lb_mbist_pkg::lb_mbist_apb_req_t,
    parameter type apb_rsp_t = lb_mbist_pkg::lb_mbist_apb_rsp_t,
    localparam int unsigned WIDTH = width(CFG),
    localparam int unsigned LOG_SEL_W = $clog2(LOG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // pprot is ignored because every register is open to every access type
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp,

    // Program and its check
    output lb_mbist_prog_t prog,
    output lb_mbist_err_e  check_err,

    // Run control
    output logic             apb_start,
    input  logic             start_blocked,
    output logic             apb_abort,
    output logic             clear_done,
    output logic             clear_refused,
    input  lb_mbist_status_t status,
    output logic             irq,

    // Repair records
    output logic                      rec_commit,
    output logic          [MEM_W-1:0] rec_sel,
    output lb_mbist_rec_t             rec_staged,
    input  lb_mbist_rec_t             rec_read,

    // Fail log
    output logic          [  LOG_SEL_W-1:0] log_sel,
    input  logic          [LOG_COUNT_W-1:0] log_count,
    input  logic          [ OVERFLOW_W-1:0] log_overflow,
    input  lb_mbist_tag_t                   log_tag,
    input  logic          [      WIDTH-1:0] log_vector
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned LOG_FAIL_WORDS = 3;
  localparam int unsigned LOG_FAIL_W = LOG_FAIL_WORDS * APB_DATA_W;
  localparam int unsigned CONFIG_WIDTH_W = 7;
  localparam int unsigned IO_ENTRY_STRIDE = 8;
  localparam int unsigned ROW_ENTRY_STRIDE = 16;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_IRQ_EN = 8;

  // STATUS bits
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_PASS = 2;
  localparam int unsigned STATUS_FAIL = 3;
  localparam int unsigned STATUS_ABORTED = 4;
  localparam int unsigned STATUS_PIN_REFUSED = 5;
  localparam int unsigned STATUS_ERR = 8;

  // FAIL_MAP and CONFIG fields
  localparam int unsigned FAIL_MAP_SPARE = 0;
  localparam int unsigned FAIL_MAP_RAW = 8;
  localparam int unsigned FAIL_MAP_VERIFY = 16;
  localparam int unsigned CONFIG_NUM_MEMS = 0;
  localparam int unsigned CONFIG_POST_ENABLE = 4;
  localparam int unsigned CONFIG_WIDTH = 8;

  // PROG fields
  localparam int unsigned PROG_ELEMENTS = 0;
  localparam int unsigned PROG_BACKGROUNDS = 8;
  localparam int unsigned PROG_ROW_FAST = 12;
  localparam int unsigned PROG_MEMORIES = 16;

  // ELEMENT fields. The register keeps PAUSE and bits 23:0, which hold
  // every other field.
  localparam int unsigned ELEMENT_ORDER = 0;
  localparam int unsigned ELEMENT_COUNT = 2;
  localparam int unsigned ELEMENT_PAUSE = 31;
  localparam logic [1:0] ORDER_REFUSED = 2'd3;
  localparam logic [APB_DATA_W-1:0] ELEMENT_MASK = 32'h80FF_FFFF;

  // LOG_COUNT and LOG_TAG fields
  localparam int unsigned LOG_COUNT_ENTRIES = 0;
  localparam int unsigned LOG_COUNT_OVERFLOW = 16;
  localparam int unsigned LOG_TAG_MEM = 0;
  localparam int unsigned LOG_TAG_PASS = 4;
  localparam int unsigned LOG_TAG_BG = 8;
  localparam int unsigned LOG_TAG_ELEMENT = 12;
  localparam int unsigned LOG_TAG_OP = 16;

  // REC_VALID fields and REC_COMMIT bit
  localparam int unsigned REC_ROW_VALID = 0;
  localparam int unsigned REC_IO_VALID = 8;
  localparam int unsigned REC_COMMIT_GO = 0;

  // Register words, in address order
  localparam int unsigned WORD_CTRL = 0;
  localparam int unsigned WORD_STATUS = 1;
  localparam int unsigned WORD_RESULT = 2;
  localparam int unsigned WORD_SPARE_FAIL = 3;
  localparam int unsigned WORD_FAIL_MAP = 4;
  localparam int unsigned WORD_CONFIG = 5;
  localparam int unsigned WORD_PROG = 6;
  localparam int unsigned WORD_ELEMENT = 7;
  localparam int unsigned WORD_LOG_COUNT = WORD_ELEMENT + MAX_ELEMENTS;
  localparam int unsigned WORD_LOG_SEL = WORD_LOG_COUNT + 1;
  localparam int unsigned WORD_LOG_TAG = WORD_LOG_SEL + 1;
  localparam int unsigned WORD_LOG_ADDR = WORD_LOG_TAG + 1;
  localparam int unsigned WORD_LOG_FAIL = WORD_LOG_ADDR + 1;
  localparam int unsigned WORD_REC_SEL = WORD_LOG_FAIL + LOG_FAIL_WORDS;
  localparam int unsigned WORD_REC_VALID = WORD_REC_SEL + 1;
  localparam int unsigned WORD_REC_ROW01 = WORD_REC_VALID + 1;
  localparam int unsigned WORD_REC_ROW23 = WORD_REC_ROW01 + 1;
  localparam int unsigned WORD_REC_IO = WORD_REC_ROW23 + 1;
  localparam int unsigned WORD_REC_COMMIT = WORD_REC_IO + 1;
  localparam int unsigned NUM_WORDS = WORD_REC_COMMIT + 1;

  function automatic logic [APB_ADDR_W-1:0] word_address(int unsigned index);
    if (index >= WORD_ELEMENT && index < WORD_LOG_COUNT) begin
      return ADDR_ELEMENT + APB_ADDR_W'(4 * (index - WORD_ELEMENT));
    end else if (index >= WORD_LOG_FAIL && index < WORD_REC_SEL) begin
      return ADDR_LOG_FAIL + APB_ADDR_W'(4 * (index - WORD_LOG_FAIL));
    end
    case (index)
      WORD_CTRL:       return ADDR_CTRL;
      WORD_STATUS:     return ADDR_STATUS;
      WORD_RESULT:     return ADDR_RESULT;
      WORD_SPARE_FAIL: return ADDR_SPARE_FAIL;
      WORD_FAIL_MAP:   return ADDR_FAIL_MAP;
      WORD_CONFIG:     return ADDR_CONFIG;
      WORD_PROG:       return ADDR_PROG;
      WORD_LOG_COUNT:  return ADDR_LOG_COUNT;
      WORD_LOG_SEL:    return ADDR_LOG_SEL;
      WORD_LOG_TAG:    return ADDR_LOG_TAG;
      WORD_LOG_ADDR:   return ADDR_LOG_ADDR;
      WORD_REC_SEL:    return ADDR_REC_SEL;
      WORD_REC_VALID:  return ADDR_REC_VALID;
      WORD_REC_ROW01:  return ADDR_REC_ROW01;
      WORD_REC_ROW23:  return ADDR_REC_ROW23;
      WORD_REC_IO:     return ADDR_REC_IO;
      default:         return ADDR_REC_COMMIT;
    endcase
  endfunction

  // Words whose writes are refused while a start is blocked. The record words
  // are refused on BUSY only, because a commit in the start cycle of a pin or
  // POST start is taken and reaches its collar before the first operation.
  function automatic logic word_guarded(int unsigned index);
    return index >= WORD_PROG && index < WORD_LOG_COUNT;
  endfunction

  localparam logic [MAX_MEMS-1:0] CONFIG_MEMORIES = MAX_MEMS'((1 << CFG.num_mems) - 1);

  // Request fields
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic           [APB_ADDR_W-1:0]                 paddr;
  logic           [APB_DATA_W-1:0]                 pwdata;
  logic           [    STRB_W-1:0]                 pstrb;
  logic                                            transfer;

  // Word select, one cycle ahead
  logic           [ NUM_WORDS-1:0]                 select_next;
  logic           [ NUM_WORDS-1:0]                 select_q;
  logic                                            mapped_next;
  logic                                            mapped_q;
  logic                                            guarded_next;
  logic                                            guarded_q;

  // Read view
  logic           [ NUM_WORDS-1:0][APB_DATA_W-1:0] read_words;
  logic           [APB_DATA_W-1:0]                 read_word;
  logic           [LOG_FAIL_W-1:0]                 log_fail_bits;

  // Access rules
  logic                                            start_request;
  logic                                            guarded_refused;
  logic                                            record_refused;
  logic                                            start_refused;
  logic                                            access_error;
  logic                                            write_accept;

  // Configuration check
  logic                                            elements_bad;
  logic                                            no_op_bad;
  logic                                            op_count_bad;
  logic                                            order_bad;
  logic                                            pause_bad;
  logic                                            background_bad;
  logic                                            memory_bad;

  // Registers
  lb_mbist_prog_t                                  prog_q;
  logic                                            irq_enable_q;
  logic           [ LOG_SEL_W-1:0]                 log_sel_q;
  logic           [     MEM_W-1:0]                 rec_sel_q;
  lb_mbist_rec_t                                   rec_staged_q;

  assign psel    = apb_req.psel;
  assign penable = apb_req.penable;
  assign pwrite  = apb_req.pwrite;
  assign paddr   = apb_req.paddr;
  assign pwdata  = apb_req.pwdata;
  assign pstrb   = apb_req.pstrb;

  // PREADY is held low in reset so that no transfer completes then
  assign transfer = psel && penable && rst_n;

  // Address decode
  for (genvar index = 0; index < NUM_WORDS; index++) begin : g_select
    localparam logic [APB_ADDR_W-1:0] WORD_ADDR = word_address(index);
    assign select_next[index] = paddr == WORD_ADDR;
  end

  always_comb begin
    guarded_next = 1'b0;
    for (int unsigned index = 0; index < NUM_WORDS; index++) begin
      if (word_guarded(index)) begin
        guarded_next = guarded_next || select_next[index];
      end
    end
  end

  assign mapped_next = |select_next;

  // APB holds paddr from the setup phase through the access phase, so the
  // select of the access is the one registered in the cycle before. These
  // flops have no reset because a setup phase may fall in the last cycle of
  // reset, and its access is served in the first cycle after the release.
  always_ff @(posedge clk) begin
    select_q  <= select_next;
    mapped_q  <= mapped_next;
    guarded_q <= guarded_next;
  end

  // Read view
  assign log_fail_bits = LOG_FAIL_W'(log_vector);

  always_comb begin
    read_words                                               = '0;

    read_words[WORD_CTRL][CTRL_IRQ_EN]                       = irq_enable_q;

    read_words[WORD_STATUS][STATUS_BUSY]                     = status.busy;
    read_words[WORD_STATUS][STATUS_DONE]                     = status.done;
    read_words[WORD_STATUS][STATUS_PASS]                     = status.pass;
    read_words[WORD_STATUS][STATUS_FAIL]                     = status.fail;
    read_words[WORD_STATUS][STATUS_ABORTED]                  = status.aborted;
    read_words[WORD_STATUS][STATUS_PIN_REFUSED]              = status.pin_refused;
    read_words[WORD_STATUS][STATUS_ERR+:4]                   = status.err;

    read_words[WORD_RESULT][2*MAX_MEMS-1:0]                  = status.result;
    read_words[WORD_SPARE_FAIL][MAX_MEMS*MAX_SPARE_ROWS-1:0] = status.spare_fail;
    read_words[WORD_FAIL_MAP][FAIL_MAP_SPARE+:MAX_MEMS]      = status.fail_spare;
    read_words[WORD_FAIL_MAP][FAIL_MAP_RAW+:MAX_MEMS]        = status.fail_raw;
    read_words[WORD_FAIL_MAP][FAIL_MAP_VERIFY+:MAX_MEMS]     = status.fail_verify;

    read_words[WORD_CONFIG][CONFIG_NUM_MEMS+:4]              = CFG.num_mems;
    read_words[WORD_CONFIG][CONFIG_POST_ENABLE]              = CFG.post_enable;
    read_words[WORD_CONFIG][CONFIG_WIDTH+:CONFIG_WIDTH_W]    = CONFIG_WIDTH_W'(WIDTH);

    read_words[WORD_PROG][PROG_ELEMENTS+:ELEMENT_COUNT_W]    = prog_q.elements;
    read_words[WORD_PROG][PROG_BACKGROUNDS+:NUM_BACKGROUNDS] = prog_q.backgrounds;
    read_words[WORD_PROG][PROG_ROW_FAST]                     = prog_q.row_fast;
    read_words[WORD_PROG][PROG_MEMORIES+:MAX_MEMS]           = prog_q.memories;

    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      read_words[WORD_ELEMENT+e] = prog_q.element[e];
    end

    read_words[WORD_LOG_COUNT][LOG_COUNT_ENTRIES+:LOG_COUNT_W] = log_count;
    read_words[WORD_LOG_COUNT][LOG_COUNT_OVERFLOW+:OVERFLOW_W] = log_overflow;
    read_words[WORD_LOG_SEL][LOG_SEL_W-1:0]                    = log_sel_q;
    read_words[WORD_LOG_TAG][LOG_TAG_MEM+:MEM_W]               = log_tag.mem;
    read_words[WORD_LOG_TAG][LOG_TAG_PASS+:2]                  = log_tag.pass;
    read_words[WORD_LOG_TAG][LOG_TAG_BG+:2]                    = log_tag.bg;
    read_words[WORD_LOG_TAG][LOG_TAG_ELEMENT+:ELEMENT_W]       = log_tag.element;
    read_words[WORD_LOG_TAG][LOG_TAG_OP+:OP_W]                 = log_tag.op;
    read_words[WORD_LOG_ADDR][ADDR_W-1:0]                      = log_tag.addr;

    for (int unsigned i = 0; i < LOG_FAIL_WORDS; i++) begin
      read_words[WORD_LOG_FAIL+i] = log_fail_bits[APB_DATA_W*i+:APB_DATA_W];
    end

    read_words[WORD_REC_SEL][MEM_W-1:0]                       = rec_sel_q;
    read_words[WORD_REC_VALID][REC_ROW_VALID+:MAX_SPARE_ROWS] = rec_read.row_valid;
    read_words[WORD_REC_VALID][REC_IO_VALID+:MAX_SPARE_IOS]   = rec_read.io_valid;
    read_words[WORD_REC_ROW01]                                = {rec_read.row[1], rec_read.row[0]};
    read_words[WORD_REC_ROW23]                                = {rec_read.row[3], rec_read.row[2]};
    for (int unsigned k = 0; k < MAX_SPARE_IOS; k++) begin
      read_words[WORD_REC_IO][IO_ENTRY_STRIDE*k+:COL_W] = rec_read.io_col[k];
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned index = 0; index < NUM_WORDS; index++) begin
      read_word = read_word | (read_words[index] & {APB_DATA_W{select_q[index]}});
    end
  end

  // Access rules. start_blocked covers BUSY and a start of higher priority in
  // this cycle. An APB start is this access itself, so no other write can fall
  // in its start cycle.
  assign start_request = select_q[WORD_CTRL] && pwdata[CTRL_START] && !pwdata[CTRL_ABORT];
  assign guarded_refused = guarded_q && start_blocked;
  assign record_refused = |select_q[WORD_REC_COMMIT:WORD_REC_VALID] && status.busy;
  assign start_refused = start_request && start_blocked;
  assign access_error = !mapped_q
      || (pwrite && (pstrb != '1 || guarded_refused || record_refused || start_refused));
  assign write_accept = transfer && pwrite && !access_error;

  // Run control strobes
  assign apb_start = write_accept && start_request;
  assign apb_abort = write_accept && select_q[WORD_CTRL] && pwdata[CTRL_ABORT];
  assign clear_done = write_accept && select_q[WORD_STATUS] && pwdata[STATUS_DONE];
  assign clear_refused = write_accept && select_q[WORD_STATUS] && pwdata[STATUS_PIN_REFUSED];
  assign rec_commit = write_accept && select_q[WORD_REC_COMMIT] && pwdata[REC_COMMIT_GO];

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_q       <= default_prog(CFG);
      irq_enable_q <= 1'b0;
      log_sel_q    <= '0;
      rec_sel_q    <= '0;
      rec_staged_q <= '0;
    end else if (write_accept) begin
      if (select_q[WORD_CTRL]) begin
        irq_enable_q <= pwdata[CTRL_IRQ_EN];
      end

      if (select_q[WORD_PROG]) begin
        prog_q.elements    <= pwdata[PROG_ELEMENTS+:ELEMENT_COUNT_W];
        prog_q.backgrounds <= pwdata[PROG_BACKGROUNDS+:NUM_BACKGROUNDS];
        prog_q.row_fast    <= pwdata[PROG_ROW_FAST];
        prog_q.memories    <= pwdata[PROG_MEMORIES+:MAX_MEMS];
      end

      for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
        if (select_q[WORD_ELEMENT+e]) begin
          prog_q.element[e] <= pwdata & ELEMENT_MASK;
        end
      end

      if (select_q[WORD_LOG_SEL]) begin
        log_sel_q <= pwdata[LOG_SEL_W-1:0];
      end

      if (select_q[WORD_REC_SEL]) begin
        rec_sel_q <= pwdata[MEM_W-1:0];
      end

      if (select_q[WORD_REC_VALID]) begin
        rec_staged_q.row_valid <= pwdata[REC_ROW_VALID+:MAX_SPARE_ROWS];
        rec_staged_q.io_valid  <= pwdata[REC_IO_VALID+:MAX_SPARE_IOS];
      end

      if (select_q[WORD_REC_ROW01]) begin
        rec_staged_q.row[0] <= pwdata[0+:ROW_W];
        rec_staged_q.row[1] <= pwdata[ROW_ENTRY_STRIDE+:ROW_W];
      end

      if (select_q[WORD_REC_ROW23]) begin
        rec_staged_q.row[2] <= pwdata[0+:ROW_W];
        rec_staged_q.row[3] <= pwdata[ROW_ENTRY_STRIDE+:ROW_W];
      end

      if (select_q[WORD_REC_IO]) begin
        for (int unsigned k = 0; k < MAX_SPARE_IOS; k++) begin
          rec_staged_q.io_col[k] <= pwdata[IO_ENTRY_STRIDE*k+:COL_W];
        end
      end
    end
  end

  assign prog       = prog_q;
  assign log_sel    = log_sel_q;
  assign rec_sel    = rec_sel_q;
  assign rec_staged = rec_staged_q;
  assign irq        = status.done && irq_enable_q;

  // Configuration check, only the first ELEMENTS elements count
  always_comb begin
    logic [APB_DATA_W-1:0] element;

    no_op_bad    = 1'b0;
    op_count_bad = 1'b0;
    order_bad    = 1'b0;
    pause_bad    = 1'b0;

    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      element = prog_q.element[e];
      if (ELEMENT_COUNT_W'(e) < prog_q.elements) begin
        if (element[ELEMENT_PAUSE]) begin
          pause_bad = pause_bad || element[PAUSE_W-1:0] == '0;
        end else begin
          no_op_bad    = no_op_bad || element[ELEMENT_COUNT+:3] == '0;
          op_count_bad = op_count_bad || element[ELEMENT_COUNT+:3] > 3'(MAX_OPS);
          order_bad    = order_bad || element[ELEMENT_ORDER+:2] == ORDER_REFUSED;
        end
      end
    end
  end

  assign elements_bad = prog_q.elements == '0 || prog_q.elements > ELEMENT_COUNT_W'(MAX_ELEMENTS);
  assign background_bad = prog_q.backgrounds == '0;
  assign memory_bad = prog_q.memories == '0 || (prog_q.memories & ~CONFIG_MEMORIES) != '0;

  always_comb begin
    if (elements_bad) begin
      check_err = ERR_ELEMENTS;
    end else if (no_op_bad) begin
      check_err = ERR_NO_OP;
    end else if (op_count_bad) begin
      check_err = ERR_OP_COUNT;
    end else if (order_bad) begin
      check_err = ERR_ORDER;
    end else if (pause_bad) begin
      check_err = ERR_PAUSE;
    end else if (background_bad) begin
      check_err = ERR_BACKGROUND;
    end else if (memory_bad) begin
      check_err = ERR_MEMORY;
    end else begin
      check_err = ERR_NONE;
    end
  end

  // Response
  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = rst_n;
    apb_rsp.pslverr = transfer && access_error;
    apb_rsp.prdata  = (transfer && !pwrite) ? read_word : '0;
  end

`ifndef SYNTHESIS
  logic [$bits(lb_mbist_prog_t)+1+LOG_SEL_W+MEM_W+$bits(lb_mbist_rec_t)-1:0] state_view;

  assign state_view = {prog_q, irq_enable_q, log_sel_q, rec_sel_q, rec_staged_q};

  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_enable_needs_select :
  assert property (p_enable_needs_select);

  // The registered select relies on this
  property p_access_address_held;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
        psel
    ) && $stable(
        paddr
    );
  endproperty
  a_access_address_held :
  assert property (p_access_address_held);

  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access);

  property p_strobes_in_access;
    @(posedge clk) disable iff (!rst_n)
        apb_start || apb_abort || clear_done || clear_refused || rec_commit
        |-> psel && penable && pwrite;
  endproperty
  a_strobes_in_access :
  assert property (p_strobes_in_access);

  property p_start_not_blocked;
    @(posedge clk) disable iff (!rst_n) apb_start |-> !start_blocked && !apb_abort;
  endproperty
  a_start_not_blocked :
  assert property (p_start_not_blocked);

  property p_commit_not_busy;
    @(posedge clk) disable iff (!rst_n) rec_commit |-> !status.busy;
  endproperty
  a_commit_not_busy :
  assert property (p_commit_not_busy);

  property p_error_no_strobe;
    @(posedge clk) disable iff (!rst_n)
        apb_rsp.pslverr |-> !(apb_start || apb_abort || clear_done || clear_refused || rec_commit);
  endproperty
  a_error_no_strobe :
  assert property (p_error_no_strobe);

  property p_error_no_write;
    @(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |=> $stable(
        state_view
    );
  endproperty
  a_error_no_write :
  assert property (p_error_no_write);

  property p_program_locked;
    @(posedge clk) disable iff (!rst_n) start_blocked |=> $stable(
        prog_q
    );
  endproperty
  a_program_locked :
  assert property (p_program_locked);
`endif

endmodule
