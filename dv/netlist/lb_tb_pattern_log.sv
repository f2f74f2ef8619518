// Pattern logger for the netlist signature check, bound into lb_field
module lb_tb_pattern_log
  import lb_pkg::*;
#(
    parameter lb_cfg_t CFG = LB_CFG_DEFAULT
) (
    input logic                      clk,
    input logic                      rst_n,
    // The logger watches only some fields of each bus
    /* verilator lint_off UNUSEDSIGNAL */
    input apb_req_t                  apb_req,
    input apb_rsp_t                  apb_rsp,
    input cut_req_t                  cut_req,
    input cut_rsp_t                  cut_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      sig_valid,
    input logic     [INTERVAL_W-1:0] sig_interval,
    input logic     [    MISR_W-1:0] sig_value
);

  localparam int unsigned NUM_WORDS = 256;
  localparam int unsigned WORD_SHIFT = 'h010 / 4;
  localparam int unsigned WORD_WINDOW = 'h014 / 4;
  localparam int unsigned WORD_COUNT = 'h018 / 4;
  localparam int unsigned WORD_HOLD = 'h01C / 4;
  localparam int unsigned WORD_HOLD_EN = 'h020 / 4;
  localparam int unsigned WORD_SCHED01 = 'h024 / 4;
  localparam int unsigned WORD_SCHED23 = 'h028 / 4;
  localparam int unsigned WORD_XMASK = 'h160 / 4;

  localparam lb_prog_t POST = CFG.post;

  typedef logic [NUM_WORDS-1:0][APB_DATA_W-1:0] words_t;

  // Register words that the log needs, at their reset values
  function automatic words_t reset_words();
    words_t words;
    words = '0;
    words[WORD_SHIFT] = {11'd0, POST.shift_div, 7'd0, POST.shift_len};
    words[WORD_WINDOW] = {
      POST.so_release,
      POST.se_settle,
      POST.se_trail,
      POST.se_lead,
      POST.stagger,
      POST.half_pulses,
      POST.core_pulses,
      POST.window
    };
    words[WORD_COUNT] = {12'd0, POST.intervals, POST.patterns};
    words[WORD_HOLD] = {28'd0, POST.hold_density};
    words[WORD_HOLD_EN] = POST.hold_enable;
    words[WORD_SCHED01] = {POST.run_length[1], POST.run_length[0]};
    words[WORD_SCHED23] = {POST.run_length[3], POST.run_length[2]};
    for (int k = 0; k < NUM_INTERVALS; k++) words[WORD_XMASK+k] = POST.x_mask[k];
    return words;
  endfunction

  // Register shadow, written by every APB write that the block accepts
  words_t words;
  logic   write_taken;

  assign write_taken = apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
      !apb_rsp.pslverr && apb_req.paddr[1:0] == 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= reset_words();
    end else if (write_taken && int'(apb_req.paddr[APB_ADDR_W-1:2]) < NUM_WORDS) begin
      for (int b = 0; b < APB_DATA_W / 8; b++) begin
        if (apb_req.pstrb[b]) begin
          words[apb_req.paddr[APB_ADDR_W-1:2]][8*b+:8] <= apb_req.pwdata[8*b+:8];
        end
      end
    end
  end

  // Run parameters, taken at cycle 0 while the register file is locked
  int unsigned     file;
  int unsigned     runs;
  bit              active;
  longint unsigned cycle;
  longint unsigned run_end;
  longint unsigned shift_len;
  longint unsigned shift_div;
  longint unsigned period;
  longint unsigned total;
  string           load_line;
  string           unload_line;

  initial begin
    string path;
    file   = 0;
    runs   = 0;
    active = 1'b0;
    if ($value$plusargs("pattern_log=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write the pattern log %s", path);
      $fdisplay(file, "lb_pattern_log 1");
    end
  end

  task automatic start_run();
    longint unsigned patterns;
    longint unsigned intervals;
    shift_len = 64'(words[WORD_SHIFT][8:0]);
    shift_div = 64'(words[WORD_SHIFT][20:16]);
    period = shift_len * shift_div + 64'(words[WORD_WINDOW][7:0]);
    patterns = 64'(words[WORD_COUNT][15:0]);
    intervals = 64'(words[WORD_COUNT][19:16]);
    total = patterns * intervals;
    run_end = 64'(T_ENTRY) + total * period + shift_len * shift_div;
    $fdisplay(file, "run %0d", runs);
    $fdisplay(file, "shift %0d %0d", shift_len, shift_div);
    $fdisplay(file, "window %0d %0d %0d", words[WORD_WINDOW][7:0], words[WORD_WINDOW][9:8] + 1,
              words[WORD_WINDOW][11:10] + 1);
    $fdisplay(file, "count %0d %0d", patterns, intervals);
    $fdisplay(file, "hold %0d %08h", words[WORD_HOLD][3:0], words[WORD_HOLD_EN]);
    $fdisplay(file, "schedule %0d %0d %0d %0d", words[WORD_SCHED01][15:0],
              words[WORD_SCHED01][31:16], words[WORD_SCHED23][15:0], words[WORD_SCHED23][31:16]);
    $fwrite(file, "chains");
    for (int c = 0; c < NUM_CHAINS; c++) $fwrite(file, " %0d", CFG.chain_length[c]);
    $fwrite(file, "\n");
    $fwrite(file, "xmask");
    for (int k = 0; k < NUM_INTERVALS; k++) $fwrite(file, " %08h", words[WORD_XMASK+k]);
    $fwrite(file, "\n");
  endtask

  // Load and shift of a shift period that starts in cycle t, if one does
  function automatic bit shift_start(longint unsigned t, output longint unsigned load,
                                     output longint unsigned shift);
    longint unsigned position;
    if (t < 64'(T_ENTRY)) return 1'b0;
    load = (t - 64'(T_ENTRY)) / period;
    position = (t - 64'(T_ENTRY)) % period;
    shift = position / shift_div;
    return load <= total && position < shift_len * shift_div && position % shift_div == 0;
  endfunction

  // Chain inputs from the first cycle of each shift period, and the chain outputs from the
  // cycle before it, which are the unload samples of the previous pattern
  task automatic sample_cycle(logic [NUM_CHAINS-1:0] si, logic [NUM_CHAINS-1:0] so);
    longint unsigned load;
    longint unsigned shift;
    if (shift_start(cycle, load, shift) && load < total) begin
      if (shift == 0) load_line = $sformatf("load %0d", load);
      load_line = {load_line, $sformatf(" %08h", si)};
      if (shift == shift_len - 1) $fdisplay(file, "%s", load_line);
    end
    if (shift_start(cycle + 1, load, shift) && load > 0) begin
      if (shift == 0) unload_line = $sformatf("unload %0d", load - 1);
      unload_line = {unload_line, $sformatf(" %08h", so)};
      if (shift == shift_len - 1) $fdisplay(file, "%s", unload_line);
    end
  endtask

  // Every edge sees the values of the cycle that it ends. The state is private to this
  // process, so it uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (file != 0) begin
      if (!active && cut_req.test_mode) begin
        active = 1'b1;
        cycle  = 0;
        start_run();
      end
      if (active) begin
        if (!cut_req.test_mode) begin
          if (cycle == run_end) $fdisplay(file, "end %0d", cycle);
          else $fdisplay(file, "abort %0d", cycle);
          active = 1'b0;
          runs++;
          $fflush(file);
        end else begin
          sample_cycle(cut_req.si, cut_rsp.so);
          cycle++;
        end
      end
      if (sig_valid) $fdisplay(file, "sig %0d %016h", sig_interval, sig_value);
    end
  end
  /* verilator lint_on BLKSEQ */

  final begin
    if (file != 0) begin
      if (active) $fdisplay(file, "abort %0d", cycle);
      $fclose(file);
    end
  end

endmodule

bind lb_field lb_tb_pattern_log #(
    .CFG(CFG)
) u_pattern_log (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_req     (apb_req),
    .apb_rsp     (apb_rsp),
    .cut_req     (cut_req),
    .cut_rsp     (cut_rsp),
    .sig_valid   (u_core.sig_valid),
    .sig_interval(u_core.sig_interval),
    .sig_value   (u_core.sig_value)
);
