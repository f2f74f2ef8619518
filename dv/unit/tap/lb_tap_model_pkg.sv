// Reference model of the TAP and of its REGACC layout
package lb_tap_model_pkg;

  // TAP controller states, numbered as in the state table of IEEE 1149.1 BSDL
  typedef enum logic [3:0] {
    EXIT2_DR         = 4'h0,
    EXIT1_DR         = 4'h1,
    SHIFT_DR         = 4'h2,
    PAUSE_DR         = 4'h3,
    SELECT_IR_SCAN   = 4'h4,
    UPDATE_DR        = 4'h5,
    CAPTURE_DR       = 4'h6,
    SELECT_DR_SCAN   = 4'h7,
    EXIT2_IR         = 4'h8,
    EXIT1_IR         = 4'h9,
    SHIFT_IR         = 4'hA,
    PAUSE_IR         = 4'hB,
    RUN_TEST_IDLE    = 4'hC,
    UPDATE_IR        = 4'hD,
    CAPTURE_IR       = 4'hE,
    TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  localparam int NUM_TAP_STATES = 16;

  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    case (state)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   return tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      default:          return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;  // UPDATE_IR
    endcase
  endfunction

  // Shortest TMS sequence from Test-Logic-Reset to a state, LSB first
  function automatic int tap_path(tap_state_e target, output bit [31:0] tms_bits);
    tap_state_e frontier[$];
    int         depth[tap_state_e];
    bit  [31:0] path[tap_state_e];
    tap_state_e state;
    tap_state_e next;
    frontier.push_back(TEST_LOGIC_RESET);
    depth[TEST_LOGIC_RESET] = 0;
    path[TEST_LOGIC_RESET]  = '0;
    while (frontier.size() > 0) begin
      state = frontier.pop_front();
      for (int tms = 0; tms < 2; tms++) begin
        next = tap_next(state, bit'(tms));
        if (!depth.exists(next)) begin
          depth[next] = depth[state] + 1;
          path[next] = path[state];
          path[next][depth[state]] = bit'(tms);
          frontier.push_back(next);
        end
      end
    end
    tms_bits = path[target];
    return depth[target];
  endfunction

  // JTAG codes and register access layout
  localparam logic [3:0] IR_CAPTURE_VALUE = 4'b0101;
  localparam logic [3:0] CODE_IDCODE = 4'b0001;
  localparam logic [3:0] CODE_REGACC = 4'b0010;
  localparam logic [3:0] CODE_STATUS = 4'b0011;
  localparam logic [3:0] CODE_BYPASS = 4'b1111;
  localparam int REGACC_LEN = 45;
  localparam int STATUS_LEN = 8;
  localparam int IDCODE_LEN = 32;

  localparam logic [1:0] RESULT_DONE = 2'd0;
  localparam logic [1:0] RESULT_BUSY = 2'd1;
  localparam logic [1:0] RESULT_REFUSED = 2'd2;
  localparam logic [1:0] RESULT_ABANDONED = 2'd3;

  typedef struct packed {
    logic [1:0]  result;
    logic        write;
    logic [9:0]  addr;
    logic [31:0] data;
  } regacc_t;

endpackage
