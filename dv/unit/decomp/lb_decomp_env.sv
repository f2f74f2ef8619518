// lb_occ, lb_decomp, lb_hold, lb_cmp and lb_compact on a small CUT model, checked
// against the compressed-scan model cycle by cycle

// Testbench waivers: the main process drives the DUT with blocking assignments
// at the falling edge, and counters start from declaration values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module lb_decomp_env
  import lb_pkg::*;
  import lb_decomp_model_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT,
    parameter int unsigned SEED = 1,
    parameter int unsigned RUNS = 20,
    parameter int unsigned MAX_PATTERNS = 4,
    parameter string NAME = "env"
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  localparam int TAIL_CYCLES = 4;
  localparam int MAX_REPORTS = 20;

  // Program and run control
  logic                       rst_n;
  logic    [       LEN_W-1:0] shift_len;
  logic    [       DIV_W-1:0] shift_div;
  logic    [    WINDOW_W-1:0] window;
  logic    [     PULSE_W-1:0] core_pulses;
  logic    [     PULSE_W-1:0] half_pulses;
  logic    [      DEAD_W-1:0] stagger;
  logic    [      DEAD_W-1:0] se_lead;
  logic    [      DEAD_W-1:0] se_trail;
  logic    [      DEAD_W-1:0] se_settle;
  logic    [      DEAD_W-1:0] so_release_lead;
  logic                       compressed;
  logic                       run_start;
  logic                       kill;
  logic                       half_phase;
  lb_pat_t                    pat;
  logic    [      HOLD_W-1:0] hold_seed;
  logic    [   DENSITY_W-1:0] density;
  logic    [  NUM_CHAINS-1:0] hold_enable;
  logic    [  NUM_CHAINS-1:0] weighted;
  logic    [  NUM_CHAINS-1:0] unload_mask;
  logic    [  NUM_CHAINS-1:0] comp_mask;
  logic    [NUM_CHANNELS-1:0] chan_in;

  // Strobes and datapath
  logic                       se_next;
  logic                       clk_en_core_next;
  logic                       clk_en_half_next;
  logic                       prep;
  logic                       advance;
  logic                       shift_load;
  logic                       so_release;
  logic                       so_engage;
  logic                       unload_done;
  logic                       chan_strobe;
  logic    [  NUM_CHAINS-1:0] decompressed;
  logic    [  NUM_CHAINS-1:0] cut_si;
  logic                       cut_so_gate;
  logic    [  NUM_CHAINS-1:0] cut_so;
  logic                       sig_valid;
  // No signature is compared in compressed mode
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  INTERVAL_W-1:0] sig_interval;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [      MISR_W-1:0] sig_value;
  logic                       sample_valid;
  logic    [  NUM_CHAINS-1:0] sample_kept;
  logic    [NUM_CHANNELS-1:0] chan_out;

  lb_occ u_occ (
      .clk             (clk),
      .rst_n           (rst_n),
      .shift_len       (shift_len),
      .shift_div       (shift_div),
      .window          (window),
      .core_pulses     (core_pulses),
      .half_pulses     (half_pulses),
      .stagger         (stagger),
      .se_lead         (se_lead),
      .se_trail        (se_trail),
      .se_settle       (se_settle),
      .so_release_lead (so_release_lead),
      .compressed      (compressed),
      .run_start       (run_start),
      .kill            (kill),
      .final_load      (pat.final_load),
      .half_phase      (half_phase),
      .se_next         (se_next),
      .clk_en_core_next(clk_en_core_next),
      .clk_en_half_next(clk_en_half_next),
      .prep            (prep),
      .advance         (advance),
      .shift_load      (shift_load),
      .so_release      (so_release),
      .so_engage       (so_engage),
      .unload_done     (unload_done),
      .chan_strobe     (chan_strobe)
  );

  lb_decomp u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .prep    (prep),
      .strobe  (chan_strobe),
      .chan_in (chan_in),
      .chain_in(decompressed)
  );

  lb_hold u_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_start   (run_start),
      .kill        (kill),
      .prep        (prep),
      .pat         (pat),
      .hold_seed   (hold_seed),
      .advance     (advance),
      .shift_load  (shift_load),
      .so_release  (so_release),
      .so_engage   (so_engage),
      .unload_done (unload_done),
      .density     (density),
      .hold_enable (hold_enable),
      .weighted    (weighted),
      .compressed  (compressed),
      .decompressed(decompressed),
      .cut_si      (cut_si),
      .cut_so_gate (cut_so_gate)
  );

  lb_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut_so      (cut_so),
      .shift_load  (shift_load),
      .prep        (prep),
      .pat         (pat),
      .unload_mask (unload_mask),
      .shift_len   (shift_len),
      .compressed  (compressed),
      .comp_mask   (comp_mask),
      .sig_valid   (sig_valid),
      .sig_interval(sig_interval),
      .sig_value   (sig_value),
      .sample_valid(sample_valid),
      .sample_kept (sample_kept)
  );

  lb_compact u_compact (
      .clk         (clk),
      .rst_n       (rst_n),
      .compressed  (compressed),
      .prep        (prep),
      .sample_valid(sample_valid),
      .sample_kept (sample_kept),
      .chan_out    (chan_out)
  );

  // CUT model: one shift register per chain in the core domain, new chain bits
  // enter at cell 0 and chain c is read at cell chain_length[c] - 1. A capture
  // loads random data, and the control flops drop at once on a kill.
  logic [MAX_CHAIN_LEN-1:0] chain       [NUM_CHAINS];
  logic                     cut_se;
  logic                     cut_clk_en;
  logic                     cut_half_en;

  always @(posedge clk) begin
    if (cut_clk_en) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (cut_se) begin
          chain[c] <= {chain[c][MAX_CHAIN_LEN-2:0], cut_si[c]};
        end else begin
          chain[c] <= {8{$urandom()}};
        end
      end
    end
    cut_se      <= se_next && !kill;
    cut_clk_en  <= clk_en_core_next && !kill;
    cut_half_en <= clk_en_half_next && !kill;
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) cut_so[c] = chain[c][int'(CFG.chain_length[c])-1];
  end

  // Bookkeeping
  int now = 0;
  int checked_strobes = 0;
  int checked_shifts = 0;
  int cover_zero_strobes = 0;
  int cover_data_strobes = 0;
  int cover_first_strobes = 0;
  int cover_final_strobes = 0;
  int cover_busy_channels = 0;
  int cover_kills = 0;
  int cover_weighted = 0;
  int cover_masked = 0;
  int checked_fill = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("%s: ERROR at cycle %0d: %s", NAME, now, message);
  endfunction

  function automatic int longest();
    int value = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(CFG.chain_length[c]) > value) value = int'(CFG.chain_length[c]);
    end
    return value;
  endfunction

  // One clock cycle: inputs change after the falling edge and the outputs of the
  // cycle are read just after them, so kill acts within its own cycle.
  task automatic next_cycle(bit start, bit stop, bit final_level);
    @(negedge clk);
    now++;
    half_phase     = !half_phase;
    run_start      = start;
    kill           = stop;
    chan_in        = NUM_CHANNELS'($urandom());
    weighted       = $urandom();
    unload_mask    = $urandom();
    pat            = lb_pat_t'($urandom());
    pat.reseed     = 1'b1;
    pat.final_load = final_level;
    #1;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) next_cycle(1'b0, 1'b0, 1'b0);
  endtask

  // A legal random program; compressed mode needs D >= 3
  task automatic pick_program(bit comp, output int len, output int div, output int win);
    int nc;
    int nh;
    int w_min;
    len = longest() + $urandom_range(0, 3);
    if (len > int'(MAX_CHAIN_LEN)) len = int'(MAX_CHAIN_LEN);
    div = ($urandom_range(0, 3) == 0) ? $urandom_range(3, 16) : $urandom_range(3, 5);
    if (!comp && $urandom_range(0, 1) == 1) div = 2;
    nc = $urandom_range(1, 4);
    nh = $urandom_range(1, 4);
    core_pulses = PULSE_W'(nc - 1);
    half_pulses = PULSE_W'(nh - 1);
    stagger = DEAD_W'($urandom_range(4, 8));
    se_lead = DEAD_W'($urandom_range(1, 6));
    so_release_lead = DEAD_W'($urandom_range(1, int'(se_lead)));
    se_trail = DEAD_W'($urandom_range(1, 6));
    se_settle = DEAD_W'($urandom_range(1, 6));
    w_min = int'(se_lead) + nc + int'(stagger) + 2 * nh + int'(se_trail) + int'(se_settle) - 1;
    win = w_min + $urandom_range(0, 6);
    if (div == 2 && win % 2 == 1) win++;
    shift_len = LEN_W'(len);
    shift_div = DIV_W'(div);
    window = WINDOW_W'(win);
    compressed = comp;
    density = DENSITY_W'($urandom());
    hold_enable = $urandom();
    hold_seed = HOLD_W'($urandom_range(1, 65535));
    case ($urandom_range(
        0, 3
    ))
      0: comp_mask = '0;
      1: comp_mask = $urandom() & $urandom();
      default: comp_mask = $urandom();
    endcase
  endtask

  // One run from run_start (cycle -1) to a few cycles after X0
  task automatic play(bit comp);
    int len;
    int div;
    int win;
    int total;
    int last;
    int kill_at;
    int kill_len;
    int strobe_load[int];
    int strobe_period[int];
    int sample_load[int];
    int sample_shift[int];
    chains_t si_at[int];
    channels_t compacted[int][int];
    ring_t ring;
    chains_t si_expect;
    channels_t chan_expect;
    bit check_chan;
    bit final_level;
    logic [MISR_W-1:0] signature;
    decomp_model model;

    pick_program(comp, len, div, win);
    total = $urandom_range(1, MAX_PATTERNS);
    model = new(len, div, win, total, comp);
    last  = model.exit_cycle() + TAIL_CYCLES;
    if (!comp) cover_weighted++;
    if (comp && comp_mask != '0) cover_masked++;

    // Strobes of every period, the extra one of the final unload, and the samples
    for (int p = 0; p <= total; p++) begin
      for (int j = 0; j < len + model.fill; j++) begin
        if (comp) begin
          strobe_load[model.period_start(p, j)-2]   = p;
          strobe_period[model.period_start(p, j)-2] = j;
        end
        if (j >= model.fill) begin
          sample_load[model.period_start(p, j)-1]  = p;
          sample_shift[model.period_start(p, j)-1] = j - model.fill;
        end
      end
    end
    if (comp) begin
      strobe_load[model.exit_cycle()-2]   = total;
      strobe_period[model.exit_cycle()-2] = -1;
    end

    // Sometimes a kill, often in a capture window
    kill_at  = last + 1;
    kill_len = $urandom_range(1, 4);
    if ($urandom_range(0, 4) == 0) begin
      kill_at = $urandom_range(0, model.exit_cycle() - 1);
      cover_kills++;
    end

    // The program settles before run_start, which comes with half_phase low
    idle_cycles(6);
    while (half_phase == 1'b0) idle_cycles(1);
    now = -2;
    ring = '0;
    si_expect = '0;
    final_level = 1'b0;
    signature = sig_value;

    for (int t = -1; t <= last; t++) begin
      // final_load rises in the cycle after the prep of the final load
      if (t == model.load_start(total) - 2) final_level = 1'b1;
      next_cycle(t == -1, t >= kill_at && t < kill_at + kill_len, final_level);

      if (t >= kill_at) begin
        if (chan_strobe !== 1'b0) error("chan_strobe after a kill");
        if (t > kill_at && cut_si !== '0) error("chain inputs not cleared by the kill");
        continue;
      end

      // Strobe timing, and chan_out at each strobe
      if (chan_strobe !== strobe_period.exists(t)) begin
        error($sformatf("chan_strobe %b, expected %b", chan_strobe, strobe_period.exists(t)));
      end
      if (strobe_period.exists(t)) begin
        int p;
        int j;
        p = strobe_load[t];
        j = strobe_period[t];
        check_chan = 1'b1;
        if (j == -1) begin
          chan_expect = compacted[p][len-1];
          cover_final_strobes++;
        end else if (j == 0) begin
          // Load 0 has no previous load to show
          check_chan = (p > 0);
          if (p > 0) chan_expect = compacted[p-1][len-1];
          if (p > 0) cover_first_strobes++;
        end else if (j <= FILL_PERIODS) begin
          chan_expect = '0;
          cover_zero_strobes++;
        end else begin
          chan_expect = compacted[p][j-FILL_PERIODS-1];
          cover_data_strobes++;
        end
        if (check_chan) begin
          checked_strobes++;
          if (chan_expect != '0) cover_busy_channels++;
          if (chan_out !== chan_expect) begin
            error($sformatf(
                  "load %0d period %0d: chan_out %b, expected %b", p, j, chan_out, chan_expect));
          end
        end

        // The ring is cleared before every load and steps with the inputs of the strobe cycle
        if (j == 0) ring = '0;
        ring = decomp_model::ring_step(ring, chan_in);
        if (j >= FILL_PERIODS) si_at[t+2] = decomp_model::chain_inputs(ring);
      end

      // Fill periods: scan enable and so_gate high, no clock edge, and no signature at all
      if (comp && t >= int'(T_ENTRY) && ((t - int'(T_ENTRY)) % (model.load_cycles() + win)) < FILL_PERIODS * div
          && t < model.exit_cycle()) begin
        checked_fill++;
        if (cut_clk_en || cut_half_en || !cut_se || !cut_so_gate) begin
          error($sformatf(
                "fill cycle: enables %b %b, se %b, so_gate %b",
                cut_clk_en,
                cut_half_en,
                cut_se,
                cut_so_gate
                ));
        end
      end
      if (comp && (sig_valid || sig_value !== signature))
        error("the MISR moved in compressed mode");

      // Chain inputs: zero from cycle 0, new in each shift period, zero again from X0
      if (si_at.exists(t)) begin
        si_expect = si_at[t];
        checked_shifts++;
      end
      if (t >= model.exit_cycle()) si_expect = '0;
      if (comp && cut_si !== si_expect) begin
        error($sformatf("cut_si %h, expected %h", cut_si, si_expect));
      end

      // Unload sample of the chain-output register at the end of Ts - 1
      if (sample_shift.exists(t)) begin
        compacted[sample_load[t]][sample_shift[t]] =
            decomp_model::compact(cut_so, comp_mask, CFG.chain_length, sample_shift[t]);
      end
    end
  endtask

  function automatic void require(string what, int count);
    if (count == 0) error($sformatf("not covered: %s", what));
  endfunction

  initial begin
    finished = 1'b0;
    errors   = 0;
    void'($urandom(SEED));
    for (int c = 0; c < NUM_CHAINS; c++) chain[c] = {8{$urandom()}};
    cut_se = 1'b0;
    cut_clk_en = 1'b0;
    half_phase = 1'b0;
    compressed = 1'b0;
    comp_mask = '0;
    density = '0;
    hold_enable = '0;
    hold_seed = 16'h1;
    shift_len = 9'd8;
    shift_div = 5'd4;
    window = 8'd30;
    core_pulses = '0;
    half_pulses = '0;
    stagger = 4'd4;
    se_lead = 4'd2;
    se_trail = 4'd2;
    se_settle = 4'd2;
    so_release_lead = 4'd1;
    rst_n = 1'b0;
    idle_cycles(3);
    if (chan_out !== '0 || chan_strobe !== 1'b0) error("channel outputs not low in reset");
    rst_n = 1'b1;

    for (int run = 0; run < int'(RUNS); run++) begin
      play(run % 5 != 4);
    end
    idle_cycles(4);

    // A reset clears the channel outputs at once, whatever the last run left
    rst_n = 1'b0;
    #1;
    if (chan_out !== '0 || chan_strobe !== 1'b0) error("channel outputs not cleared by a reset");
    idle_cycles(2);
    rst_n = 1'b1;

    require("zero at a fill strobe", cover_zero_strobes);
    require("a sample at a shift strobe", cover_data_strobes);
    require("the last sample at the strobe of period 0", cover_first_strobes);
    require("the extra strobe of the final unload", cover_final_strobes);
    require("non-zero channel data", cover_busy_channels);
    require("a kill", cover_kills);
    require("a weighted run", cover_weighted);
    require("a compactor mask", cover_masked);
    require("a fill cycle", checked_fill);
    $display(
        "%s: %0d runs, %0d strobes, %0d shifts and %0d fill cycles checked, %0d kills, %0d errors",
        NAME, RUNS, checked_strobes, checked_shifts, checked_fill, cover_kills, errors);
    finished = 1'b1;
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
