// Lockstep comparator types, limits, register map and the configuration struct
package lb_lockstep_pkg;

  // Limits
  localparam int unsigned MAX_DELAY = 4;
  localparam int unsigned MIN_QUEUE_SLACK = 4;
  localparam int unsigned MAX_QUEUE_DEPTH = 16;
  localparam int unsigned MIN_GROUP_BITS = 8;
  localparam int unsigned MAX_GROUP_BITS = 32;
  localparam int unsigned MAX_GROUPS = 32;
  localparam int unsigned MAX_WIDTH = 255;
  localparam int unsigned BIT_INDEX_W = 8;
  localparam int unsigned COUNT_W = 16;

  // Self-test timing, in clk cycles
  localparam int unsigned T_FILL = 2;
  localparam int unsigned T_CHECK = 3;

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
  } lb_lockstep_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } lb_lockstep_apb_rsp_t;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNDROME = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SELFTEST = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INJECT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIZE = 12'h018;

  // STATUS bits
  localparam int unsigned STATUS_MISMATCH = 0;
  localparam int unsigned STATUS_QUEUE_ERROR = 1;
  localparam int unsigned STATUS_SELFTEST_FAIL = 2;
  localparam int unsigned STATUS_PROTOCOL_ERROR = 3;
  localparam int unsigned STATUS_CONTAINED = 8;
  localparam int unsigned STATUS_RUNNING = 9;
  localparam int unsigned STATUS_SELFTEST_BUSY = 10;
  localparam int unsigned STATUS_ERR = 11;

  // SELFTEST fields
  localparam int unsigned SELFTEST_DONE = 0;
  localparam int unsigned SELFTEST_PASS = 1;
  localparam int unsigned SELFTEST_FAIL_BIT_LSB = 8;

  // One configuration struct
  typedef struct packed {
    logic [2:0] delay;
    logic [4:0] queue_depth;
    logic [5:0] group_bits;
    logic [7:0] max_outstanding;
  } lb_lockstep_cfg_t;

  localparam lb_lockstep_cfg_t LB_LOCKSTEP_CFG_DEFAULT = '{
      delay: 3'd2,
      queue_depth: 5'd8,
      group_bits: 6'd16,
      max_outstanding: 8'd16
  };

  // Status that lb_lockstep_ctrl keeps and lb_lockstep_regs shows
  typedef struct packed {
    logic                   mismatch;
    logic                   queue_error;
    logic                   selftest_fail;
    logic                   protocol_error;
    logic                   contained;
    logic                   running;
    logic                   selftest_busy;
    logic                   err;
    logic                   selftest_done;
    logic                   selftest_pass;
    logic [BIT_INDEX_W-1:0] fail_bit;
    logic [MAX_GROUPS-1:0]  syndrome;
    logic [COUNT_W-1:0]     count;
  } lb_lockstep_status_t;

  // Reference integration: a 32-bit data port, 8 interrupts, 8 side-band outputs
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [3:0]  be;
  } lb_lockstep_bus_req_t;

  typedef struct packed {
    logic        ready;
    logic        rvalid;
    logic [31:0] rdata;
    logic        error;
    logic [7:0]  irq;
  } lb_lockstep_bus_rsp_t;

  typedef struct packed {logic [7:0] level;} lb_lockstep_side_t;

  function automatic int unsigned groups(input int unsigned width, input int unsigned group_bits);
    return (width + group_bits - 1) / group_bits;
  endfunction

endpackage
