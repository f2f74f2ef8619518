// Memory BIST types, limits, codes and the configuration struct
package lb_mbist_pkg;

  // Limits
  localparam int unsigned MAX_MEMS = 8;
  localparam int unsigned MEM_W = 3;
  localparam int unsigned MAX_SPARE_ROWS = 4;
  localparam int unsigned MAX_SPARE_IOS = 4;
  localparam int unsigned SPARE_W = 3;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned COL_W = 7;
  localparam int unsigned MAX_DATA_W = 64;
  localparam int unsigned MAX_MACRO_W = MAX_DATA_W + MAX_SPARE_IOS;
  localparam int unsigned MAX_ELEMENTS = 16;
  localparam int unsigned ELEMENT_W = 4;
  localparam int unsigned ELEMENT_COUNT_W = 5;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned OP_W = 3;
  localparam int unsigned NUM_BACKGROUNDS = 4;
  localparam int unsigned PAUSE_W = 24;
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_COUNT_W = 4;
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned FN_DATA_W = MAX_DATA_W;

  // Fixed timing, in clk cycles
  localparam int unsigned T_START = 2;
  localparam int unsigned T_TAKE = 4;
  localparam int unsigned T_PASS = 8;
  localparam int unsigned T_ANALYSIS = 12;
  localparam int unsigned T_GIVE = 2;
  localparam int unsigned T_END = 2;
  localparam int unsigned T_ABORT = T_PASS + T_GIVE + T_END;
  localparam int unsigned REC_SLOT = 10;
  localparam int unsigned READ_LAT = 5;
  localparam int unsigned FN_READ_LAT = 3;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [2:0]              pprot;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
  } lb_mbist_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } lb_mbist_apb_rsp_t;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPARE_FAIL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_MAP = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ELEMENT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_COUNT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_SEL = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_TAG = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_ADDR = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_FAIL = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_SEL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_VALID = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_ROW01 = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_ROW23 = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_IO = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_COMMIT = 12'h0B4;

  // One memory of the configuration
  typedef struct packed {
    logic [4:0]         addr_bits;
    logic [2:0]         col_bits;
    logic [6:0]         data_bits;
    logic [SPARE_W-1:0] spare_rows;
    logic [SPARE_W-1:0] spare_ios;
  } lb_mbist_mem_t;

  // One configuration struct, listing the memories in index order
  typedef struct packed {
    logic [3:0]                   num_mems;
    logic                         post_enable;
    lb_mbist_mem_t [MAX_MEMS-1:0] mem;
  } lb_mbist_cfg_t;

  // March element orders
  typedef enum logic [1:0] {
    ORDER_UP     = 2'd0,
    ORDER_DOWN   = 2'd1,
    ORDER_EITHER = 2'd2
  } lb_mbist_order_e;

  // One operation of a March element
  typedef struct packed {
    logic invert;
    logic write;
  } lb_mbist_op_t;

  // ELEMENT register, March view. A pause element has bit 31 set and its cycle
  // count in bits 23:0.
  typedef struct packed {
    logic                       pause;
    logic [13:0]                unused;
    lb_mbist_op_t [MAX_OPS-1:0] ops;
    logic [2:0]                 count;
    logic [1:0]                 order;
  } lb_mbist_element_t;

  // Program registers
  typedef struct packed {
    logic [ELEMENT_COUNT_W-1:0]              elements;
    logic [NUM_BACKGROUNDS-1:0]              backgrounds;
    logic                                    row_fast;
    logic [MAX_MEMS-1:0]                     memories;
    logic [MAX_ELEMENTS-1:0][APB_DATA_W-1:0] element;
  } lb_mbist_prog_t;

  // Configuration check results, lowest code wins
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_ELEMENTS   = 4'd1,
    ERR_NO_OP      = 4'd2,
    ERR_OP_COUNT   = 4'd3,
    ERR_ORDER      = 4'd4,
    ERR_PAUSE      = 4'd5,
    ERR_BACKGROUND = 4'd6,
    ERR_MEMORY     = 4'd7
  } lb_mbist_err_e;

  typedef enum logic [1:0] {
    PASS_SPARE  = 2'd0,
    PASS_RAW    = 2'd1,
    PASS_VERIFY = 2'd2
  } lb_mbist_pass_e;

  typedef enum logic [1:0] {
    BG_SOLID      = 2'd0,
    BG_CHECKER    = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COL_STRIPE = 2'd3
  } lb_mbist_bg_e;

  typedef enum logic [1:0] {
    RESULT_NONE         = 2'd0,
    RESULT_PASS         = 2'd1,
    RESULT_REPAIRED     = 2'd2,
    RESULT_UNREPAIRABLE = 2'd3
  } lb_mbist_result_e;

  // Repair record of one memory
  typedef struct packed {
    logic [MAX_SPARE_IOS-1:0][COL_W-1:0]  io_col;
    logic [MAX_SPARE_IOS-1:0]             io_valid;
    logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] row;
    logic [MAX_SPARE_ROWS-1:0]            row_valid;
  } lb_mbist_rec_t;

  // Where an operation came from, carried beside it to the compare and the fail log
  typedef struct packed {
    logic [MEM_W-1:0]     mem;
    lb_mbist_pass_e       pass;
    lb_mbist_bg_e         bg;
    logic [ELEMENT_W-1:0] element;
    logic [OP_W-1:0]      op;
    logic [ADDR_W-1:0]    addr;
  } lb_mbist_tag_t;

  // Element job, handed from lb_mbist_seq to lb_mbist_agen
  typedef struct packed {
    logic [APB_DATA_W-1:0] word;
    lb_mbist_tag_t         tag;
    logic [ROW_W-1:0]      last_row;
    logic [2:0]            col_bits;
    logic                  row_fast;
  } lb_mbist_job_t;

  // Run status, owned by lb_mbist_seq and shown by lb_mbist_regs
  typedef struct packed {
    logic                                    busy;
    logic                                    done;
    logic                                    pass;
    logic                                    fail;
    logic                                    aborted;
    logic                                    pin_refused;
    lb_mbist_err_e                           err;
    logic [MAX_MEMS-1:0][1:0]                result;
    logic [MAX_MEMS-1:0][MAX_SPARE_ROWS-1:0] spare_fail;
    logic [MAX_MEMS-1:0]                     fail_spare;
    logic [MAX_MEMS-1:0]                     fail_raw;
    logic [MAX_MEMS-1:0]                     fail_verify;
  } lb_mbist_status_t;

  // Functional port of a collar, sized for the widest memory
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [ADDR_W-1:0]    addr;
    logic [FN_DATA_W-1:0] wdata;
  } lb_mbist_fn_req_t;

  typedef struct packed {
    logic                 ready;
    logic                 rvalid;
    logic [FN_DATA_W-1:0] rdata;
  } lb_mbist_fn_rsp_t;

  // Geometry
  function automatic int unsigned macro_width(input lb_mbist_mem_t mem);
    return int'(mem.data_bits) + int'(mem.spare_ios);
  endfunction

  function automatic int unsigned width(input lb_mbist_cfg_t cfg);
    int unsigned widest = 1;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && macro_width(cfg.mem[m]) > widest) begin
        widest = macro_width(cfg.mem[m]);
      end
    end
    return widest;
  endfunction

  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned value = 1;
    for (int unsigned i = 1; i <= k; i++) begin
      value = value * (n - k + i) / i;
    end
    return value;
  endfunction

  // Sub-analyzers of one memory: every order of its spare rows and spare IOs
  function automatic int unsigned orders(input lb_mbist_mem_t mem);
    return binomial(int'(mem.spare_rows) + int'(mem.spare_ios), int'(mem.spare_rows));
  endfunction

  function automatic int unsigned max_orders(input lb_mbist_cfg_t cfg);
    int unsigned most = 1;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && orders(cfg.mem[m]) > most) begin
        most = orders(cfg.mem[m]);
      end
    end
    return most;
  endfunction

  function automatic int unsigned max_spare_rows(input lb_mbist_cfg_t cfg);
    int unsigned most = 0;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && int'(cfg.mem[m].spare_rows) > most) begin
        most = int'(cfg.mem[m].spare_rows);
      end
    end
    return most;
  endfunction

  function automatic int unsigned max_spare_ios(input lb_mbist_cfg_t cfg);
    int unsigned most = 0;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(cfg.num_mems) && int'(cfg.mem[m].spare_ios) > most) begin
        most = int'(cfg.mem[m].spare_ios);
      end
    end
    return most;
  endfunction

  // March C- on the solid background: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
  function automatic logic [APB_DATA_W-1:0] march_element(
      input lb_mbist_order_e order, input int unsigned count, input logic [11:0] ops);
    lb_mbist_element_t element;
    element       = '0;
    element.order = order;
    element.count = 3'(count);
    element.ops   = ops;
    return element;
  endfunction

  localparam logic [1:0] R0 = 2'b00;
  localparam logic [1:0] W0 = 2'b01;
  localparam logic [1:0] R1 = 2'b10;
  localparam logic [1:0] W1 = 2'b11;

  function automatic lb_mbist_prog_t default_prog(input lb_mbist_cfg_t cfg);
    lb_mbist_prog_t prog;
    prog             = '0;
    prog.elements    = ELEMENT_COUNT_W'(6);
    prog.backgrounds = 4'b0001;
    prog.row_fast    = 1'b0;
    prog.memories    = MAX_MEMS'((1 << cfg.num_mems) - 1);
    prog.element[0]  = march_element(ORDER_EITHER, 1, {10'b0, W0});
    prog.element[1]  = march_element(ORDER_UP, 2, {8'b0, W1, R0});
    prog.element[2]  = march_element(ORDER_UP, 2, {8'b0, W0, R1});
    prog.element[3]  = march_element(ORDER_DOWN, 2, {8'b0, W1, R0});
    prog.element[4]  = march_element(ORDER_DOWN, 2, {8'b0, W0, R1});
    prog.element[5]  = march_element(ORDER_EITHER, 1, {10'b0, R0});
    return prog;
  endfunction

  // Default memory set of the reference integration
  function automatic lb_mbist_cfg_t default_cfg();
    lb_mbist_cfg_t cfg;
    cfg                   = '0;
    cfg.num_mems          = 4'd3;
    cfg.post_enable       = 1'b1;
    cfg.mem[0].addr_bits  = 5'd11;
    cfg.mem[0].col_bits   = 3'd3;
    cfg.mem[0].data_bits  = 7'd39;
    cfg.mem[0].spare_rows = SPARE_W'(2);
    cfg.mem[0].spare_ios  = SPARE_W'(0);
    cfg.mem[1].addr_bits  = 5'd8;
    cfg.mem[1].col_bits   = 3'd2;
    cfg.mem[1].data_bits  = 7'd32;
    cfg.mem[1].spare_rows = SPARE_W'(2);
    cfg.mem[1].spare_ios  = SPARE_W'(2);
    cfg.mem[2].addr_bits  = 5'd6;
    cfg.mem[2].col_bits   = 3'd1;
    cfg.mem[2].data_bits  = 7'd21;
    cfg.mem[2].spare_rows = SPARE_W'(0);
    cfg.mem[2].spare_ios  = SPARE_W'(0);
    return cfg;
  endfunction

  localparam lb_mbist_cfg_t LB_MBIST_CFG_DEFAULT = default_cfg();

endpackage
