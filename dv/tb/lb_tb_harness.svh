// Field build harness on the CUT model, included by the RTL and gate-level tops

  // The top declares CFG and STIM_W, instantiates the design as dut on these signals and
  // drives the signature strobe below. The models stay in the top scope, where the tests
  // reach them by instance name.
  logic                         clk;
  logic                         clk_half;
  logic                         half_phase;
  longint unsigned              edge_count;
  logic                         rst_n;
  logic                         reset_applied;

  apb_req_t                     apb_req;
  apb_rsp_t                     apb_rsp;
  logic                         irq;
  logic                         pmu_req;
  logic                         pmu_gnt;
  logic                         pmu_abort;
  cut_req_t                     cut_req;
  cut_rsp_t                     cut_rsp;
  logic            [      31:0] cut_so;
  logic            [STIM_W-1:0] stim_in;
  logic            [STIM_W-1:0] stim_out;
  logic                         iso_active;
  logic                         fail_lock;
  int unsigned                  window_pulses;

  // Signature strobe of lb_cmp
  logic                  sig_valid;
  logic [INTERVAL_W-1:0] sig_interval;
  logic [    MISR_W-1:0] sig_value;

  // Clocks and reset
  lb_tb_clock u_clock (
      .clk       (clk),
      .clk_half  (clk_half),
      .half_phase(half_phase),
      .edge_count(edge_count)
  );

  // The block starts unreset, as after power-up, and the checks start with the first reset
  initial begin
    rst_n = 1'b1;
    reset_applied = 1'b0;
  end

  // CUT model
  assign cut_rsp.half_phase = half_phase;
  assign cut_rsp.so = cut_so;

  lb_tb_cut u_cut (
      .clk     (clk),
      .clk_half(clk_half),
      .cut_req (cut_req),
      .cut_so  (cut_so),
      .stim    (stim_in)
  );

  // Bus and power models
  lb_tb_apb_bfm u_apb (
      .clk       (clk),
      .edge_count(edge_count),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp)
  );

  lb_tb_pmu u_pmu (
      .clk       (clk),
      .edge_count(edge_count),
      .pmu_req   (pmu_req),
      .pmu_gnt   (pmu_gnt),
      .pmu_abort (pmu_abort)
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
      .window_pulses(window_pulses),
      .pmu_req      (pmu_req),
      .pmu_gnt      (pmu_gnt)
  );

  // Shift and capture timing against the program of the run
  lb_prog_t timing_prog;
  logic     timing_active;

  initial begin
    timing_prog = '0;
    timing_active = 1'b0;
  end

  always @(negedge clk) begin
    if (sb != null) begin
      timing_prog = sb.armed_program();
      timing_active = reset_applied && sb.state == SB_RUN;
    end
  end

  lb_tb_timing_checks u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (timing_active),
      .kill      (pmu_abort || !pmu_gnt),
      .cut_req   (cut_req),
      .half_phase(half_phase),
      .prog      (timing_prog)
  );

  // Monitor: every cycle at its falling edge, into the scoreboard
  lb_tb_scoreboard sb;
  lb_tb_obs_t      obs;

  initial begin
    sb = new(CFG);
    window_pulses = 0;
  end

  always @(negedge clk) begin
    obs.rst_n = rst_n;
    obs.cut = cut_req;
    obs.half_phase = half_phase;
    obs.so = cut_so;
    obs.pmu_req = pmu_req;
    obs.pmu_gnt = pmu_gnt;
    obs.pmu_abort = pmu_abort;
    obs.iso_active = iso_active;
    obs.fail_lock = fail_lock;
    obs.irq = irq;
    obs.sig_valid = sig_valid;
    obs.sig_interval = sig_interval;
    obs.sig_value = sig_value;
    if (reset_applied) sb.sample(edge_count, obs);
  end
