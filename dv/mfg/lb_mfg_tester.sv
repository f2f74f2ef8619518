// Tester model: applies channel data at each chan_strobe of a compressed run
module lb_mfg_tester
  import lb_pkg::*;
  import lb_mfg_model_pkg::*;
(
    input  logic                    clk,
    input  logic                    chan_strobe,
    output logic [NUM_CHANNELS-1:0] chan_in
);
  timeunit 1ns; timeprecision 10ps;

  // The data is valid only in the strobe cycle, and the other cycles get random values, so
  // that a sample taken in the wrong cycle shows up in the care bits
  localparam realtime DRIVE_DELAY = 0.2ns;

  lb_mfg_pattern_set data;
  bit                active;
  int unsigned       patterns;
  int unsigned       strobes_per_load;
  int unsigned       load;
  int unsigned       strobe;
  int unsigned       applied;

  initial begin
    chan_in = '0;
    active  = 1'b0;
    applied = 0;
  end

  // Patterns of the next run; the final unload gets zeros and one extra strobe
  function automatic void load_run(lb_mfg_pattern_set run_data, int unsigned run_patterns);
    data = run_data;
    patterns = run_patterns;
    strobes_per_load = P_INIT + run_data.shift_len;
    load = 0;
    strobe = 0;
    active = 1'b1;
  endfunction

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (active && chan_strobe) begin
      chan_in <= load < patterns ? data.channels(load, strobe) : '0;
      applied++;
      strobe++;
      if (strobe == strobes_per_load + (load == patterns ? 1 : 0)) begin
        strobe = 0;
        load++;
        if (load > patterns) active = 1'b0;
      end
    end else begin
      chan_in <= NUM_CHANNELS'($urandom());
    end
  end

endmodule
