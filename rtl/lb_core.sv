// Lindsborg-LBIST integration of every unit, shared by both builds.
// lb_occ owns the pattern timing and drives registered strobes one cycle ahead
// of the units that act on them. lb_pwr owns the CUT control output flops so
// that the PMU kill path reaches them without passing the sequencer. The
// pattern datapath (PRPG, hold, compactor) runs on a gated clock that is only
// enabled while a run is active.
module lb_core
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    parameter type apb_req_t = lb_pkg::apb_req_t,
    parameter type apb_rsp_t = lb_pkg::apb_rsp_t,
    parameter type cut_req_t = lb_pkg::cut_req_t,
    parameter type cut_rsp_t = lb_pkg::cut_rsp_t,
    localparam int unsigned STIM_W = int'(CFG.stim_width)
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output logic     irq,

    output logic pmu_req,
    input  logic pmu_gnt,
    input  logic pmu_abort,

    output cut_req_t cut_req,
    input  cut_rsp_t cut_rsp,

    input  logic [STIM_W-1:0] stim_in,
    output logic [STIM_W-1:0] stim_out,
    output logic              iso_active,
    output logic              fail_lock,

    // Manufacturing start, tied off in the field build
    input  logic                    tck,
    input  logic                    trst_n,
    input  logic                    tms,
    input  logic                    tdi,
    output logic                    tdo,
    output logic                    tdo_en,
    input  logic [NUM_CHANNELS-1:0] chan_in,
    output logic [NUM_CHANNELS-1:0] chan_out,
    output logic                    chan_strobe
);

  // Reset
  logic                        rst_sync_n;

  // Manufacturing start and JTAG register access
  logic                        jtag_start;
  logic                        jtag_start_ok;
  logic                        jtag_valid;
  logic                        jtag_write;
  logic       [APB_ADDR_W-1:2] jtag_addr;
  logic       [APB_DATA_W-1:0] jtag_wdata;
  logic                        jtag_done;
  logic                        jtag_error;
  logic       [APB_DATA_W-1:0] jtag_rdata;

  // Register file
  lb_prog_t                    prog;
  lb_status_t                  status;
  logic                        apb_start;
  logic                        apb_start_ok;
  logic                        clear_done;
  logic                        clear_missed;
  logic                        irq_enable;

  // Sequencer
  logic                        busy;
  logic                        run_active;
  lb_pat_t                     pat;
  logic       [    PRPG_W-1:0] pat_seed;
  logic       [    HOLD_W-1:0] pat_hold_seed;
  logic       [NUM_CHAINS-1:0] pat_unload_mask;
  logic                        run_go;
  logic                        hold_reset;
  logic                        keep_isolation;

  // Power
  logic                        run_start;
  logic                        kill;
  logic                        pwr_end;
  lb_end_e                     pwr_end_code;
  logic                        granted;

  // Timing strobes
  logic                        occ_se_next;
  logic                        occ_clk_en_core_next;
  logic                        occ_clk_en_half_next;
  logic                        occ_prep;
  logic                        occ_advance;
  logic                        occ_shift_load;
  logic                        occ_so_release;
  logic                        occ_so_engage;
  logic                        occ_unload_done;
  logic                        occ_chan_strobe;

  // Datapath
  logic                        clk_data;
  logic       [NUM_CHAINS-1:0] weighted;
  logic                        sig_valid;
  logic       [INTERVAL_W-1:0] sig_interval;
  logic       [    MISR_W-1:0] sig_value;

  // Compressed scan
  logic                        compressed;
  logic       [NUM_CHAINS-1:0] decompressed;
  logic                        cmp_sample_valid;
  logic       [NUM_CHAINS-1:0] cmp_sample_kept;

  lb_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  lb_acc #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .apb_req      (apb_req),
      .apb_rsp      (apb_rsp),
      .prog         (prog),
      .status       (status),
      .busy         (busy),
      .apb_start    (apb_start),
      .apb_start_ok (apb_start_ok),
      .clear_done   (clear_done),
      .clear_missed (clear_missed),
      .irq_enable   (irq_enable),
      .jtag_valid   (jtag_valid),
      .jtag_write   (jtag_write),
      .jtag_addr    (jtag_addr),
      .jtag_wdata   (jtag_wdata),
      .jtag_done    (jtag_done),
      .jtag_error   (jtag_error),
      .jtag_rdata   (jtag_rdata),
      .jtag_start   (jtag_start),
      .jtag_start_ok(jtag_start_ok),
      .sig_valid    (sig_valid),
      .sig_interval (sig_interval),
      .sig_value    (sig_value)
  );

  lb_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .prog           (prog),
      .apb_start      (apb_start),
      .apb_start_ok   (apb_start_ok),
      .jtag_start     (jtag_start),
      .jtag_start_ok  (jtag_start_ok),
      .clear_done     (clear_done),
      .clear_missed   (clear_missed),
      .status         (status),
      .busy           (busy),
      .run_active     (run_active),
      .prep           (occ_prep),
      .pat            (pat),
      .pat_seed       (pat_seed),
      .pat_hold_seed  (pat_hold_seed),
      .pat_unload_mask(pat_unload_mask),
      .sig_valid      (sig_valid),
      .sig_interval   (sig_interval),
      .sig_value      (sig_value),
      .run_go         (run_go),
      .hold_reset     (hold_reset),
      .keep_isolation (keep_isolation),
      .run_start      (run_start),
      .kill           (kill),
      .granted        (granted),
      .pwr_end        (pwr_end),
      .pwr_end_code   (pwr_end_code)
  );

  lb_pwr u_pwr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .pmu_req         (pmu_req),
      .pmu_gnt         (pmu_gnt),
      .pmu_abort       (pmu_abort),
      .half_phase      (cut_rsp.half_phase),
      .rereset         (prog.rereset),
      .iso_hold        (prog.iso_hold),
      .grant_timeout   (prog.grant_timeout),
      .run_go          (run_go),
      .hold_reset      (hold_reset),
      .keep_isolation  (keep_isolation),
      .se_next         (occ_se_next),
      .clk_en_core_next(occ_clk_en_core_next),
      .clk_en_half_next(occ_clk_en_half_next),
      .unload_done     (occ_unload_done),
      .run_start       (run_start),
      .kill            (kill),
      .granted         (granted),
      .pwr_end         (pwr_end),
      .pwr_end_code    (pwr_end_code),
      .cut_test_mode   (cut_req.test_mode),
      .cut_se          (cut_req.se),
      .cut_clk_en_core (cut_req.clk_en_core),
      .cut_clk_en_half (cut_req.clk_en_half),
      .cut_rst_n       (cut_req.rst_n),
      .iso_active      (iso_active)
  );

  // Compressed mode exists only in the manufacturing build
  assign compressed = CFG.mfg && prog.compressed;

  lb_occ u_occ (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .shift_len       (prog.shift_len),
      .shift_div       (prog.shift_div),
      .window          (prog.window),
      .core_pulses     (prog.core_pulses),
      .half_pulses     (prog.half_pulses),
      .stagger         (prog.stagger),
      .se_lead         (prog.se_lead),
      .se_trail        (prog.se_trail),
      .se_settle       (prog.se_settle),
      .so_release_lead (prog.so_release),
      .compressed      (compressed),
      .run_start       (run_start),
      .kill            (kill),
      .final_load      (pat.final_load),
      .half_phase      (cut_rsp.half_phase),
      .se_next         (occ_se_next),
      .clk_en_core_next(occ_clk_en_core_next),
      .clk_en_half_next(occ_clk_en_half_next),
      .prep            (occ_prep),
      .advance         (occ_advance),
      .shift_load      (occ_shift_load),
      .so_release      (occ_so_release),
      .so_engage       (occ_so_engage),
      .unload_done     (occ_unload_done),
      .chan_strobe     (occ_chan_strobe)
  );

  // Pattern datapath clock
  lb_clk_gate u_clk_gate_data (
      .clk    (clk),
      .enable (run_active),
      .test_en(1'b0),
      .clk_out(clk_data)
  );

  lb_prpg u_prpg (
      .clk         (clk_data),
      .rst_n       (rst_sync_n),
      .prep        (occ_prep),
      .pat         (pat),
      .seed        (pat_seed),
      .advance     (occ_advance),
      .weight_plane(prog.weight_plane),
      .weighted    (weighted)
  );

  lb_hold u_hold (
      .clk         (clk_data),
      .rst_n       (rst_sync_n),
      .run_start   (run_start),
      .kill        (kill),
      .prep        (occ_prep),
      .pat         (pat),
      .hold_seed   (pat_hold_seed),
      .advance     (occ_advance),
      .shift_load  (occ_shift_load),
      .so_release  (occ_so_release),
      .so_engage   (occ_so_engage),
      .unload_done (occ_unload_done),
      .density     (prog.hold_density),
      .hold_enable (prog.hold_enable),
      .weighted    (weighted),
      .compressed  (compressed),
      .decompressed(decompressed),
      .cut_si      (cut_req.si),
      .cut_so_gate (cut_req.so_gate)
  );

  lb_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk         (clk_data),
      .rst_n       (rst_sync_n),
      .cut_so      (cut_rsp.so),
      .shift_load  (occ_shift_load),
      .prep        (occ_prep),
      .pat         (pat),
      .unload_mask (pat_unload_mask),
      .shift_len   (prog.shift_len),
      .compressed  (compressed),
      .comp_mask   (prog.compactor_mask),
      .sig_valid   (sig_valid),
      .sig_interval(sig_interval),
      .sig_value   (sig_value),
      .sample_valid(cmp_sample_valid),
      .sample_kept (cmp_sample_kept)
  );

  // Manufacturing parts, removed from the field build
  if (CFG.mfg) begin : g_mfg
    // TAP and register access bridge
    lb_jtag_bridge #(
        .CFG(CFG)
    ) u_jtag (
        .tck         (tck),
        .trst_n      (trst_n),
        .tms         (tms),
        .tdi         (tdi),
        .tdo         (tdo),
        .tdo_en      (tdo_en),
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .status      (status),
        .access_valid(jtag_valid),
        .access_write(jtag_write),
        .access_addr (jtag_addr),
        .access_wdata(jtag_wdata),
        .access_done (jtag_done),
        .access_error(jtag_error),
        .access_rdata(jtag_rdata)
    );

    // Decompressor and compactor
    lb_decomp u_decomp (
        .clk     (clk_data),
        .rst_n   (rst_sync_n),
        .prep    (occ_prep),
        .strobe  (occ_chan_strobe),
        .chan_in (chan_in),
        .chain_in(decompressed)
    );

    lb_compact u_compact (
        .clk         (clk_data),
        .rst_n       (rst_sync_n),
        .compressed  (compressed),
        .prep        (occ_prep),
        .sample_valid(cmp_sample_valid),
        .sample_kept (cmp_sample_kept),
        .chan_out    (chan_out)
    );

    assign chan_strobe = occ_chan_strobe;
  end else begin : g_field
    assign jtag_valid   = 1'b0;
    assign jtag_write   = 1'b0;
    assign jtag_addr    = '0;
    assign jtag_wdata   = '0;
    assign tdo          = 1'b0;
    assign tdo_en       = 1'b0;
    assign chan_out     = '0;
    assign chan_strobe  = 1'b0;
    assign decompressed = '0;
  end

  // Stimulation clamps
  for (genvar bit_index = 0; bit_index < STIM_W; bit_index++) begin : g_iso
    lb_iso_cell u_iso (
        .data_in (stim_in[bit_index]),
        .isolate (iso_active),
        .safe    (CFG.stim_safe[bit_index]),
        .data_out(stim_out[bit_index])
    );
  end

  assign fail_lock = status.lock;
  assign irq       = status.done & irq_enable;

  // Invariants
