// Cover points of the TAP and of REGACC, bound into lb_tap

`define LB_COVER(name, expr) \
  name: cover property (@(posedge tck) (expr));

module lb_mfg_cover_tap #(
    parameter int unsigned REGACC_W = 45
) (
    input logic                tck,
    input logic                trst_n,
    input logic                tms,
    input logic                tdi,
    input logic [REGACC_W-1:0] regacc_capture
);

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR_SCAN,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR_SCAN,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  localparam logic [3:0] INSTR_IDCODE = 4'b0001;
  localparam logic [3:0] INSTR_REGACC = 4'b0010;

  // IEEE 1149.1 state machine and instruction, followed from the pins
  tap_state_e state;
  tap_state_e state_next;
  logic [3:0] ir_shift;
  logic [3:0] ir;

  always_comb begin
    unique case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN: state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR: state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN: state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: state_next = tms ? UPDATE_IR : SHIFT_IR;
      default: state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TEST_LOGIC_RESET;
      ir_shift <= '0;
      ir <= INSTR_IDCODE;
    end else begin
      state <= state_next;
      if (state == SHIFT_IR) ir_shift <= {tdi, ir_shift[3:1]};
      if (state == UPDATE_IR) ir <= ir_shift;
      if (state == TEST_LOGIC_RESET) ir <= INSTR_IDCODE;
    end
  end

  `LB_COVER(cp_tap_test_logic_reset, state == TEST_LOGIC_RESET)
  `LB_COVER(cp_tap_run_test_idle, state == RUN_TEST_IDLE)
  `LB_COVER(cp_tap_select_dr_scan, state == SELECT_DR_SCAN)
  `LB_COVER(cp_tap_capture_dr, state == CAPTURE_DR)
  `LB_COVER(cp_tap_shift_dr, state == SHIFT_DR)
  `LB_COVER(cp_tap_exit1_dr, state == EXIT1_DR)
  `LB_COVER(cp_tap_pause_dr, state == PAUSE_DR)
  `LB_COVER(cp_tap_exit2_dr, state == EXIT2_DR)
  `LB_COVER(cp_tap_update_dr, state == UPDATE_DR)
  `LB_COVER(cp_tap_select_ir_scan, state == SELECT_IR_SCAN)
  `LB_COVER(cp_tap_capture_ir, state == CAPTURE_IR)
  `LB_COVER(cp_tap_shift_ir, state == SHIFT_IR)
  `LB_COVER(cp_tap_exit1_ir, state == EXIT1_IR)
  `LB_COVER(cp_tap_pause_ir, state == PAUSE_IR)
  `LB_COVER(cp_tap_exit2_ir, state == EXIT2_IR)
  `LB_COVER(cp_tap_update_ir, state == UPDATE_IR)

  // RESULT of the access before, as captured by a REGACC scan
  logic       regacc_capture_now;
  logic [1:0] result;
  logic       write;

  assign regacc_capture_now = trst_n && state == CAPTURE_DR && ir == INSTR_REGACC;
  assign result = regacc_capture[REGACC_W-1-:2];
  assign write = regacc_capture[REGACC_W-3];

  `LB_COVER(cp_regacc_done, regacc_capture_now && result == 2'd0)
  `LB_COVER(cp_regacc_busy, regacc_capture_now && result == 2'd1)
  `LB_COVER(cp_regacc_refused, regacc_capture_now && result == 2'd2)
  `LB_COVER(cp_regacc_abandoned, regacc_capture_now && result == 2'd3)
  `LB_COVER(cp_regacc_busy_read, regacc_capture_now && result == 2'd1 && !write)
  `LB_COVER(cp_regacc_abandoned_read, regacc_capture_now && result == 2'd3 && !write)

endmodule

bind lb_tap lb_mfg_cover_tap #(
    .REGACC_W(REGACC_W)
) u_cover (
    .tck           (tck),
    .trst_n        (trst_n),
    .tms           (tms),
    .tdi           (tdi),
    .regacc_capture(regacc_capture)
);

`undef LB_COVER
