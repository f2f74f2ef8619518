// 4-state run of the lb_field netlist on the CUT model: no X may reach the MISR
module lb_xcheck_tb;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_const_pkg::*;

  `include "lb_xcheck_program.svh"

  localparam realtime HALF_PERIOD = 0.833ns;
  localparam int unsigned STIM_W = lb_tb_cut_pkg::STIM_W;
  localparam longint unsigned LOAD_CYCLES = XCHECK_LEN * XCHECK_DIV;
  localparam longint unsigned PERIOD = LOAD_CYCLES + XCHECK_WINDOW;
  localparam int unsigned LOADS = XCHECK_PATTERNS * XCHECK_INTERVALS;
  localparam longint unsigned WATCHDOG = 40_000;

  logic                    clk;
  logic                    clk_half;
  logic                    half_phase;
  longint unsigned         edge_count;
  logic                    rst_n;
  logic                    irq;
  logic                    pmu_req;
  logic                    pmu_gnt;
  logic                    pmu_abort;
  logic                    iso_active;
  logic                    fail_lock;
  logic [$bits(apb_req_t)-1:0] apb_req;
  logic [$bits(apb_rsp_t)-1:0] apb_rsp;
  logic [$bits(cut_req_t)-1:0] cut_req_bits;
  cut_req_t                cut_req;
  cut_rsp_t                cut_rsp;
  logic [NUM_CHAINS-1:0]   cut_so;
  logic [STIM_W-1:0]       stim_in;
  logic [STIM_W-1:0]       stim_out;

  int unsigned             errors;
  int unsigned             checks;
  int unsigned             signatures;
  longint unsigned         misr_known_cycles;
  longint unsigned         x_unload_cycles;
  longint unsigned         cycle0;
  longint unsigned         done_cycle;
  logic                    released;
  logic                    running;
  logic                    finished;

  // Our own fold of the observed unload samples, by the response rules
  int unsigned             lengths        [NUM_CHAINS];
  logic [MISR_W-1:0]       fold;
  logic [MISR_W-1:0]       expected       [XCHECK_INTERVALS];
  int unsigned             folded;
  longint unsigned         t;
  longint unsigned         load;
  longint unsigned         offset;
  int unsigned             sample;
  int unsigned             pattern;
  logic [NUM_CHAINS-1:0]   valid;

  function automatic logic [MISR_W-1:0] misr_next(input logic [MISR_W-1:0] state,
                                                  input logic [NUM_CHAINS-1:0] bits);
    logic [MISR_W-1:0] spread;
    spread = '0;
    for (int c = 0; c < NUM_CHAINS; c++) spread[2*c] = bits[c];
    return {state[MISR_W-2:0], 1'b0} ^ (state[MISR_W-1] ? MISR_POLY : '0) ^ spread;
  endfunction

  lb_tb_clock #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_clock (
      .clk       (clk),
      .clk_half  (clk_half),
      .half_phase(half_phase),
      .edge_count(edge_count)
  );

  // Design netlist and CUT
  assign cut_req = cut_req_bits;
  assign cut_rsp.half_phase = half_phase;
  assign cut_rsp.so = cut_so;
  assign apb_req = '0;

  lb_xcheck_field dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq       (irq),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort),
      .cut_req   (cut_req_bits),
      .cut_rsp   (cut_rsp),
      .stim_in   (stim_in),
      .stim_out  (stim_out),
      .iso_active(iso_active),
      .fail_lock (fail_lock)
  );

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim_in)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("%0d: ERROR %s", edge_count, what);
    end
  endfunction

  // PMU: grant a few cycles after the request, release when it falls
  int unsigned request_cycles;

  always @(posedge clk) begin
    if (!pmu_req) begin
      request_cycles <= 0;
      pmu_gnt <= #0.3ns 1'b0;
    end else begin
      request_cycles <= request_cycles + 1;
      if (request_cycles == 6) pmu_gnt <= #0.3ns 1'b1;
    end
  end

  // Every cycle after the reset release: known controls, and a MISR that holds no X
  always @(negedge clk) begin
    if (released) begin
      check(!$isunknown(cut_req_bits) && !$isunknown(pmu_req) && !$isunknown(iso_active) &&
              !$isunknown(stim_out) && !$isunknown(fail_lock) && !$isunknown(irq),
            $sformatf("unknown control output: cut_req %h", cut_req_bits));
      if ($isunknown(dut.\u_field.u_core.u_cmp.misr )) begin
        check(1'b0, $sformatf("MISR %h holds X", dut.\u_field.u_core.u_cmp.misr ));
      end else begin
        misr_known_cycles++;
      end
      if (dut.\u_field.u_core.sig_valid ) begin
        signatures++;
        check(!$isunknown(dut.\u_field.u_core.sig_value ) &&
                !$isunknown(dut.\u_field.u_core.sig_interval ),
              $sformatf("signature %0d = %h", dut.\u_field.u_core.sig_interval ,
                        dut.\u_field.u_core.sig_value ));
        check(folded > dut.\u_field.u_core.sig_interval  &&
                dut.\u_field.u_core.sig_value  === expected[dut.\u_field.u_core.sig_interval ],
              $sformatf("signature %0d = %h, our fold %h", dut.\u_field.u_core.sig_interval ,
                        dut.\u_field.u_core.sig_value ,
                        expected[dut.\u_field.u_core.sig_interval ]));
        $display("%0d: signature of interval %0d = %h", edge_count,
                 dut.\u_field.u_core.sig_interval , dut.\u_field.u_core.sig_value );
      end
      if (cut_req.test_mode && !running) begin
        running = 1'b1;
        cycle0 = edge_count;
      end
      // Unload sample s of pattern q is still on so in the first cycle of shift period s
      if (running && !finished && edge_count - cycle0 >= T_ENTRY) begin
        t = edge_count - cycle0;
        load = (t - T_ENTRY) / PERIOD;
        offset = (t - T_ENTRY) % PERIOD;
        if (load >= 1 && load <= LOADS && offset < LOAD_CYCLES && offset % XCHECK_DIV == 0) begin
          sample = int'(offset / XCHECK_DIV);
          pattern = int'(load) - 1;
          if (pattern % XCHECK_PATTERNS == 0 && sample == 0) fold = '0;
          for (int c = 0; c < NUM_CHAINS; c++) valid[c] = sample < lengths[c];
          valid = valid & ~lb_tb_cut_pkg::X_SOURCE_CHAINS;
          fold = misr_next(fold, cut_so & valid);
          check(!$isunknown(fold), $sformatf("X in our fold at pattern %0d sample %0d", pattern,
                                             sample));
          if (pattern % XCHECK_PATTERNS == XCHECK_PATTERNS - 1 && sample == XCHECK_LEN - 1) begin
            expected[pattern/XCHECK_PATTERNS] = fold;
            folded++;
          end
        end
      end
      if (running && cut_req.se && $isunknown(cut_so & lb_tb_cut_pkg::X_SOURCE_CHAINS)) begin
        x_unload_cycles++;
      end
      if (running && !pmu_req && !finished) begin
        finished = 1'b1;
        done_cycle = edge_count;
      end
    end
  end

  initial begin
    errors = 0;
    checks = 0;
    signatures = 0;
    folded = 0;
    fold = '0;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = lb_tb_cut_pkg::chain_length(c);
    misr_known_cycles = 0;
    x_unload_cycles = 0;
    released = 1'b0;
    running = 1'b0;
    finished = 1'b0;
    pmu_gnt = 1'b0;
    pmu_abort = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.3ns;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    released = 1'b1;

    // POST starts by itself at the release
    while (!finished && edge_count < WATCHDOG) @(posedge clk);
    repeat (4) @(posedge clk);
    check(finished, "POST did not end");
    check(signatures == XCHECK_INTERVALS && folded == XCHECK_INTERVALS,
          $sformatf("%0d signatures and %0d folds, expected %0d", signatures, folded,
                    XCHECK_INTERVALS));
    check(x_unload_cycles != 0, "the X sources never showed X on their scan outputs");
    $display("POST from cycle %0d to %0d, MISR known in %0d cycles", cycle0, done_cycle,
             misr_known_cycles);
    $display("X on the scan outputs of the masked chains in %0d unload cycles", x_unload_cycles);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
