// Transaction-level reference model of the field build
package lb_tb_model_pkg;
  import lb_pkg::*;
  import lb_const_pkg::*;

  localparam int unsigned PRPG_OUTPUTS = 3 * NUM_CHAINS;
  localparam int unsigned HOLD_OUTPUTS = 4 * NUM_CHAINS;
  localparam int unsigned NUM_CODES = 8;
  localparam int unsigned SIG_BOUND = 8;

  typedef logic [NUM_CHAINS-1:0] chains_t;
  typedef logic [NUM_CHAINS-1:0][LEN_W-1:0] lengths_t;

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHIFT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_EN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED01 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED23 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_EXIT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GNT_TIMEOUT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY_DELAY = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMER_PRESCALE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMER_PERIOD = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEED = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_SEED = 12'h140;
  localparam logic [APB_ADDR_W-1:0] ADDR_XMASK = 12'h160;
  localparam logic [APB_ADDR_W-1:0] ADDR_WPLANE = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_WPLANE_END = 12'h1C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_GOLDEN = 12'h200;

  // CTRL and STATUS bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_PERIOD_EN = 1;
  localparam int unsigned CTRL_IRQ_EN = 2;
  localparam logic [31:0] STATUS_W1C = 32'h0000_0082;

  localparam logic [31:0] ID_VALUE = 32'h4C42_0100;

  // LFSR and MISR steps
  function automatic logic [PRPG_W-1:0] prpg_step(input logic [PRPG_W-1:0] state);
    return {state[PRPG_W-2:0], 1'b0} ^ (state[PRPG_W-1] ? PRPG_POLY : '0);
  endfunction

  function automatic logic [HOLD_W-1:0] hold_step(input logic [HOLD_W-1:0] state);
    return {state[HOLD_W-2:0], 1'b0} ^ (state[HOLD_W-1] ? HOLD_POLY : '0);
  endfunction

  function automatic logic [MISR_W-1:0] misr_step(input logic [MISR_W-1:0] state,
                                                  input chains_t sample);
    logic [MISR_W-1:0] spread;
    spread = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      spread[2*c] = sample[c];
    end
    return {state[MISR_W-2:0], 1'b0} ^ (state[MISR_W-1] ? MISR_POLY : '0) ^ spread;
  endfunction

  // Program facts
  function automatic logic [WCODE_W-1:0] weight_code(input lb_prog_t prog, input int set,
                                                     input int chain);
    logic [WCODE_W-1:0] code;
    for (int b = 0; b < WCODE_W; b++) begin
      code[b] = prog.weight_plane[set][b][chain];
    end
    return code;
  endfunction

  function automatic int unsigned window_min(input lb_prog_t prog);
    return int'(prog.se_lead) + int'(prog.core_pulses) + 1 + int'(prog.stagger) +
           2 * (int'(prog.half_pulses) + 1) + int'(prog.se_trail) + int'(prog.se_settle) - 1;
  endfunction

  function automatic longint unsigned run_cycles(input lb_prog_t prog);
    longint unsigned load;
    longint unsigned patterns;
    load = longint'(prog.shift_len) * longint'(prog.shift_div);
    patterns = longint'(prog.patterns) * longint'(prog.intervals);
    return longint'(T_ENTRY) + patterns * (load + longint'(prog.window)) + load +
           longint'(prog.rereset) + longint'(prog.iso_hold) + 1;
  endfunction

  // Configuration check, lowest failing code
  function automatic lb_err_e config_error(input lb_prog_t prog, input lb_cfg_t cfg);
    int unsigned longest;
    longest = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (int'(cfg.chain_length[c]) > longest) longest = int'(cfg.chain_length[c]);
    end
    if (prog.shift_div < 2 || prog.shift_div > 16) return ERR_SHIFT_DIV;
    if (prog.shift_len == 0 || prog.shift_len > MAX_CHAIN_LEN) return ERR_SHIFT_LEN;
    if (int'(prog.shift_len) < longest) return ERR_SHORT_SHIFT;
    if (prog.patterns == 0 || prog.intervals == 0 || prog.intervals > NUM_INTERVALS) begin
      return ERR_COUNT;
    end
    if (prog.run_length == '0) return ERR_SCHEDULE;
    if (prog.stagger < MIN_STAGGER || prog.se_lead == 0 || prog.se_trail == 0 ||
        prog.se_settle == 0 || prog.so_release == 0 || prog.so_release > prog.se_lead ||
        prog.rereset == 0 || prog.iso_hold == 0) begin
      return ERR_FIELD;
    end
    if (int'(prog.window) < window_min(prog)) return ERR_WINDOW;
    if (prog.shift_div == 2 && prog.window[0]) return ERR_ODD_WINDOW;
    for (int k = 0; k < int'(prog.intervals); k++) begin
      if (prog.seed[k] == '0 || prog.hold_seed[k] == '0) return ERR_ZERO_SEED;
    end
    for (int k = 0; k < int'(prog.intervals); k++) begin
      if ((cfg.x_source_chains & ~prog.x_mask[k]) != '0) return ERR_UNMASKED_X;
    end
    if (prog.compressed && !cfg.mfg) return ERR_MODE;
    return ERR_NONE;
  endfunction

  // PRPG, phase shifters, weighting, hold decisions and the weight schedule
  class lb_tb_stim;
    local lb_prog_t prog;
    local logic [PRPG_W-1:0] prpg_tap[PRPG_OUTPUTS];
    local logic [HOLD_W-1:0] hold_tap[HOLD_OUTPUTS];
    local chains_t code_chains[NUM_WSETS][NUM_CODES];
    local logic [PRPG_W-1:0] prpg;
    local logic [HOLD_W-1:0] hold;
    local chains_t last_bits;
    local int unsigned set;
    local int unsigned set_left;
    int unsigned pattern_set;

    function new(lb_prog_t run_prog);
      prog = run_prog;
      for (int o = 0; o < PRPG_OUTPUTS; o++) begin
        prpg_tap[o] = '0;
        for (int j = 0; j < 3; j++) prpg_tap[o][PRPG_TAPS[o][j]] = 1'b1;
      end
      for (int o = 0; o < HOLD_OUTPUTS; o++) begin
        hold_tap[o] = '0;
        for (int j = 0; j < 3; j++) hold_tap[o][HOLD_TAPS[o][j]] = 1'b1;
      end
      for (int s = 0; s < NUM_WSETS; s++) begin
        for (int code = 0; code < NUM_CODES; code++) code_chains[s][code] = '0;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          code_chains[s][int'(weight_code(prog, s, c))][c] = 1'b1;
        end
      end
      prpg = '0;
      hold = '0;
      last_bits = '0;
      set = 0;
      while (prog.run_length[set] == 0 && set < NUM_WSETS - 1) set++;
      set_left = int'(prog.run_length[set]);
    endfunction

    // Load of pattern p, counted over the whole run
    function void start_pattern(int unsigned pattern);
      if (pattern % int'(prog.patterns) == 0) begin
        prpg = prog.seed[pattern/int'(prog.patterns)];
        hold = prog.hold_seed[pattern/int'(prog.patterns)];
      end
      pattern_set = set;
      set_left--;
      while (set_left == 0) begin
        set = (set + 1) % NUM_WSETS;
        set_left = int'(prog.run_length[set]);
      end
    endfunction

    function chains_t weighted_bits();
      chains_t b0;
      chains_t b1;
      chains_t b2;
      chains_t half;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        b0[c] = ^(prpg & prpg_tap[3*c]);
        b1[c] = ^(prpg & prpg_tap[3*c+1]);
        b2[c] = ^(prpg & prpg_tap[3*c+2]);
      end
      half = code_chains[pattern_set][2] | code_chains[pattern_set][5] |
             code_chains[pattern_set][6] | code_chains[pattern_set][7];
      return (b0 & b1 & b2 & code_chains[pattern_set][0]) |
             (b0 & b1 & code_chains[pattern_set][1]) |
             (b0 & half) |
             ((b0 | b1) & code_chains[pattern_set][3]) |
             ((b0 | b1 | b2) & code_chains[pattern_set][4]);
    endfunction

    function chains_t held_chains();
      chains_t held;
      logic [3:0] value;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int j = 0; j < 4; j++) value[j] = ^(hold & hold_tap[4*c+j]);
        held[c] = prog.hold_enable[c] && (value < prog.hold_density);
      end
      return held;
    endfunction

    // Scan-in bits of the next shift, then one step of both LFSRs
    function chains_t shift();
      chains_t held;
      chains_t bits;
      held = held_chains();
      bits = (held & last_bits) | (~held & weighted_bits());
      last_bits = bits;
      prpg = prpg_step(prpg);
      hold = hold_step(hold);
      return bits;
    endfunction

    function logic [PRPG_W-1:0] prpg_state();
      return prpg;
    endfunction

    function logic [HOLD_W-1:0] hold_state();
      return hold;
    endfunction
  endclass

  // One interval signature, with the edge of its last sample
  typedef struct {
    int unsigned     interval;
    logic [63:0]     value;
    longint unsigned last_edge;
  } lb_tb_sig_t;

  // Cycle-level expectation of one run, from cycle 0 (test mode rises) to DONE
  class lb_tb_run;
    lb_prog_t prog;
    lb_cfg_t cfg;
    lb_tb_stim stim;

    int unsigned load_cycles;
    int unsigned period;
    int unsigned patterns;
    longint unsigned exit_cycle;
    longint unsigned done_cycle;

    // position
    longint unsigned t;
    local int unsigned load;
    local int unsigned offset;
    local int unsigned shift_index;
    local int unsigned shift_phase;
    local int unsigned edge_phase;
    local int unsigned half_first;
    local int unsigned half_last;
    local chains_t si;

    // response
    local chains_t length_valid[MAX_CHAIN_LEN];
    local logic [MISR_W-1:0] misr;
    lb_tb_sig_t signatures[$];
    logic [NUM_INTERVALS-1:0] fail_map;
    int unsigned samples;

    function new(lb_prog_t run_prog, lb_cfg_t chip);
      prog = run_prog;
      cfg = chip;
      stim = new(prog);
      load_cycles = int'(prog.shift_len) * int'(prog.shift_div);
      period = load_cycles + int'(prog.window);
      patterns = int'(prog.patterns) * int'(prog.intervals);
      exit_cycle = longint'(T_ENTRY) + longint'(patterns) * longint'(period) + load_cycles;
      done_cycle = run_cycles(prog);
      for (int s = 0; s < MAX_CHAIN_LEN; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) length_valid[s][c] = s < int'(cfg.chain_length[c]);
      end
      t = 0;
      load = 0;
      offset = 0;
      si = '0;
      misr = '0;
      fail_map = '0;
      samples = 0;
    endfunction

    // Cycle of the first shift of load p, from cycle 0
    function longint unsigned load_start(int unsigned p);
      return longint'(T_ENTRY) + longint'(p) * longint'(period);
    endfunction

    // Unload sample s of pattern q, taken at the end of cycle Ts - 1
    local function void absorb(int unsigned q, int unsigned s, chains_t so);
      int unsigned interval;
      chains_t valid;
      interval = q / int'(prog.patterns);
      if (q % int'(prog.patterns) == 0 && s == 0) misr = '0;
      valid = length_valid[s] & ~prog.x_mask[interval];
      misr  = misr_step(misr, so & valid);
      samples++;
      if (q % int'(prog.patterns) == int'(prog.patterns) - 1 && s == int'(prog.shift_len) - 1) begin
        lb_tb_sig_t sig;
        sig.interval = interval;
        sig.value = misr;
        sig.last_edge = t;
        signatures.push_back(sig);
        if (misr != prog.golden[interval]) fail_map[interval] = 1'b1;
      end
    endfunction

    // Expected CUT controls in cycle t; so_last is cut_so in cycle t - 1
    function cut_req_t next_cycle(chains_t so_last);
      cut_req_t req;
      req = '0;
      req.test_mode = 1'b1;
      req.rst_n = 1'b1;
      if (t < T_ENTRY) begin
        req.so_gate = 1'b1;
        req.se = t >= longint'(T_ENTRY - int'(prog.se_settle));
      end else if (t < exit_cycle) begin
        if (offset < load_cycles) begin
          if (shift_phase == 0) begin
            if (load > 0) absorb(load - 1, shift_index, so_last);
            if (load < patterns) begin
              if (shift_index == 0) stim.start_pattern(load);
              si = stim.shift();
            end else begin
              si = '0;
            end
            edge_phase = t[0] ? 1 : 0;
          end
          req.se = 1'b1;
          req.so_gate = 1'b1;
          req.clk_en_core = shift_phase == edge_phase;
          req.clk_en_half = shift_phase == edge_phase;
        end else begin
          int unsigned w;
          int unsigned last_core;
          w = offset - load_cycles;
          last_core = int'(prog.se_lead) + int'(prog.core_pulses);
          if (w == 0) begin
            half_first = last_core + int'(prog.stagger);
            if (((t + longint'(half_first)) % 2) != 0) half_first++;
            half_last = half_first + 2 * int'(prog.half_pulses);
          end
          req.se = w > half_last + int'(prog.se_trail);
          req.so_gate = w < int'(prog.se_lead - prog.so_release) || w > half_last;
          req.clk_en_core = w >= int'(prog.se_lead) && w <= last_core;
          req.clk_en_half = w >= half_first && w <= half_last && ((w - half_first) % 2 == 0);
        end
        req.si = si;
      end else begin
        req.test_mode = 1'b0;
        req.rst_n = t >= exit_cycle + longint'(prog.rereset);
      end
      advance();
      return req;
    endfunction

    local function void advance();
      t++;
      if (t <= T_ENTRY || t > exit_cycle) return;
      offset++;
      shift_phase++;
      if (shift_phase == int'(prog.shift_div)) begin
        shift_phase = 0;
        shift_index++;
      end
      if (offset == period) begin
        offset = 0;
        shift_phase = 0;
        shift_index = 0;
        load++;
      end
    endfunction

    // Window cycle w of cycle t of the run, or -1 outside every window
    function int window_cycle(longint unsigned cycle);
      longint unsigned offset_in_period;
      if (cycle < T_ENTRY || cycle >= exit_cycle - load_cycles) return -1;
      offset_in_period = (cycle - T_ENTRY) % period;
      if (offset_in_period < load_cycles) return -1;
      return int'(offset_in_period - load_cycles);
    endfunction

    // Isolation expected in cycle t of the run
    function bit iso_expected(longint unsigned cycle, bit keep);
      if (cycle < exit_cycle + longint'(prog.rereset) + longint'(prog.iso_hold)) return 1'b1;
      return keep;
    endfunction
  endclass

  // Shadow of the register file
  class lb_tb_regs;
    lb_prog_t prog;
    bit period_enable;
    bit irq_enable;

    function new(lb_prog_t reset_prog);
      prog = reset_prog;
      period_enable = reset_prog.period_enable;
      irq_enable = 1'b0;
    endfunction

    static function bit mapped(logic [APB_ADDR_W-1:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      if (addr <= ADDR_ID) return 1'b1;
      if (addr >= ADDR_SHIFT && addr <= ADDR_TIMER_PERIOD) return 1'b1;
      if (addr >= ADDR_SEED && addr < ADDR_WPLANE) return 1'b1;
      if (addr >= ADDR_WPLANE && addr < ADDR_WPLANE_END) return addr[3:2] != 2'd3;
      if (addr >= ADDR_GOLDEN && addr < ADDR_GOLDEN + 12'h040) return 1'b1;
      return 1'b0;
    endfunction

    // Value of a program register (not CTRL, STATUS or ID)
    function logic [31:0] value(logic [APB_ADDR_W-1:0] addr);
      int unsigned k;
      logic [31:0] data;
      data = '0;
      case (addr)
        ADDR_CTRL: begin
          data[CTRL_PERIOD_EN] = period_enable;
          data[CTRL_IRQ_EN] = irq_enable;
        end
        ADDR_SHIFT: begin
          data[8:0]   = prog.shift_len;
          data[20:16] = prog.shift_div;
        end
        ADDR_WINDOW: begin
          data = {
            prog.so_release,
            prog.se_settle,
            prog.se_trail,
            prog.se_lead,
            prog.stagger,
            prog.half_pulses,
            prog.core_pulses,
            prog.window
          };
        end
        ADDR_COUNT: begin
          data[15:0]  = prog.patterns;
          data[19:16] = prog.intervals;
        end
        ADDR_HOLD: data[3:0] = prog.hold_density;
        ADDR_HOLD_EN: data = prog.hold_enable;
        ADDR_SCHED01: data = {prog.run_length[1], prog.run_length[0]};
        ADDR_SCHED23: data = {prog.run_length[3], prog.run_length[2]};
        ADDR_EXIT: data[15:0] = {prog.iso_hold, prog.rereset};
        ADDR_GNT_TIMEOUT: data[23:0] = prog.grant_timeout;
        ADDR_RETRY_DELAY: data[23:0] = prog.retry_delay;
        ADDR_TIMER_PRESCALE: data[15:0] = prog.timer_prescale;
        ADDR_TIMER_PERIOD: data = prog.timer_period;
        default: begin
          if (addr >= ADDR_SEED && addr < ADDR_HOLD_SEED) begin
            k = (addr - ADDR_SEED) / 8;
            data = addr[2] ? prog.seed[k][63:32] : prog.seed[k][31:0];
          end else if (addr >= ADDR_HOLD_SEED && addr < ADDR_XMASK) begin
            data[15:0] = prog.hold_seed[(addr-ADDR_HOLD_SEED)/4];
          end else if (addr >= ADDR_XMASK && addr < ADDR_WPLANE) begin
            data = prog.x_mask[(addr-ADDR_XMASK)/4];
          end else if (addr >= ADDR_WPLANE && addr < ADDR_WPLANE_END && addr[3:2] != 2'd3) begin
            data = prog.weight_plane[(addr-ADDR_WPLANE)/16][addr[3:2]];
          end else if (addr >= ADDR_GOLDEN && addr < ADDR_GOLDEN + 12'h040) begin
            k = (addr - ADDR_GOLDEN) / 8;
            data = addr[2] ? prog.golden[k][63:32] : prog.golden[k][31:0];
          end
        end
      endcase
      return data;
    endfunction

    // Store a program register write (byte strobes already merged)
    function void store(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
      int unsigned k;
      case (addr)
        ADDR_CTRL: begin
          period_enable = data[CTRL_PERIOD_EN];
          irq_enable = data[CTRL_IRQ_EN];
        end
        ADDR_SHIFT: begin
          prog.shift_len = data[8:0];
          prog.shift_div = data[20:16];
        end
        ADDR_WINDOW: begin
          {prog.so_release, prog.se_settle, prog.se_trail, prog.se_lead, prog.stagger,
           prog.half_pulses, prog.core_pulses, prog.window} = data;
        end
        ADDR_COUNT: begin
          prog.patterns  = data[15:0];
          prog.intervals = data[19:16];
        end
        ADDR_HOLD: prog.hold_density = data[3:0];
        ADDR_HOLD_EN: prog.hold_enable = data;
        ADDR_SCHED01: {prog.run_length[1], prog.run_length[0]} = data;
        ADDR_SCHED23: {prog.run_length[3], prog.run_length[2]} = data;
        ADDR_EXIT: {prog.iso_hold, prog.rereset} = data[15:0];
        ADDR_GNT_TIMEOUT: prog.grant_timeout = data[23:0];
        ADDR_RETRY_DELAY: prog.retry_delay = data[23:0];
        ADDR_TIMER_PRESCALE: prog.timer_prescale = data[15:0];
        ADDR_TIMER_PERIOD: prog.timer_period = data;
        default: begin
          if (addr >= ADDR_SEED && addr < ADDR_HOLD_SEED) begin
            k = (addr - ADDR_SEED) / 8;
            if (addr[2]) prog.seed[k][63:32] = data;
            else prog.seed[k][31:0] = data;
          end else if (addr >= ADDR_HOLD_SEED && addr < ADDR_XMASK) begin
            prog.hold_seed[(addr-ADDR_HOLD_SEED)/4] = data[15:0];
          end else if (addr >= ADDR_XMASK && addr < ADDR_WPLANE) begin
            prog.x_mask[(addr-ADDR_XMASK)/4] = data;
          end else if (addr >= ADDR_WPLANE && addr < ADDR_WPLANE_END && addr[3:2] != 2'd3) begin
            prog.weight_plane[(addr-ADDR_WPLANE)/16][addr[3:2]] = data;
          end else if (addr >= ADDR_GOLDEN && addr < ADDR_GOLDEN + 12'h040) begin
            k = (addr - ADDR_GOLDEN) / 8;
            if (addr[2]) prog.golden[k][63:32] = data;
            else prog.golden[k][31:0] = data;
          end
        end
      endcase
    endfunction

    static function logic [31:0] strobe_mask(logic [3:0] strb);
      logic [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
      return mask;
    endfunction

    // Every program register address, in write order
    static function void program_addresses(ref logic [APB_ADDR_W-1:0] list[$]);
      list.delete();
      for (logic [APB_ADDR_W-1:0] a = ADDR_SHIFT; a <= ADDR_TIMER_PERIOD; a += 4) list.push_back(a);
      for (logic [APB_ADDR_W-1:0] a = ADDR_SEED; a < ADDR_GOLDEN + 12'h040; a += 4) begin
        if (mapped(a)) list.push_back(a);
      end
    endfunction
  endclass

  // STATUS word from its fields
  function automatic logic [31:0] status_word(input lb_status_t status);
    logic [31:0] word;
    word = '0;
    word[0] = status.busy;
    word[1] = status.done;
    word[2] = status.pass;
    word[3] = status.fail;
    word[4] = status.aborted;
    word[5] = status.timeout;
    word[6] = status.lock;
    word[7] = status.missed_tick;
    word[8] = status.post_pending;
    word[10:9] = status.source;
    word[15:12] = status.err;
    word[23:16] = status.fail_map;
    return word;
  endfunction

endpackage
