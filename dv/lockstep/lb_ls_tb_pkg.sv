// Types, configuration and error reporting of the lockstep testbench
package lb_ls_tb_pkg;
  import lb_lockstep_pkg::*;

  localparam int unsigned SHOWN_ERRORS = 40;

  typedef lb_lockstep_bus_req_t req_t;
  typedef lb_lockstep_bus_rsp_t rsp_t;
  typedef lb_lockstep_side_t side_t;

  localparam int unsigned REQ_W = $bits(req_t);
  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned WORD_W = REQ_W + SIDE_W;

  // Compare word, the request channel in the low bits
  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t make_word(req_t req, side_t side);
    return {side, req};
  endfunction

  // Configuration of a build, chosen by defines in its file list
  function automatic lb_lockstep_cfg_t tb_cfg();
    lb_lockstep_cfg_t cfg;
    cfg = LB_LOCKSTEP_CFG_DEFAULT;
`ifdef LB_LS_TB_DELAY
    cfg.delay = 3'(`LB_LS_TB_DELAY);
`endif
`ifdef LB_LS_TB_QUEUE_DEPTH
    cfg.queue_depth = 5'(`LB_LS_TB_QUEUE_DEPTH);
`endif
`ifdef LB_LS_TB_GROUP_BITS
    cfg.group_bits = 6'(`LB_LS_TB_GROUP_BITS);
`endif
`ifdef LB_LS_TB_MAX_OUTSTANDING
    cfg.max_outstanding = 8'(`LB_LS_TB_MAX_OUTSTANDING);
`endif
    return cfg;
  endfunction

  // Program of the behavioural core. It changes only while both cores are in reset, or
  // reaches the checker N cycles after the main core.
  typedef struct packed {
    logic [31:0] seed;
    logic [31:0] boot_addr;
    logic [31:0] base;
    logic [31:0] irq_addr;
    logic [7:0]  sleep_level;
    logic [7:0]  run_level;
    logic [7:0]  write_thr;
    logic [3:0]  gap_thr;
    logic        boot_fetch;
    logic        halt;
  } lb_ls_program_t;

  // State of the behavioural core, the target of its state fault hook
  typedef struct packed {
    logic [31:0] acc;
    logic [31:0] seq;
    logic [2:0]  idle;
    logic        mode;
    logic        started;
    logic [7:0]  level;
    req_t        req;
  } lb_ls_core_state_t;

  localparam int unsigned CORE_STATE_W = $bits(lb_ls_core_state_t);

  function automatic lb_ls_program_t default_program();
    lb_ls_program_t prog;
    prog.seed = 32'h2468_ACE1;
    prog.boot_addr = 32'h0000_0400;
    prog.base = 32'h0001_0000;
    prog.irq_addr = 32'h0002_0040;
    prog.sleep_level = 8'h3C;
    prog.run_level = 8'hC1;
    prog.write_thr = 8'd96;
    prog.gap_thr = 4'd0;
    prog.boot_fetch = 1'b1;
    prog.halt = 1'b0;
    return prog;
  endfunction

  class lb_ls_report;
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

  // Run events that only the testbench knows, counted in the interface for the cover module
  typedef enum int {
    NOTE_MISMATCH_MAIN,
    NOTE_MISMATCH_CHK,
    NOTE_STATE_FAULT,
    NOTE_DISCARD,
    NOTE_PROTOCOL_ERROR,
    NOTE_CORE_RESET_TRAFFIC,
    NOTE_CORE_RESET_IDLE,
    NOTE_SHORT_RESET_REQUEST,
    NOTE_BLOCK_RESET_TRAFFIC,
    NOTE_FULL_RATE,
    NOTE_QUEUE_FULL,
    NOTE_OPEN_LIMIT,
    NOTE_SELFTEST_PASS,
    NOTE_SELFTEST_FAIL,
    NOTE_INJECT,
    NOTE_INJECT_REFUSED,
    NUM_NOTES
  } lb_ls_note_e;

endpackage
