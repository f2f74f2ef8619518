// JTAG TAP controller with a 4-bit instruction register and one shared data
// register. The data register is as long as REGACC, and each instruction
// shifts TDI in at the top bit of its own length, so every register shifts
// out least significant bit first. Updates take effect at the rising edge
// that leaves Update-IR or Update-DR, and TDO changes on the falling edge.
module lb_tap #(
    parameter logic [31:0] IDCODE = 32'h0000_0001,
    parameter int unsigned STATUS_W = 8,
    parameter int unsigned REGACC_W = 45
) (
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    input  logic [STATUS_W-1:0] status,
    input  logic [REGACC_W-1:0] regacc_capture,
    output logic [REGACC_W-1:0] regacc_value,
    output logic                regacc_update,
    output logic                tap_reset
);

  localparam int unsigned IR_W = 4;
  localparam int unsigned BYPASS_W = 1;
  localparam int unsigned IDCODE_W = $bits(IDCODE);

  // Instructions, every other code selects BYPASS
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [IR_W-1:0] IR_REGACC = 4'b0010;
  localparam logic [IR_W-1:0] IR_STATUS = 4'b0011;

  // Controller states, in the encoding of the standard's BSDL state table
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR_SCAN   = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR_SCAN   = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_TEST_IDLE    = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  tap_state_e                state_q;
  tap_state_e                state_d;
  logic       [    IR_W-1:0] ir_shift_q;
  logic       [    IR_W-1:0] instruction_q;
  logic       [REGACC_W-1:0] dr_q;
  logic       [REGACC_W-1:0] dr_shifted;
  logic       [REGACC_W-1:0] dr_captured;
  logic                      serial_out;

  // State machine
  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_d = tms ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // Instruction register, IDCODE after reset
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q    <= '0;
      instruction_q <= IR_IDCODE;
    end else begin
      unique case (state_q)
        TAP_TEST_LOGIC_RESET: instruction_q <= IR_IDCODE;
        TAP_CAPTURE_IR:       ir_shift_q <= IR_CAPTURE;
        TAP_SHIFT_IR:         ir_shift_q <= {tdi, ir_shift_q[IR_W-1:1]};
        TAP_UPDATE_IR:        instruction_q <= ir_shift_q;
        default:              ;
      endcase
    end
  end

  // Data register capture
  always_comb begin
    dr_captured = '0;
    unique case (instruction_q)
      IR_IDCODE: dr_captured[IDCODE_W-1:0] = IDCODE;
      IR_REGACC: dr_captured = regacc_capture;
      IR_STATUS: dr_captured[STATUS_W-1:0] = status;
      default:   dr_captured[BYPASS_W-1:0] = '0;
    endcase
  end

  // Data register shift, TDI enters at the top bit of the selected length
  always_comb begin
    dr_shifted = dr_q;
    unique case (instruction_q)
      IR_IDCODE: dr_shifted[IDCODE_W-1:0] = {tdi, dr_q[IDCODE_W-1:1]};
      IR_REGACC: dr_shifted = {tdi, dr_q[REGACC_W-1:1]};
      IR_STATUS: dr_shifted[STATUS_W-1:0] = {tdi, dr_q[STATUS_W-1:1]};
      default:   dr_shifted[BYPASS_W-1:0] = tdi;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_q <= '0;
    end else if (state_q == TAP_CAPTURE_DR) begin
      dr_q <= dr_captured;
    end else if (state_q == TAP_SHIFT_DR) begin
      dr_q <= dr_shifted;
    end
  end

  // TDO on the falling edge
  assign serial_out = (state_q == TAP_SHIFT_IR) ? ir_shift_q[0] : dr_q[0];

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo    <= serial_out;
      tdo_en <= (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR);
    end
  end

  // Register access
  assign regacc_value  = dr_q;
  assign regacc_update = (state_q == TAP_UPDATE_DR) && (instruction_q == IR_REGACC);
  assign tap_reset     = (state_q == TAP_TEST_LOGIC_RESET);

`ifndef SYNTHESIS
  property p_idcode_in_reset;
    @(posedge tck) disable iff (!trst_n) tap_reset |=> instruction_q == IR_IDCODE;
  endproperty
  a_idcode_in_reset :
  assert property (p_idcode_in_reset);

  property p_five_ones_reset;
    @(posedge tck) disable iff (!trst_n) tms [* 5] |=> tap_reset;
  endproperty
  a_five_ones_reset :
  assert property (p_five_ones_reset);

  property p_update_once;
    @(posedge tck) disable iff (!trst_n) regacc_update |=> !regacc_update;
  endproperty
  a_update_once :
  assert property (p_update_once);
`endif

endmodule