`ifndef SYNTHESIS
  property p_enables_need_test_mode;
    @(posedge clk) disable iff (!rst_sync_n)
      (cut_req.clk_en_core || cut_req.clk_en_half || cut_req.se) |-> cut_req.test_mode;
  endproperty
  a_enables_need_test_mode :
  assert property (p_enables_need_test_mode);

  property p_test_mode_isolated;
    @(posedge clk) disable iff (!rst_sync_n) cut_req.test_mode |-> iso_active;
  endproperty
  a_test_mode_isolated :
  assert property (p_test_mode_isolated);

  property p_half_enable_on_phase;
    @(posedge clk) disable iff (!rst_sync_n) cut_req.clk_en_half |-> cut_rsp.half_phase;
  endproperty
  a_half_enable_on_phase :
  assert property (p_half_enable_on_phase);

  property p_datapath_clock_on;
    @(posedge clk) disable iff (!rst_sync_n)
      (occ_prep || occ_advance || occ_shift_load) |-> run_active;
  endproperty
  a_datapath_clock_on :
  assert property (p_datapath_clock_on);

  // Formal twins: isolation under the fail lock and while POST is pending. A
  // passing run releases isolation one cycle before DONE clears both.
  property p_lock_isolated;
    @(posedge clk) disable iff (!rst_sync_n) status.lock && !iso_active |=>
        status.done && status.pass && !status.lock;
  endproperty
  a_lock_isolated :
  assert property (p_lock_isolated);

  property p_post_isolated;
    @(posedge clk) disable iff (!rst_sync_n) status.post_pending && !iso_active |=>
        status.done && !status.post_pending;
  endproperty
  a_post_isolated :
  assert property (p_post_isolated);

  // Formal twin: POST_PENDING only falls, so it is never high in the quiet
  // isolation hold of lb_pwr, which is entered only with it low
  property p_post_not_in_quiet_hold;
    @(posedge clk) disable iff (!rst_sync_n)
        hold_reset |-> !(u_pwr.state_q == u_pwr.ST_ISO_HOLD && u_pwr.quiet_q);
  endproperty
  a_post_not_in_quiet_hold :
  assert property (p_post_not_in_quiet_hold);
`endif

endmodule
