// Run sequencer. It arbitrates the start sources and then walks the slot
// schedule of a run for every selected memory: take, spare pass and drain, raw
// pass, analysis, verify pass and drain, give. Fixed phases count their slots,
// and a pass lasts exactly as long as its jobs, because the next job is always
// waiting when lb_mbist_agen finishes one. The sequencer owns the test bus
// register and writes the records, the results and the status.
module lb_mbist_seq
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    parameter type bus_req_t = struct packed {
      logic [int'(CFG.num_mems)-1:0] own;
      logic [int'(CFG.num_mems)-1:0] free;
      logic [int'(CFG.num_mems)-1:0] op_valid;
      logic                          op_write;
      logic                          op_spare;
      logic                          op_apply;
      logic [ADDR_W-1:0]             op_addr;
      logic [width(CFG)-1:0]         op_wdata;
      logic [int'(CFG.num_mems)-1:0] rec_write;
      lb_mbist_rec_t                 rec;
    },
    localparam int unsigned NUM_MEMS = int'(CFG.num_mems),
    localparam int unsigned WIDTH = width(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Start, abort and status
    input  logic             start,
    input  lb_mbist_prog_t   prog,
    input  lb_mbist_err_e    check_err,
    input  logic             apb_start,
    output logic             start_blocked,
    input  logic             apb_abort,
    input  logic             clear_done,
    input  logic             clear_refused,
    output logic             busy,
    output lb_mbist_status_t status,

    // Record commit from APB
    input logic                      rec_commit,
    input logic          [MEM_W-1:0] rec_sel,
    input lb_mbist_rec_t             rec_staged,

    // Element jobs
    output logic          job_valid,
    output lb_mbist_job_t job,
    input  logic          job_take,
    input  logic          job_done,
    output logic          flush,

    // Operation of this slot
    input logic              op_valid,
    input logic              op_write,
    input logic              op_spare,
    input logic              op_apply,
    input logic [ADDR_W-1:0] op_addr,
    input logic [ WIDTH-1:0] op_data,

    // Only the memory and the pass of a failing read are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          fail_valid,
    input  lb_mbist_tag_t fail_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          log_clear,

    // Analysis
    output logic                               bira_clear,
    output logic          [         MEM_W-1:0] bira_mem,
    // Read only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               bira_fail_seen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               bira_repairable,
    input  lb_mbist_rec_t                      bira_rec,
    input  logic          [MAX_SPARE_ROWS-1:0] bira_bad_rows,

    // Test bus register
    output bus_req_t bus_req
);

  localparam int unsigned SLOT_W = 4;
  localparam logic [SLOT_W-1:0] START_LAST = SLOT_W'(T_START - 1);
  localparam logic [SLOT_W-1:0] TAKE_LAST = SLOT_W'(T_TAKE - 1);
  localparam logic [SLOT_W-1:0] DRAIN_LAST = SLOT_W'(T_PASS - 1);
  localparam logic [SLOT_W-1:0] ANALYSIS_LAST = SLOT_W'(T_ANALYSIS - 1);
  localparam logic [SLOT_W-1:0] GIVE_LAST = SLOT_W'(T_GIVE - 1);
  localparam logic [SLOT_W-1:0] END_LAST = SLOT_W'(T_END - 1);
  localparam logic [SLOT_W-1:0] ABORT_LAST = SLOT_W'(T_ABORT - 1);

  // The slot counters count down, so these are the counts left at the events
  localparam logic [SLOT_W-1:0] REC_LEFT = SLOT_W'(T_ANALYSIS - 1 - REC_SLOT);
  localparam logic [SLOT_W-1:0] ABORT_GIVE_LEFT = SLOT_W'(T_GIVE + T_END - 1);

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_TAKE,
    SEQ_PASS,
    SEQ_DRAIN,
    SEQ_ANALYSIS,
    SEQ_GIVE,
    SEQ_END,
    SEQ_ABORT
  } seq_phase_e;

  // Geometry per memory
  typedef logic [MAX_MEMS-1:0][ROW_W-1:0] row_table_t;

  function automatic row_table_t last_rows(input logic spare);
    row_table_t rows;
    rows = '0;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(CFG.num_mems)) begin
        if (spare) begin
          rows[m] = ROW_W'(int'(CFG.mem[m].spare_rows) - 1);
        end else begin
          rows[m] = ROW_W'((1 << (int'(CFG.mem[m].addr_bits) - int'(CFG.mem[m].col_bits))) - 1);
        end
      end
    end
    return rows;
  endfunction

  function automatic logic [MAX_MEMS-1:0][2:0] col_bits_table();
    logic [MAX_MEMS-1:0][2:0] bits;
    bits = '0;
    for (int m = 0; m < MAX_MEMS; m++) begin
      if (m < int'(CFG.num_mems)) bits[m] = CFG.mem[m].col_bits;
    end
    return bits;
  endfunction

  function automatic logic [MAX_MEMS-1:0][MAX_SPARE_ROWS-1:0] spare_masks();
    logic [MAX_MEMS-1:0][MAX_SPARE_ROWS-1:0] masks;
    masks = '0;
    for (int m = 0; m < MAX_MEMS; m++) begin
      for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
        if (m < int'(CFG.num_mems) && k < int'(CFG.mem[m].spare_rows)) masks[m][k] = 1'b1;
      end
    end
    return masks;
  endfunction

  localparam row_table_t LAST_ROW = last_rows(1'b0);
  localparam row_table_t SPARE_LAST_ROW = last_rows(1'b1);
  localparam logic [MAX_MEMS-1:0][2:0] COL_BITS = col_bits_table();
  localparam logic [MAX_MEMS-1:0][MAX_SPARE_ROWS-1:0] SPARE_MASK = spare_masks();

  function automatic logic [MEM_W-1:0] lowest_mem(input logic [MAX_MEMS-1:0] set);
    logic [MEM_W-1:0] lowest;
    lowest = '0;
    for (int m = MAX_MEMS - 1; m >= 0; m--) begin
      if (set[m]) lowest = MEM_W'(m);
    end
    return lowest;
  endfunction

  function automatic lb_mbist_bg_e lowest_bg(input logic [NUM_BACKGROUNDS-1:0] set);
    lb_mbist_bg_e lowest;
    lowest = BG_SOLID;
    for (int b = NUM_BACKGROUNDS - 1; b >= 0; b--) begin
      if (set[b]) lowest = lb_mbist_bg_e'(b);
    end
    return lowest;
  endfunction

  function automatic logic [NUM_BACKGROUNDS-1:0] bgs_above(input logic [NUM_BACKGROUNDS-1:0] set,
                                                           input lb_mbist_bg_e bg);
    logic [NUM_BACKGROUNDS-1:0] above;
    for (int b = 0; b < NUM_BACKGROUNDS; b++) begin
      above[b] = set[b] && (b > int'(bg));
    end
    return above;
  endfunction

  // Phase and slot
  seq_phase_e                    phase_q;
  seq_phase_e                    phase_d;
  logic           [  SLOT_W-1:0] slot_q;
  logic           [  SLOT_W-1:0] slot_d;
  lb_mbist_pass_e                pass_q;
  lb_mbist_pass_e                pass_d;
  logic           [   MEM_W-1:0] mem_q;
  logic           [   MEM_W-1:0] mem_d;
  logic           [MAX_MEMS-1:0] left_q;
  logic           [MAX_MEMS-1:0] left_d;
  logic                          slot_last;

  // Start arbitration
  logic                          post_q;
  logic                          start_prev_q;
  logic                          pin_edge;
  logic                          take_pin;
  logic                          take_apb;
  logic                          start_taken;
  logic                          run_start;
  logic                          check_fail;

  assign busy          = (phase_q != SEQ_IDLE);
  assign pin_edge      = start && !start_prev_q;
  assign take_pin      = pin_edge && !busy && !post_q;
  assign take_apb      = apb_start && !busy && !post_q && !pin_edge;
  assign start_blocked = busy || post_q || pin_edge;
  assign start_taken   = post_q || take_pin || take_apb;
  assign run_start     = start_taken && (check_err == ERR_NONE);
  assign check_fail    = start_taken && (check_err != ERR_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q       <= CFG.post_enable;
      start_prev_q <= 1'b1;
    end else begin
      post_q       <= 1'b0;
      start_prev_q <= start;
    end
  end

  // Abort. The run's last busy cycle cannot be extended, and a second abort
  // would move the first one's end, so both are ignored.
  logic run_last;
  logic abort_take;
  logic owning;
  logic abort_own_q;

  assign slot_last  = (slot_q == '0);
  assign run_last   = slot_last && ((phase_q == SEQ_END) || (phase_q == SEQ_ABORT));
  assign abort_take = apb_abort && busy && !run_last && (phase_q != SEQ_ABORT);

  // Memory under test
  logic                           take_first;
  logic                           rec_slot;
  logic                           raw_fail_q;
  logic                           verify_fail_q;
  logic                           verify_q;
  logic                           repair;

  // Job feed
  logic                           pass_follows;
  logic                           prime;
  lb_mbist_pass_e                 prime_pass;
  logic                           all_taken_q;
  logic                           job_last_q;
  logic                           pass_end;
  logic           [ELEMENT_W-1:0] last_element;
  logic                           element_wrap;
  logic           [ELEMENT_W-1:0] element_next;
  lb_mbist_bg_e                   bg_next;
  lb_mbist_pass_e                 job_pass;
  logic                           job_last_next;
  lb_mbist_job_t                  job_q;
  lb_mbist_job_t                  job_next;

  // A pass is primed through all but the last slot of the phase before it,
  // and its first job is offered in that last slot, when the agen is idle.
  always_comb begin
    pass_follows = 1'b0;
    prime_pass   = PASS_RAW;
    unique case (phase_q)
      SEQ_TAKE: begin
        pass_follows = 1'b1;
        prime_pass   = (SPARE_MASK[mem_q] != '0) ? PASS_SPARE : PASS_RAW;
      end
      SEQ_DRAIN: begin
        pass_follows = (pass_q == PASS_SPARE);
        prime_pass   = PASS_RAW;
      end
      SEQ_ANALYSIS: begin
        pass_follows = verify_q;
        prime_pass   = PASS_VERIFY;
      end
      default: ;
    endcase
  end

  assign prime     = ((phase_q == SEQ_TAKE) || (phase_q == SEQ_DRAIN) || (phase_q == SEQ_ANALYSIS))
      && !slot_last;
  assign job_valid = (pass_follows && slot_last) || ((phase_q == SEQ_PASS) && !all_taken_q);
  assign pass_end = (phase_q == SEQ_PASS) && all_taken_q && job_done;

  // Next element and background
  assign last_element = ELEMENT_W'(prog.elements) - 1'b1;
  assign element_wrap = (job_q.tag.element == last_element);

  always_comb begin
    if (prime) begin
      element_next = '0;
      bg_next      = lowest_bg(prog.backgrounds);
      job_pass     = prime_pass;
    end else begin
      element_next = element_wrap ? '0 : job_q.tag.element + 1'b1;
      bg_next = element_wrap ? lowest_bg(bgs_above(prog.backgrounds, job_q.tag.bg)) : job_q.tag.bg;
      job_pass = job_q.tag.pass;
    end
    job_last_next = (element_next == last_element) && (bgs_above(prog.backgrounds, bg_next) == '0);

    job_next = '0;
    job_next.word = prog.element[element_next];
    job_next.tag.mem = mem_q;
    job_next.tag.pass = job_pass;
    job_next.tag.bg = bg_next;
    job_next.tag.element = element_next;
    job_next.last_row = (job_pass == PASS_SPARE) ? SPARE_LAST_ROW[mem_q] : LAST_ROW[mem_q];
    job_next.col_bits = COL_BITS[mem_q];
    job_next.row_fast = prog.row_fast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q       <= '0;
      job_last_q  <= 1'b0;
      all_taken_q <= 1'b0;
    end else if (prime || job_take) begin
      job_q       <= job_next;
      job_last_q  <= job_last_next;
      all_taken_q <= !prime && job_last_q;
    end
  end

  assign job        = job_q;
  assign flush      = (phase_q == SEQ_ABORT);

  // Fail flags and verify decision
  assign take_first = (phase_q == SEQ_TAKE) && (slot_q == TAKE_LAST);
  assign rec_slot   = (phase_q == SEQ_ANALYSIS) && (slot_q == REC_LEFT);
  assign repair     = raw_fail_q && bira_repairable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_fail_q    <= 1'b0;
      verify_fail_q <= 1'b0;
      verify_q      <= 1'b0;
    end else if (take_first) begin
      raw_fail_q    <= 1'b0;
      verify_fail_q <= 1'b0;
      verify_q      <= 1'b0;
    end else begin
      if (fail_valid && (fail_tag.mem == mem_q) && (fail_tag.pass == PASS_RAW)) begin
        raw_fail_q <= 1'b1;
      end
      if (fail_valid && (fail_tag.mem == mem_q) && (fail_tag.pass == PASS_VERIFY)) begin
        verify_fail_q <= 1'b1;
      end
      if (rec_slot) begin
        verify_q <= repair;
      end
    end
  end

  assign bira_clear = take_first;
  assign bira_mem   = mem_q;

  // Phase sequence
  always_comb begin
    phase_d = phase_q;
    slot_d  = slot_last ? '0 : slot_q - 1'b1;
    pass_d  = pass_q;
    mem_d   = mem_q;
    left_d  = left_q;

    unique case (phase_q)
      SEQ_IDLE: begin
        if (run_start) begin
          phase_d = SEQ_START;
          slot_d  = START_LAST;
          left_d  = prog.memories;
        end
      end
      SEQ_START, SEQ_GIVE: begin
        if (slot_last) begin
          if (left_q != '0) begin
            phase_d = SEQ_TAKE;
            slot_d  = TAKE_LAST;
            mem_d   = lowest_mem(left_q);
            left_d  = left_q & ~(MAX_MEMS'(1) << lowest_mem(left_q));
          end else begin
            phase_d = SEQ_END;
            slot_d  = END_LAST;
          end
        end
      end
      SEQ_TAKE: begin
        if (slot_last) begin
          phase_d = SEQ_PASS;
          pass_d  = job_q.tag.pass;
        end
      end
      SEQ_PASS: begin
        if (pass_end) begin
          if (pass_q == PASS_RAW) begin
            phase_d = SEQ_ANALYSIS;
            slot_d  = ANALYSIS_LAST;
          end else begin
            phase_d = SEQ_DRAIN;
            slot_d  = DRAIN_LAST;
          end
        end
      end
      SEQ_DRAIN: begin
        if (slot_last) begin
          if (pass_q == PASS_SPARE) begin
            phase_d = SEQ_PASS;
            pass_d  = PASS_RAW;
          end else begin
            phase_d = SEQ_GIVE;
            slot_d  = GIVE_LAST;
          end
        end
      end
      SEQ_ANALYSIS: begin
        if (slot_last) begin
          if (verify_q) begin
            phase_d = SEQ_PASS;
            pass_d  = PASS_VERIFY;
          end else begin
            phase_d = SEQ_GIVE;
            slot_d  = GIVE_LAST;
          end
        end
      end
      SEQ_END, SEQ_ABORT: begin
        if (slot_last) phase_d = SEQ_IDLE;
      end
      default: phase_d = SEQ_IDLE;
    endcase

    if (abort_take) begin
      phase_d = SEQ_ABORT;
      slot_d  = ABORT_LAST;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= SEQ_IDLE;
      slot_q      <= '0;
      pass_q      <= PASS_SPARE;
      mem_q       <= '0;
      left_q      <= '0;
      abort_own_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      slot_q  <= slot_d;
      pass_q  <= pass_d;
      mem_q   <= mem_d;
      left_q  <= left_d;
      if (abort_take) abort_own_q <= owning;
    end
  end

  // Ownership. An abort keeps the memory through the drain of its last reads
  // and gives it back where a normal run would.
  always_comb begin
    unique case (phase_q)
      SEQ_TAKE, SEQ_PASS, SEQ_DRAIN, SEQ_ANALYSIS: owning = 1'b1;
      SEQ_ABORT: owning = abort_own_q && (slot_q > ABORT_GIVE_LEFT);
      default: owning = 1'b0;
    endcase
  end

  // Results
  logic                                                done_q;
  logic                                                pass_flag_q;
  logic                                                fail_flag_q;
  logic                                                aborted_q;
  logic                                                refused_q;
  lb_mbist_err_e                                       err_q;
  logic                                                run_fail_q;
  logic             [MAX_MEMS-1:0][               1:0] result_q;
  logic             [MAX_MEMS-1:0][MAX_SPARE_ROWS-1:0] spare_fail_q;
  logic             [MAX_MEMS-1:0]                     fail_spare_q;
  logic             [MAX_MEMS-1:0]                     fail_raw_q;
  logic             [MAX_MEMS-1:0]                     fail_verify_q;
  logic                                                result_write;
  lb_mbist_result_e                                    result_code;

  always_comb begin
    result_write = 1'b0;
    result_code  = RESULT_PASS;
    if ((phase_q == SEQ_ANALYSIS) && slot_last && !verify_q) begin
      result_write = 1'b1;
      result_code  = raw_fail_q ? RESULT_UNREPAIRABLE : RESULT_PASS;
    end else if ((phase_q == SEQ_DRAIN) && slot_last && (pass_q == PASS_VERIFY)) begin
      result_write = 1'b1;
      result_code  = verify_fail_q ? RESULT_UNREPAIRABLE : RESULT_REPAIRED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q        <= 1'b0;
      pass_flag_q   <= 1'b0;
      fail_flag_q   <= 1'b0;
      aborted_q     <= 1'b0;
      err_q         <= ERR_NONE;
      run_fail_q    <= 1'b0;
      result_q      <= '0;
      spare_fail_q  <= '0;
      fail_spare_q  <= '0;
      fail_raw_q    <= '0;
      fail_verify_q <= '0;
    end else if (run_start) begin
      done_q        <= 1'b0;
      pass_flag_q   <= 1'b0;
      fail_flag_q   <= 1'b0;
      aborted_q     <= 1'b0;
      err_q         <= ERR_NONE;
      run_fail_q    <= 1'b0;
      result_q      <= '0;
      spare_fail_q  <= '0;
      fail_spare_q  <= '0;
      fail_raw_q    <= '0;
      fail_verify_q <= '0;
    end else begin
      // Run status
      if (check_fail) begin
        done_q      <= 1'b1;
        pass_flag_q <= 1'b0;
        fail_flag_q <= 1'b1;
        aborted_q   <= 1'b0;
        err_q       <= check_err;
      end else if (run_last && (phase_q == SEQ_ABORT)) begin
        done_q      <= 1'b1;
        pass_flag_q <= 1'b0;
        fail_flag_q <= 1'b0;
        aborted_q   <= 1'b1;
      end else if (run_last) begin
        done_q      <= 1'b1;
        pass_flag_q <= !run_fail_q;
        fail_flag_q <= run_fail_q;
      end else if (clear_done) begin
        done_q <= 1'b0;
      end

      // Memory results
      if (result_write) begin
        result_q[mem_q] <= result_code;
        if (result_code == RESULT_UNREPAIRABLE) run_fail_q <= 1'b1;
      end
      if (rec_slot) begin
        spare_fail_q[mem_q] <= bira_bad_rows & SPARE_MASK[mem_q];
      end

      // Fail map
      if (fail_valid) begin
        unique case (fail_tag.pass)
          PASS_SPARE:  fail_spare_q[fail_tag.mem] <= 1'b1;
          PASS_RAW:    fail_raw_q[fail_tag.mem] <= 1'b1;
          PASS_VERIFY: fail_verify_q[fail_tag.mem] <= 1'b1;
          default:     ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else if (pin_edge && !take_pin) begin
      refused_q <= 1'b1;
    end else if (clear_refused) begin
      refused_q <= 1'b0;
    end
  end

  assign log_clear          = run_start;

  assign status.busy        = busy;
  assign status.done        = done_q;
  assign status.pass        = pass_flag_q;
  assign status.fail        = fail_flag_q;
  assign status.aborted     = aborted_q;
  assign status.pin_refused = refused_q;
  assign status.err         = err_q;
  assign status.result      = result_q;
  assign status.spare_fail  = spare_fail_q;
  assign status.fail_spare  = fail_spare_q;
  assign status.fail_raw    = fail_raw_q;
  assign status.fail_verify = fail_verify_q;

  // Test bus register
  bus_req_t             bus_d;
  bus_req_t             bus_q;
  logic                 hold_d;
  logic                 hold_q;
  logic                 rec_write;
  logic     [MEM_W-1:0] rec_mem;

  logic                 taking;
  logic     [MEM_W-1:0] take_mem;

  assign rec_write = rec_slot || (rec_commit && !busy);
  assign rec_mem = busy ? mem_q : rec_sel;
  assign hold_d = hold_q && !run_last && !check_fail;

  // The last two slots before a TAKE slot t, in which the free bit of the
  // memory to be taken is registered low ahead of its own bit
  assign taking    = ((phase_q == SEQ_START) || (phase_q == SEQ_GIVE)) && (slot_q < SLOT_W'(2))
      && (left_q != '0) && !abort_take;
  assign take_mem = lowest_mem(left_q);

  // Elaboration check
  if (T_START < 2 || T_GIVE < 2) begin : g_bad_take_lead
    $error(
        "lb_mbist_seq: T_START is %0d and T_GIVE %0d, free needs two slots before a TAKE slot",
        T_START,
        T_GIVE
    );
  end

  // Every collar has its own own, free, op_valid and rec_write bit, so no
  // collar decodes a memory number that a controller reset can change under
  // it. The free bit is registered here rather than formed in the collar from
  // own and hold, because a reset lowers own and raises hold at once and the
  // gate between them could glitch into the collar's synchronizer. It falls
  // two cycles before own rises, so the collar's synchronizer output is
  // already low whenever own is high, and a reset that clears own never moves
  // the input of the collar's ready flop. The analysis record is empty when
  // the raw pass was clean or unrepairable.
  always_comb begin
    bus_d = '0;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      bus_d.own[m]       = owning && (mem_q == MEM_W'(m));
      bus_d.free[m]      = !(hold_d || bus_d.own[m] || (taking && (take_mem == MEM_W'(m))));
      bus_d.op_valid[m]  = op_valid && (mem_q == MEM_W'(m));
      bus_d.rec_write[m] = rec_write && (rec_mem == MEM_W'(m));
    end
    bus_d.op_write = op_write;
    bus_d.op_spare = op_spare;
    bus_d.op_apply = op_apply;
    bus_d.op_addr  = op_addr;
    bus_d.op_wdata = op_data;
    bus_d.rec      = rec_slot ? (repair ? bira_rec : lb_mbist_rec_t'('0)) : rec_staged;
  end

  // Hold comes out of reset high with POST, so no user reaches an unrepaired
  // memory before the POST has finished. The free bits reset to what hold and
  // own give in reset, low with POST and high without it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= CFG.post_enable;
      bus_q      <= '0;
      bus_q.free <= CFG.post_enable ? '0 : '1;
    end else begin
      hold_q <= hold_d;
      bus_q  <= bus_d;
    end
  end

  assign bus_req = bus_q;

`ifndef SYNTHESIS
  property p_one_source;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {post_q, take_pin, take_apb}
    );
  endproperty
  a_one_source :
  assert property (p_one_source);

  property p_apb_start_allowed;
    @(posedge clk) disable iff (!rst_n) apb_start |-> !start_blocked;
  endproperty
  a_apb_start_allowed :
  assert property (p_apb_start_allowed);

  property p_commit_idle;
    @(posedge clk) disable iff (!rst_n) rec_commit |-> !busy;
  endproperty
  a_commit_idle :
  assert property (p_commit_idle);

  property p_op_in_pass;
    @(posedge clk) disable iff (!rst_n) op_valid |-> (phase_q == SEQ_PASS) && owning;
  endproperty
  a_op_in_pass :
  assert property (p_op_in_pass);

  // The next job must be waiting whenever the agen finishes one
  property p_no_gap;
    @(posedge clk) disable iff (!rst_n)
        (phase_q == SEQ_PASS) && !all_taken_q && job_done |-> job_take;
  endproperty
  a_no_gap :
  assert property (p_no_gap);

  property p_first_job_taken;
    @(posedge clk) disable iff (!rst_n) pass_follows && slot_last |-> job_take;
  endproperty
  a_first_job_taken :
  assert property (p_first_job_taken);

  property p_take_in_feed;
    @(posedge clk) disable iff (!rst_n) job_take |-> job_valid;
  endproperty
  a_take_in_feed :
  assert property (p_take_in_feed);

  property p_analysis_agrees;
    @(posedge clk) disable iff (!rst_n) rec_slot |-> bira_fail_seen == fail_raw_q[mem_q];
  endproperty
  a_analysis_agrees :
  assert property (p_analysis_agrees);

  property p_abort_length;
    @(posedge clk) disable iff (!rst_n) abort_take |=> busy [* T_ABORT] ##1 !busy;
  endproperty
  a_abort_length :
  assert property (p_abort_length);

  property p_abort_quiet;
    @(posedge clk) disable iff (!rst_n)
        abort_take |=> (!op_valid && !rec_write && !result_write) [* T_ABORT];
  endproperty
  a_abort_quiet :
  assert property (p_abort_quiet);

  property p_busy_from_start;
    @(posedge clk) disable iff (!rst_n) $rose(
        busy
    ) |-> $past(
        run_start
    );
  endproperty
  a_busy_from_start :
  assert property (p_busy_from_start);

  property p_fail_in_run;
    @(posedge clk) disable iff (!rst_n) fail_valid |-> busy;
  endproperty
  a_fail_in_run :
  assert property (p_fail_in_run);

  property p_hold_falls_at_end;
    @(posedge clk) disable iff (!rst_n) $fell(
        hold_q
    ) |-> $past(
        run_last || check_fail
    );
  endproperty
  a_hold_falls_at_end :
  assert property (p_hold_falls_at_end);

  property p_hold_only_from_reset;
    @(posedge clk) disable iff (!rst_n) !$rose(
        hold_q
    );
  endproperty
  a_hold_only_from_reset :
  assert property (p_hold_only_from_reset);

  // Free is high exactly when neither hold nor own is set and no take of the
  // memory follows within two cycles, and it is low in the two cycles before
  // own rises
  logic [NUM_MEMS-1:0] taking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taking_q <= '0;
    end else begin
      for (int m = 0; m < int'(NUM_MEMS); m++) begin
        taking_q[m] <= taking && (take_mem == MEM_W'(m));
      end
    end
  end

  property p_free;
    @(posedge clk) disable iff (!rst_n) bus_q.free == (hold_q ? '0 : ~(bus_q.own | taking_q));
  endproperty
  a_free :
  assert property (p_free);

  for (genvar m = 0; m < int'(NUM_MEMS); m++) begin : g_free_before_own
    property p_free_before_own;
      @(posedge clk) disable iff (!rst_n) $rose(
          bus_q.own[m]
      ) |-> !$past(
          bus_q.free[m]
      ) && !$past(
          bus_q.free[m], 2
      );
    endproperty
    a_free_before_own :
    assert property (p_free_before_own);
  end

  // At most one memory's bits are high, so a reset lowers one collar's bits alone
  logic one_memory;
  assign one_memory = $onehot0(bus_q.own) && $onehot0(bus_q.op_valid) && $onehot0(bus_q.rec_write);

  property p_one_memory;
    @(posedge clk) disable iff (!rst_n) one_memory;
  endproperty
  a_one_memory :
  assert property (p_one_memory);
`endif

endmodule
