// JTAG bus-functional model: a free-running tck, TMS and TDI driven after the
// falling edge and TDO sampled at the rising edge, as a tester does
`timescale 1ns / 1ps

module lb_tap_jtag_bfm
  import lb_tap_model_pkg::*;
#(
    parameter realtime TCK_PERIOD = 37.3
) (
    output logic tck,
    output logic trst_n,
    output logic tms,
    output logic tdi,
    input  logic tdo,
    input  logic tdo_en
);

  int errors;
  int checks;

  initial begin
    errors = 0;
    checks = 0;
    tck    = 1'b0;
    trst_n = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    forever #(TCK_PERIOD / 2.0) tck = ~tck;
  end

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR jtag @%0t: %s", $time, text);
    end
  endtask

  // One tck cycle: the rising edge that ends it takes tms and tdi
  task automatic step(input bit tms_value, input bit tdi_value, output bit tdo_value,
                      output bit tdo_enabled);
    @(negedge tck);
    #1;
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value   = tdo;
    tdo_enabled = tdo_en;
  endtask

  task automatic move(bit tms_value);
    bit unused_tdo;
    bit unused_en;
    step(tms_value, 1'($urandom), unused_tdo, unused_en);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) move(1'b0);
  endtask

  // Test-Logic-Reset by five TMS ones, then Run-Test/Idle
  task automatic reset_by_tms();
    repeat (5) move(1'b1);
    move(1'b0);
  endtask

  // Test-Logic-Reset by trst_n, at a time not aligned to tck
  task automatic reset_by_trst(realtime low_time);
    trst_n = 1'b0;
    #(low_time);
    trst_n = 1'b1;
  endtask

  task automatic reset_start();
    #(TCK_PERIOD * 1.3);
    trst_n = 1'b1;
    move(1'b0);
  endtask

  // IR scan from Run-Test/Idle back to Run-Test/Idle
  task automatic ir_scan(input logic [3:0] code, output logic [3:0] captured);
    bit out;
    bit enabled;
    move(1'b1);
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < 4; i++) begin
      step(i == 3, code[i], out, enabled);
      captured[i] = out;
      check(enabled, "tdo_en low in Shift-IR");
    end
    move(1'b1);
    move(1'b0);
    check(captured == IR_CAPTURE_VALUE, $sformatf("Capture-IR gave %b", captured));
  endtask

  task automatic select(logic [3:0] code);
    logic [3:0] captured;
    ir_scan(code, captured);
  endtask

  // DR scan up to Exit1-DR, from Run-Test/Idle
  task automatic dr_shift(input int length, input logic [63:0] data_in,
                          output logic [63:0] data_out);
    bit out;
    bit enabled;
    data_out = '0;
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < length; i++) begin
      step(i == length - 1, data_in[i], out, enabled);
      data_out[i] = out;
      check(enabled, "tdo_en low in Shift-DR");
    end
  endtask

  // Full DR scan, Update-DR and back to Run-Test/Idle
  task automatic dr_scan(input int length, input logic [63:0] data_in,
                         output logic [63:0] data_out);
    dr_shift(length, data_in, data_out);
    move(1'b1);
    move(1'b0);
  endtask

  // DR scan that waits in Pause-DR, and its end through Exit2-DR and Update-DR
  task automatic dr_scan_to_pause(input int length, input logic [63:0] data_in,
                                  output logic [63:0] data_out);
    dr_shift(length, data_in, data_out);
    move(1'b0);
  endtask

  task automatic dr_update_from_pause();
    move(1'b1);
    move(1'b1);
    move(1'b0);
  endtask

endmodule
