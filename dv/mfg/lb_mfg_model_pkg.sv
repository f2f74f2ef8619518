// Manufacturing additions to the reference model: register map, decompressor, compactor,
// the cycle model of a compressed run, its scoreboard and the tester's pattern files
package lb_mfg_model_pkg;
  import lb_pkg::*;
  import lb_const_pkg::*;
  import lb_tb_model_pkg::*;
  import lb_tb_sb_pkg::*;

  localparam int unsigned P_INIT = 8;
  localparam int unsigned RING_W = 32;
  localparam int unsigned CHANNEL_STRIDE = 8;
  localparam int unsigned MAX_STROBES = P_INIT + MAX_CHAIN_LEN + 1;

  // Added registers
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMP_MASK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIG = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIG_END = 12'h340;

  // TAP instructions and data registers
  localparam logic [3:0] IR_CAPTURE = 4'b0101;
  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_REGACC = 4'b0010;
  localparam logic [3:0] IR_STATUS = 4'b0011;
  localparam logic [3:0] IR_BYPASS = 4'b1111;
  localparam int unsigned REGACC_W = 45;
  localparam int unsigned STATUS_DR_W = 8;

  // TAP controller states
  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } lb_mfg_tap_e;

  typedef enum logic [1:0] {
    RESULT_DONE      = 2'd0,
    RESULT_BUSY      = 2'd1,
    RESULT_REFUSED   = 2'd2,
    RESULT_ABANDONED = 2'd3
  } lb_mfg_result_e;

  typedef struct packed {
    lb_mfg_result_e result;
    logic           write;
    logic [9:0]     addr;
    logic [31:0]    data;
  } lb_mfg_regacc_t;

  // Shadow of the register file with the added registers
  class lb_mfg_regs extends lb_tb_regs;
    logic [MISR_W-1:0] sig[NUM_INTERVALS];

    function new(lb_prog_t reset_prog);
      super.new(reset_prog);
      clear_signatures();
    endfunction

    function void clear_signatures();
      for (int k = 0; k < NUM_INTERVALS; k++) sig[k] = '0;
    endfunction

    static function bit mfg_mapped(logic [APB_ADDR_W-1:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      if (addr == ADDR_MODE || addr == ADDR_COMP_MASK) return 1'b1;
      if (addr >= ADDR_SIG && addr < ADDR_SIG_END) return 1'b1;
      return lb_tb_regs::mapped(addr);
    endfunction

    static function bit read_only(logic [APB_ADDR_W-1:0] addr);
      return addr == ADDR_ID || (addr >= ADDR_SIG && addr < ADDR_SIG_END);
    endfunction

    function logic [31:0] value(logic [APB_ADDR_W-1:0] addr);
      int unsigned k;
      if (addr == ADDR_MODE) return 32'(prog.compressed);
      if (addr == ADDR_COMP_MASK) return prog.compactor_mask;
      if (addr >= ADDR_SIG && addr < ADDR_SIG_END) begin
        k = (addr - ADDR_SIG) / 8;
        return addr[2] ? sig[k][63:32] : sig[k][31:0];
      end
      return super.value(addr);
    endfunction

    function void store(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
      if (addr == ADDR_MODE) prog.compressed = data[0];
      else if (addr == ADDR_COMP_MASK) prog.compactor_mask = data;
      else if (!read_only(addr)) super.store(addr, data);
    endfunction

    // Every program register, the added ones last
    static function void mfg_program_addresses(ref logic [APB_ADDR_W-1:0] list[$]);
      lb_tb_regs::program_addresses(list);
      list.push_back(ADDR_COMP_MASK);
      list.push_back(ADDR_MODE);
    endfunction
  endclass

  function automatic longint unsigned comp_run_cycles(input lb_prog_t prog);
    longint unsigned load;
    longint unsigned patterns;
    load = (longint'(prog.shift_len) + P_INIT) * longint'(prog.shift_div);
    patterns = longint'(prog.patterns) * longint'(prog.intervals);
    return longint'(T_ENTRY) + patterns * (load + longint'(prog.window)) + load +
           longint'(prog.rereset) + longint'(prog.iso_hold) + 1;
  endfunction

  // Configuration check of the manufacturing build
  function automatic lb_err_e mfg_config_error(input lb_prog_t prog, input lb_cfg_t cfg);
    lb_prog_t weighted;
    lb_err_e  code;
    if (!prog.compressed) return config_error(prog, cfg);
    weighted = prog;
    weighted.compressed = 1'b0;
    for (int k = 0; k < NUM_INTERVALS; k++) weighted.x_mask[k] = '1;
    code = config_error(weighted, cfg);
    if (code != ERR_NONE) return code;
    if ((cfg.x_source_chains & ~prog.compactor_mask) != '0) return ERR_UNMASKED_X;
    if (prog.shift_div == 2) return ERR_MODE;
    return ERR_NONE;
  endfunction

  // Decompressor ring and phase shifter
  function automatic logic [RING_W-1:0] ring_step(input logic [RING_W-1:0] ring,
                                                  input logic [NUM_CHANNELS-1:0] channels);
    logic [RING_W-1:0] next;
    next = {ring[RING_W-2:0], 1'b0} ^ (ring[RING_W-1] ? RING_POLY : '0);
    for (int i = 0; i < NUM_CHANNELS; i++) next[CHANNEL_STRIDE*i] ^= channels[i];
    return next;
  endfunction

  function automatic chains_t decompress(input logic [RING_W-1:0] ring);
    chains_t bits;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      bits[c] = ring[DECOMP_TAPS[c][0]] ^ ring[DECOMP_TAPS[c][1]] ^ ring[DECOMP_TAPS[c][2]];
    end
    return bits;
  endfunction

  // Compactor: chain c into channel c mod 4, after the mask
  function automatic logic [NUM_CHANNELS-1:0] compact(input chains_t sample,
                                                      input chains_t enabled);
    logic [NUM_CHANNELS-1:0] channels;
    channels = '0;
    for (int c = 0; c < NUM_CHAINS; c++) channels[c%NUM_CHANNELS] ^= sample[c] & enabled[c];
    return channels;
  endfunction

  // Channel data and care bits of one load
  class lb_mfg_load;
    logic [NUM_CHANNELS-1:0] channels[$];
    int unsigned care_chain[$];
    int unsigned care_cell[$];
    bit care_value[$];
  endclass

  // One compressed run of a pattern file
  class lb_mfg_pattern_set;
    int unsigned index;
    int unsigned shift_len;
    lb_mfg_load loads[$];

    function logic [NUM_CHANNELS-1:0] channels(int unsigned load, int unsigned strobe);
      if (load >= loads.size() || strobe >= loads[load].channels.size()) return '0;
      return loads[load].channels[strobe];
    endfunction
  endclass

  // What a test asks the encoder for: care density in parts per million
  typedef struct {
    int unsigned index;
    int unsigned shift_len;
    int unsigned loads;
    int unsigned care_min_ppm;
    int unsigned care_max_ppm;
    int unsigned seed;
  } lb_mfg_request_t;

  function automatic bit write_request(input string path, input lb_cfg_t cfg,
                                       input lb_mfg_request_t runs[$]);
    int file;
    file = $fopen(path, "w");
    if (file == 0) return 1'b0;
    $fdisplay(file, "p_init %0d", P_INIT);
    $fdisplay(file, "channels %0d", NUM_CHANNELS);
    for (int c = 0; c < NUM_CHAINS; c++) $fdisplay(file, "length %0d %0d", c, cfg.chain_length[c]);
    foreach (runs[i]) begin
      $fdisplay(file, "run %0d %0d %0d %0d %0d %0d", runs[i].index, runs[i].shift_len,
                runs[i].loads, runs[i].care_min_ppm, runs[i].care_max_ppm, runs[i].seed);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  function automatic int hex_digit(input byte character);
    if (character >= "0" && character <= "9") return int'(character - "0");
    if (character >= "a" && character <= "f") return int'(character - "a") + 10;
    if (character >= "A" && character <= "F") return int'(character - "A") + 10;
    return -1;
  endfunction

  // Reads the encoder's output; returns an empty string or the first problem found
  function automatic string read_patterns(input string path, ref lb_mfg_pattern_set sets[$]);
    int file;
    string line;
    string key;
    string text;
    int number;
    int values[3];
    lb_mfg_pattern_set set;
    lb_mfg_load load;
    sets.delete();
    file = $fopen(path, "r");
    if (file == 0) return $sformatf("cannot open %s", path);
    number = 0;
    set = null;
    load = null;
    while ($fgets(
        line, file
    ) != 0) begin
      number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "run": begin
          if ($sscanf(line, "run %d %d %d", values[0], values[1], values[2]) != 3) break;
          set = new();
          set.index = values[0];
          set.shift_len = values[1];
          sets.push_back(set);
        end
        "load": begin
          if (set == null || $sscanf(line, "load %d %d", values[0], values[1]) != 2) break;
          if (values[0] != set.loads.size()) break;
          load = new();
          set.loads.push_back(load);
        end
        "chan": begin
          if (load == null || $sscanf(line, "chan %s", text) != 1) break;
          if (text.len() != int'(P_INIT + set.shift_len)) break;
          for (int i = 0; i < text.len(); i++) begin
            if (hex_digit(text[i]) < 0) break;
            load.channels.push_back(NUM_CHANNELS'(hex_digit(text[i])));
          end
          if (load.channels.size() != text.len()) break;
        end
        "care": begin
          if (load == null || $sscanf(line, "care %d %d %d", values[0], values[1], values[2]) != 3)
            break;
          load.care_chain.push_back(values[0]);
          load.care_cell.push_back(values[1]);
          load.care_value.push_back(values[2] != 0);
        end
        "end": begin
          set  = null;
          load = null;
        end
        default: break;
      endcase
      key = "";
    end
    $fclose(file);
    if (key != "") return $sformatf("%s:%0d: cannot parse '%s'", path, number, line);
    if (sets.size() == 0) return $sformatf("%s: no runs", path);
    return "";
  endfunction

  // Cycle model of a compressed run, from cycle 0 to DONE
  class lb_mfg_comp_run;
    lb_prog_t prog;
    lb_cfg_t cfg;
    lb_mfg_pattern_set patterns_in;

    int unsigned div;
    int unsigned shift_len;
    int unsigned load_cycles;
    int unsigned period;
    int unsigned patterns;
    longint unsigned exit_cycle;
    longint unsigned done_cycle;

    // position and state
    longint unsigned t;
    local logic [RING_W-1:0] ring;
    local chains_t si;
    local int unsigned edge_phase;
    local int unsigned half_first;
    local int unsigned half_last;
    local chains_t length_valid[MAX_CHAIN_LEN];
    local logic [NUM_CHANNELS-1:0] compacted;

    // Results of the last cycle
    bit strobe;
    bit out_check;
    logic [NUM_CHANNELS-1:0] out_expected;
    int unsigned strobe_load;
    int unsigned strobe_period;
    bit cells_due;
    int unsigned cells_load;
    int unsigned strobes;
    int unsigned shifts;

    function new(lb_prog_t run_prog, lb_cfg_t chip, lb_mfg_pattern_set data);
      prog = run_prog;
      cfg = chip;
      patterns_in = data;
      div = int'(prog.shift_div);
      shift_len = int'(prog.shift_len);
      load_cycles = (shift_len + P_INIT) * div;
      period = load_cycles + int'(prog.window);
      patterns = int'(prog.patterns) * int'(prog.intervals);
      exit_cycle = longint'(T_ENTRY) + longint'(patterns) * longint'(period) + load_cycles;
      done_cycle = comp_run_cycles(prog);
      for (int s = 0; s < MAX_CHAIN_LEN; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          length_valid[s][c] = s < int'(cfg.chain_length[c]) && !prog.compactor_mask[c];
        end
      end
      t = 0;
      ring = '0;
      si = '0;
      compacted = '0;
      strobes = 0;
      shifts = 0;
    endfunction

    // Strobe in cycle t when a period (or the end of the final unload) starts at t + 2
    local function void strobe_cycle();
      longint unsigned start;
      longint unsigned offset;
      int unsigned load;
      int unsigned j;
      strobe = 1'b0;
      out_check = 1'b0;
      start = t + 2;
      if (start < T_ENTRY || start > exit_cycle) return;
      if (start == exit_cycle) begin
        strobe = 1'b1;
        out_check = 1'b1;
        out_expected = compacted;
        strobe_load = patterns;
        strobe_period = P_INIT + shift_len;
        strobes++;
        return;
      end
      load   = int'((start - T_ENTRY) / period);
      offset = (start - T_ENTRY) % period;
      if (offset >= load_cycles || offset % div != 0) return;
      j = int'(offset / div);
      strobe = 1'b1;
      strobe_load = load;
      strobe_period = j;
      strobes++;
      if (j == 0) begin
        out_check = load != 0;
        out_expected = compacted;
        ring = '0;
      end else begin
        out_check = 1'b1;
        out_expected = j <= P_INIT ? '0 : compacted;
      end
      ring = ring_step(ring, load < patterns ? patterns_in.channels(load, j) : '0);
    endfunction

    // Channel data the tester applies at strobe j of a load
    function logic [NUM_CHANNELS-1:0] channels(int unsigned load, int unsigned j);
      return load < patterns ? patterns_in.channels(load, j) : '0;
    endfunction

    // Expected CUT controls in cycle t; so_last is cut_so in cycle t - 1
    function cut_req_t next_cycle(chains_t so_last);
      cut_req_t req;
      req = '0;
      req.test_mode = 1'b1;
      req.rst_n = 1'b1;
      cells_due = 1'b0;
      strobe_cycle();
      if (t < T_ENTRY) begin
        req.so_gate = 1'b1;
        req.se = t >= longint'(T_ENTRY - int'(prog.se_settle));
      end else if (t < exit_cycle) begin
        int unsigned load;
        int unsigned offset;
        load   = int'((t - T_ENTRY) / period);
        offset = int'((t - T_ENTRY) % period);
        if (offset < load_cycles) begin
          int unsigned j;
          int unsigned phase;
          j = offset / div;
          phase = offset % div;
          req.se = 1'b1;
          req.so_gate = 1'b1;
          if (j >= P_INIT) begin
            if (phase == 0) begin
              // unload sample j - P_INIT of the previous pattern, then the next chain inputs
              compacted = compact(so_last, length_valid[j-P_INIT]);
              si = load < patterns ? decompress(ring) : '0;
              edge_phase = t[0] ? 1 : 0;
              shifts++;
            end
            req.clk_en_core = phase == edge_phase;
            req.clk_en_half = phase == edge_phase;
          end
        end else begin
          int unsigned w;
          int unsigned last_core;
          w = offset - load_cycles;
          last_core = int'(prog.se_lead) + int'(prog.core_pulses);
          if (w == 0) begin
            half_first = last_core + int'(prog.stagger);
            if (((t + longint'(half_first)) % 2) != 0) half_first++;
            half_last  = half_first + 2 * int'(prog.half_pulses);
            cells_due  = 1'b1;
            cells_load = load;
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
      t++;
      return req;
    endfunction
  endclass

  // Signals seen at the falling edge of every cycle, with the tester channels
  typedef struct packed {
    lb_tb_obs_t              base;
    logic [NUM_CHANNELS-1:0] chan_in;
    logic [NUM_CHANNELS-1:0] chan_out;
    logic                    chan_strobe;
  } lb_mfg_obs_t;

  typedef enum int {
    COMP_IDLE,
    COMP_ARMED,
    COMP_RUN
  } lb_mfg_comp_state_e;

  // Scoreboard of compressed runs: controls, strobes, compacted responses and run length
  class lb_mfg_comp_sb;
    int unsigned errors;
    int unsigned checks;
    int unsigned care_checks;
    int unsigned out_checks;
    int unsigned out_nonzero;
    lb_mfg_comp_state_e state;
    lb_mfg_comp_run run;
    lb_cfg_t cfg;

    bit lock;
    bit irq_enable;
    longint unsigned cycle0;
    longint unsigned length;
    int unsigned runs;
    local lb_prog_t prog;
    local lb_mfg_pattern_set data;
    local bit req_seen;
    local bit gnt_seen;
    local chains_t so_last;
    local lb_mfg_obs_t last;

    function new(lb_cfg_t chip);
      cfg = chip;
      errors = 0;
      checks = 0;
      care_checks = 0;
      out_checks = 0;
      out_nonzero = 0;
      state = COMP_IDLE;
      runs = 0;
      last = '0;
    endfunction

    function void error(longint unsigned cycle, string text);
      errors++;
      if (errors <= 100) $display("%0d: ERROR %s", cycle, text);
    endfunction

    function void check(bit ok, longint unsigned cycle, string text);
      checks++;
      if (!ok) error(cycle, text);
    endfunction

    function bit busy();
      return state != COMP_IDLE;
    endfunction

    function void arm(lb_prog_t run_prog, lb_mfg_pattern_set run_data, bit lock_now, bit irq_now);
      if (state != COMP_IDLE) error(0, "compressed scoreboard armed during a run");
      prog = run_prog;
      data = run_data;
      lock = lock_now;
      irq_enable = irq_now;
      req_seen = 1'b0;
      gnt_seen = 1'b0;
      state = COMP_ARMED;
    endfunction

    function void sample (longint unsigned cycle, lb_mfg_obs_t obs);
      if (!obs.base.rst_n) begin
        check(!obs.chan_strobe, cycle, "chan_strobe high in reset");
        if (state != COMP_IDLE) error(cycle, "reset during a compressed run");
        state = COMP_IDLE;
      end else begin
        case (state)
          COMP_IDLE: begin
            check(!obs.chan_strobe, cycle, "chan_strobe outside a compressed run");
          end
          COMP_ARMED: armed_cycle(cycle, obs);
          default: run_cycle(cycle, obs);
        endcase
      end
      so_last = obs.base.so;
      last = obs;
    endfunction

    local function void armed_cycle(longint unsigned cycle, lb_mfg_obs_t obs);
      if (obs.base.pmu_req && !last.base.pmu_req) req_seen = 1'b1;
      if (req_seen && obs.base.pmu_gnt) gnt_seen = 1'b1;
      check(!obs.base.pmu_abort, cycle, "abort during a compressed run");
      if (obs.base.cut.test_mode) begin
        check(gnt_seen && obs.base.pmu_req && obs.base.half_phase, cycle,
              "cycle 0 without a grant or with half_phase low");
        cycle0 = cycle;
        run = new(prog, cfg, data);
        state = COMP_RUN;
        $display("%0d: compressed run starts, %0d patterns, %0d cycles expected", cycle,
                 run.patterns, run.done_cycle);
        run_cycle(cycle, obs);
        return;
      end
      check(!obs.chan_strobe, cycle, "chan_strobe before cycle 0");
      check(
          !obs.base.cut.se && !obs.base.cut.clk_en_core && !obs.base.cut.clk_en_half &&
            obs.base.cut.si == '0,
          cycle, "CUT controls moved before cycle 0");
    endfunction

    local function void run_cycle(longint unsigned cycle, lb_mfg_obs_t obs);
      longint unsigned t;
      cut_req_t expected;
      t = cycle - cycle0;
      check(!obs.base.pmu_abort && (obs.base.pmu_gnt || t >= run.done_cycle), cycle,
            "abort or grant loss during a compressed run");
      expected = run.next_cycle(so_last);
      if (obs.base.cut != expected) begin
        error(cycle, $sformatf(
              "compressed run cycle %0d: CUT controls %s, expected %s",
              t,
              show(
                  obs.base.cut
              ),
              show(
                  expected
              )
              ));
      end
      checks++;
      if (obs.chan_strobe != run.strobe) begin
        error(cycle, $sformatf(
              "compressed run cycle %0d: chan_strobe %0b, expected %0b",
              t,
              obs.chan_strobe,
              run.strobe
              ));
      end
      if (run.strobe && run.out_check && obs.chan_out != run.out_expected) begin
        error(cycle, $sformatf(
              "compressed run cycle %0d: chan_out %h at the strobe of load %0d period %0d, expected %h",
              t,
              obs.chan_out,
              run.strobe_load,
              run.strobe_period,
              run.out_expected
              ));
      end
      if (run.strobe && run.out_check) begin
        out_checks++;
        if (run.out_expected != '0) out_nonzero++;
      end
      if (run.strobe && obs.chan_in != run.channels(
              run.strobe_load, run.strobe_period
          ) && run.strobe_period < P_INIT + run.shift_len) begin
        error(cycle, $sformatf(
              "compressed run cycle %0d: tester drove %h, expected %h",
              t,
              obs.chan_in,
              run.channels(
                  run.strobe_load, run.strobe_period
              )
              ));
      end
      check(obs.base.iso_active == (t < run.exit_cycle + prog.rereset + prog.iso_hold || lock),
            cycle, $sformatf("compressed run cycle %0d: isolation %0b", t, obs.base.iso_active));
      check(obs.base.fail_lock == lock, cycle, $sformatf(
            "compressed run cycle %0d: fail lock %0b", t, obs.base.fail_lock));
      check(!obs.base.sig_valid, cycle, $sformatf(
            "compressed run cycle %0d: an interval signature was taken", t));
      if (t < run.done_cycle) begin
        check(obs.base.pmu_req && !obs.base.irq, cycle, $sformatf(
              "compressed run cycle %0d: pmu_req %0b irq %0b before the end",
              t,
              obs.base.pmu_req,
              obs.base.irq
              ));
      end else begin
        check(!obs.base.pmu_req && obs.base.irq == irq_enable, cycle, $sformatf(
              "compressed run cycle %0d: pmu_req %0b irq %0b at the end",
              t,
              obs.base.pmu_req,
              obs.base.irq
              ));
        length = t;
        runs++;
        state = COMP_IDLE;
        $display("%0d: compressed run done after %0d cycles, %0d strobes, %0d shifts", cycle, t,
                 run.strobes, run.shifts);
      end
    endfunction

    // Care bits of a load, against the CUT's cells right after its last shift
    function void check_cells(longint unsigned cycle,
                              logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] cells);
      lb_mfg_load  load;
      int unsigned wrong;
      if (run.cells_load >= data.loads.size()) begin
        error(cycle, $sformatf("no care bits for load %0d", run.cells_load));
        return;
      end
      load  = data.loads[run.cells_load];
      wrong = 0;
      foreach (load.care_chain[i]) begin
        care_checks++;
        if (cells[load.care_chain[i]][load.care_cell[i]] != load.care_value[i]) begin
          wrong++;
          if (wrong <= 4) begin
            error(cycle, $sformatf(
                  "load %0d: chain %0d cell %0d is %0b, care bit %0b",
                  run.cells_load,
                  load.care_chain[i],
                  load.care_cell[i],
                  cells[load.care_chain[i]][load.care_cell[i]],
                  load.care_value[i]
                  ));
          end
        end
      end
      if (wrong > 4)
        error(cycle, $sformatf("load %0d: %0d care bits wrong", run.cells_load, wrong));
    endfunction
  endclass

endpackage
