// Manufacturing build on the CUT model, with the JTAG driver, the tester model and both
// scoreboards (weighted runs on the field scoreboard, compressed runs on their own)
module lb_mfg_tb_top;
  timeunit 1ns; timeprecision 10ps;

  import lb_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;
  import lb_mfg_model_pkg::*;

  localparam lb_cfg_t CFG = lb_mfg_cfg_pkg::CFG;
  localparam int unsigned STIM_W = int'(CFG.stim_width);

  logic                                                  clk;
  logic                                                  clk_half;
  logic                                                  half_phase;
  longint unsigned                                       edge_count;
  logic                                                  rst_n;
  logic                                                  reset_applied;

  apb_req_t                                              apb_req;
  apb_req_t                                              apb_bfm_req;
  apb_req_t                                              apb_direct_req;
  logic                                                  apb_direct;
  apb_rsp_t                                              apb_rsp;
  logic                                                  irq;
  logic                                                  pmu_req;
  logic                                                  pmu_gnt;
  logic                                                  pmu_abort;
  cut_req_t                                              cut_req;
  cut_rsp_t                                              cut_rsp;
  logic            [  NUM_CHAINS-1:0]                    cut_so;
  logic            [      STIM_W-1:0]                    stim_in;
  logic            [      STIM_W-1:0]                    stim_out;
  logic                                                  iso_active;
  logic                                                  fail_lock;
  int unsigned                                           window_pulses;

  logic                                                  tck;
  logic                                                  trst_n;
  logic                                                  tms;
  logic                                                  tdi;
  logic                                                  tdo;
  logic                                                  tdo_en;
  logic            [NUM_CHANNELS-1:0]                    chan_in;
  logic            [NUM_CHANNELS-1:0]                    chan_out;
  logic                                                  chan_strobe;

  logic            [  NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] cells;

  // Clocks and reset at 600 MHz
  lb_tb_clock #(
      .HALF_PERIOD(0.83ns)
  ) u_clock (
      .clk       (clk),
      .clk_half  (clk_half),
      .half_phase(half_phase),
      .edge_count(edge_count)
  );

  initial begin
    rst_n = 1'b1;
    reset_applied = 1'b0;
    apb_direct = 1'b0;
    apb_direct_req = '0;
  end

  // A test can drive APB itself, for access phases back to back
  assign apb_req = apb_direct ? apb_direct_req : apb_bfm_req;

  // Design
  assign cut_rsp.half_phase = half_phase;
  assign cut_rsp.so = cut_so;

  lb_mfg #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .irq        (irq),
      .pmu_req    (pmu_req),
      .pmu_gnt    (pmu_gnt),
      .pmu_abort  (pmu_abort),
      .cut_req    (cut_req),
      .cut_rsp    (cut_rsp),
      .stim_in    (stim_in),
      .stim_out   (stim_out),
      .iso_active (iso_active),
      .fail_lock  (fail_lock),
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .chan_in    (chan_in),
      .chan_out   (chan_out),
      .chan_strobe(chan_strobe)
  );

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim_in)
  );

  // Cell peek for the care-bit checks
  assign cells = u_cut.cell_q;

  // Bus, power, JTAG and tester models
  lb_tb_apb_bfm u_apb (
      .clk       (clk),
      .edge_count(edge_count),
      .apb_req   (apb_bfm_req),
      .apb_rsp   (apb_rsp)
  );

  lb_tb_pmu u_pmu (
      .clk       (clk),
      .edge_count(edge_count),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort)
  );

  lb_mfg_jtag_bfm u_jtag (
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  lb_mfg_tester u_tester (
      .clk        (clk),
      .chan_strobe(chan_strobe),
      .chan_in    (chan_in)
  );

  // Invariants
  lb_tb_checks #(
      .STIM_W   (STIM_W),
      .STIM_SAFE(CFG.stim_safe[STIM_W-1:0])
  ) u_checks (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (reset_applied),
      .cut_req      (cut_req),
      .half_phase   (half_phase),
      .iso_active   (iso_active),
      .stim_in      (stim_in),
      .stim_out     (stim_out),
      .window_pulses(window_pulses)
  );

  // Monitor: every cycle at its falling edge. Weighted runs and idle time go to the field
  // scoreboard, compressed runs to their own, and a reset to both.
  lb_tb_scoreboard sb;
  lb_mfg_comp_sb   comp_sb;
  lb_mfg_obs_t     obs;

  initial begin
    sb = new(CFG);
    comp_sb = new(CFG);
    window_pulses = 0;
  end

  always @(negedge clk) begin
    obs.base.rst_n = rst_n;
    obs.base.cut = cut_req;
    obs.base.half_phase = half_phase;
    obs.base.so = cut_so;
    obs.base.pmu_req = pmu_req;
    obs.base.pmu_gnt = pmu_gnt;
    obs.base.pmu_abort = pmu_abort;
    obs.base.iso_active = iso_active;
    obs.base.fail_lock = fail_lock;
    obs.base.irq = irq;
    obs.base.sig_valid = dut.u_core.sig_valid;
    obs.base.sig_interval = dut.u_core.sig_interval;
    obs.base.sig_value = dut.u_core.sig_value;
    obs.chan_in = chan_in;
    obs.chan_out = chan_out;
    obs.chan_strobe = chan_strobe;
    if (reset_applied) begin
      if (!comp_sb.busy() || !rst_n) sb.sample(edge_count, obs.base);
      comp_sb.sample(edge_count, obs);
      if (comp_sb.state == COMP_RUN && comp_sb.run.cells_due)
        comp_sb.check_cells(edge_count, cells);
    end
  end

  // Test state, shared by the test class and the watchdog
  // The exit status comes from the C library, so the result stays the last line of the log
  import "DPI-C" function void exit(input int status);

  localparam logic [APB_ADDR_W-1:0] UNMAPPED[8] = '{
      12'h00C,
      12'h048,
      12'h0FC,
      12'h18C,
      12'h1BC,
      12'h240,
      12'h340,
      12'hFFC
  };

  lb_mfg_regs              regs = new(CFG.post);
  lb_mfg_pattern_set       pattern_sets                   [$];
  longint unsigned         watchdog_limit = 64'd4_000_000;
  longint unsigned         reset_release_edge;
  bit                      busy_expected;
  bit                      post_pending_expected;
  bit                      done_expected;
  bit                      missed_tick_expected;
  bit                      jtag_refused_expected;
  bit                      abandoned_seen;
  bit                      refused_known = 1'b1;
  bit                      abandoned_known = 1'b1;
  lb_err_e                 err_expected;
  logic              [3:0] ir_loaded;
  int unsigned             resets_seen;

  // End of every test: the last line is PASS or FAIL
  task automatic finish_test();
    int unsigned failures;
    failures = sb.errors + comp_sb.errors + u_checks.failures + u_apb.wait_errors + u_jtag.errors;
    $display("%0d cycles, %0d checks, %0d JTAG checks, %0d errors", edge_count,
             sb.checks + comp_sb.checks, u_jtag.checks, failures);
    if (comp_sb.runs != 0) begin
      $display("%0d compressed runs: %0d care bits, %0d chan_out compares (%0d not zero)",
               comp_sb.runs, comp_sb.care_checks, comp_sb.out_checks, comp_sb.out_nonzero);
    end
    if (failures == 0) begin
      $display("PASS");
      exit(0);
    end
    $display("FAIL");
    exit(1);
  endtask


  // The tests are methods of one class, because Verilator would otherwise inline every
  // task into a single process and the C++ compile would take many minutes
  class lb_mfg_tests;
    `include "lb_mfg_test_lib.svh"
    `include "tap_states.svh"
    `include "regacc.svh"
    `include "jtag_start.svh"
    `include "comp_tests.svh"
    `include "mode_switch.svh"
    `include "status_poll.svh"
    `include "jtag_ends.svh"
    `include "jtag_stopped_tck.svh"
    `include "gls_jtag.svh"
  endclass

  lb_mfg_tests tests;

  initial begin
    string name;
    string path;
    int unsigned seed;
    tests = new();
    if (!$value$plusargs("TEST=%s", name)) name = "tap_states";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // First pass of a compressed test: write what the encoder must produce, then stop
    if ($value$plusargs("cube_request=%s", path)) begin
      lb_mfg_request_t requests[$];
      tests.pattern_requests(name, requests);
      if (!write_request(path, CFG, requests)) begin
        $display("cannot write %s", path);
        $display("FAIL");
        exit(1);
      end
      $display("%0d pattern runs requested in %s", requests.size(), path);
      $display("PASS");
      exit(0);
    end
    if ($value$plusargs("patterns=%s", path)) begin
      string problem;
      problem = read_patterns(path, pattern_sets);
      if (problem != "") sb.error(0, problem);
      else $display("%0d pattern runs read from %s", pattern_sets.size(), path);
    end

    $display("test %s, seed %0d, %s build", name, seed, CFG.post_enable ? "POST" : "no-POST");
    case (name)
      "tap_states": tests.tap_states();
      "regacc": tests.regacc();
      "jtag_start": tests.jtag_start();
      "comp_default": tests.comp_default();
      "comp_mixed": tests.comp_mixed();
      "mode_switch": tests.mode_switch();
      "status_poll": tests.status_poll();
      "jtag_ends": tests.jtag_ends();
      "jtag_stopped_tck": tests.jtag_stopped_tck();
      "gls_jtag": tests.gls_jtag();
      default: sb.error(edge_count, $sformatf("unknown test %s", name));
    endcase
    finish_test();
  end

  // Watchdog
  always @(posedge clk) begin
    if (edge_count > watchdog_limit) begin
      sb.error(edge_count, $sformatf("watchdog: no end after %0d cycles", watchdog_limit));
      finish_test();
    end
  end

endmodule
