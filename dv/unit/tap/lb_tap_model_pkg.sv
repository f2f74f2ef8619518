// Reference model of the TAP and of the register map as seen through REGACC
package lb_tap_model_pkg;
  import lb_pkg::*;

  // TAP controller states, numbered as in the state table of IEEE 1149.1 BSDL
  typedef enum logic [3:0] {
    EXIT2_DR         = 4'h0,
    EXIT1_DR         = 4'h1,
    SHIFT_DR         = 4'h2,
    PAUSE_DR         = 4'h3,
    SELECT_IR_SCAN   = 4'h4,
    UPDATE_DR        = 4'h5,
    CAPTURE_DR       = 4'h6,
    SELECT_DR_SCAN   = 4'h7,
    EXIT2_IR         = 4'h8,
    EXIT1_IR         = 4'h9,
    SHIFT_IR         = 4'hA,
    PAUSE_IR         = 4'hB,
    RUN_TEST_IDLE    = 4'hC,
    UPDATE_IR        = 4'hD,
    CAPTURE_IR       = 4'hE,
    TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  localparam int NUM_TAP_STATES = 16;

  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    case (state)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   return tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      default:          return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;  // UPDATE_IR
    endcase
  endfunction

  // Shortest TMS sequence from Test-Logic-Reset to a state, LSB first
  function automatic int tap_path(tap_state_e target, output bit [31:0] tms_bits);
    tap_state_e frontier[$];
    int         depth[tap_state_e];
    bit  [31:0] path[tap_state_e];
    tap_state_e state;
    tap_state_e next;
    frontier.push_back(TEST_LOGIC_RESET);
    depth[TEST_LOGIC_RESET] = 0;
    path[TEST_LOGIC_RESET]  = '0;
    while (frontier.size() > 0) begin
      state = frontier.pop_front();
      for (int tms = 0; tms < 2; tms++) begin
        next = tap_next(state, bit'(tms));
        if (!depth.exists(next)) begin
          depth[next] = depth[state] + 1;
          path[next] = path[state];
          path[next][depth[state]] = bit'(tms);
          frontier.push_back(next);
        end
      end
    end
    tms_bits = path[target];
    return depth[target];
  endfunction

  // JTAG codes and register access layout
  localparam logic [3:0] IR_CAPTURE_VALUE = 4'b0101;
  localparam logic [3:0] CODE_IDCODE = 4'b0001;
  localparam logic [3:0] CODE_REGACC = 4'b0010;
  localparam logic [3:0] CODE_STATUS = 4'b0011;
  localparam logic [3:0] CODE_BYPASS = 4'b1111;
  localparam int REGACC_LEN = 45;
  localparam int STATUS_LEN = 8;
  localparam int IDCODE_LEN = 32;

  localparam logic [1:0] RESULT_DONE = 2'd0;
  localparam logic [1:0] RESULT_BUSY = 2'd1;
  localparam logic [1:0] RESULT_REFUSED = 2'd2;
  localparam logic [1:0] RESULT_ABANDONED = 2'd3;

  typedef struct packed {
    logic [1:0]  result;
    logic        write;
    logic [9:0]  addr;
    logic [31:0] data;
  } regacc_t;

  // Register table
  localparam int A_CTRL = 'h000;
  localparam int A_STATUS = 'h004;
  localparam int A_ID = 'h008;
  localparam int A_SHIFT = 'h010;
  localparam int A_MODE = 'h040;
  localparam int A_COMP_MASK = 'h044;
  localparam int A_SIG = 'h300;

  function automatic bit is_sig(lb_cfg_t cfg, int addr);
    return cfg.mfg && addr >= 'h300 && addr < 'h340;
  endfunction

  // Every RW address, CTRL included
  function automatic bit is_rw(lb_cfg_t cfg, int addr);
    if (addr % 4 != 0 || addr < 0 || addr >= 'h1000) return 0;
    if (addr == A_CTRL) return 1;
    if (addr >= 'h010 && addr <= 'h03C) return 1;
    if (cfg.mfg && (addr == A_MODE || addr == A_COMP_MASK)) return 1;
    if (addr >= 'h100 && addr < 'h180) return 1;
    if (addr >= 'h180 && addr < 'h1C0) return ((addr - 'h180) % 16) / 4 < 3;
    if (addr >= 'h200 && addr < 'h240) return 1;
    return 0;
  endfunction

  function automatic bit is_mapped(lb_cfg_t cfg, int addr);
    return is_rw(cfg, addr) || addr == A_STATUS || addr == A_ID || is_sig(cfg, addr);
  endfunction

  // Register word of a program, with IRQ_EN given apart
  function automatic logic [31:0] prog_word(lb_prog_t p, logic irq_enable, int addr);
    logic [31:0] w;
    int k;
    w = '0;
    case (addr)
      'h000: begin
        w[1] = p.period_enable;
        w[2] = irq_enable;
      end
      'h010: begin
        w[8:0]   = p.shift_len;
        w[20:16] = p.shift_div;
      end
      'h014: begin
        w[7:0]   = p.window;
        w[9:8]   = p.core_pulses;
        w[11:10] = p.half_pulses;
        w[15:12] = p.stagger;
        w[19:16] = p.se_lead;
        w[23:20] = p.se_trail;
        w[27:24] = p.se_settle;
        w[31:28] = p.so_release;
      end
      'h018: begin
        w[15:0]  = p.patterns;
        w[19:16] = p.intervals;
      end
      'h01C: w[3:0] = p.hold_density;
      'h020: w = p.hold_enable;
      'h024: w = {p.run_length[1], p.run_length[0]};
      'h028: w = {p.run_length[3], p.run_length[2]};
      'h02C: begin
        w[7:0]  = p.rereset;
        w[15:8] = p.iso_hold;
      end
      'h030: w[23:0] = p.grant_timeout;
      'h034: w[23:0] = p.retry_delay;
      'h038: w[15:0] = p.timer_prescale;
      'h03C: w = p.timer_period;
      'h040: w[0] = p.compressed;
      'h044: w = p.compactor_mask;
      default: begin
        if (addr >= 'h100 && addr < 'h140) begin
          k = (addr - 'h100) / 8;
          w = (addr % 8 == 4) ? p.seed[k][63:32] : p.seed[k][31:0];
        end else if (addr >= 'h140 && addr < 'h160) begin
          w[15:0] = p.hold_seed[(addr-'h140)/4];
        end else if (addr >= 'h160 && addr < 'h180) begin
          w = p.x_mask[(addr-'h160)/4];
        end else if (addr >= 'h180 && addr < 'h1C0) begin
          if (((addr - 'h180) % 16) / 4 < 3)
            w = p.weight_plane[(addr-'h180)/16][((addr-'h180)%16)/4];
        end else if (addr >= 'h200 && addr < 'h240) begin
          k = (addr - 'h200) / 8;
          w = (addr % 8 == 4) ? p.golden[k][63:32] : p.golden[k][31:0];
        end
      end
    endcase
    return w;
  endfunction

  function automatic logic [31:0] reset_word(lb_cfg_t cfg, int addr);
    return prog_word(cfg.post, 1'b0, addr);
  endfunction

  // Bits that hold state; START reads as zero
  function automatic logic [31:0] rw_mask(int addr);
    lb_prog_t ones;
    ones = '1;
    return prog_word(ones, 1'b1, addr);
  endfunction

  function automatic logic [31:0] status_word(lb_status_t st);
    logic [31:0] w;
    w        = '0;
    w[0]     = st.busy;
    w[1]     = st.done;
    w[2]     = st.pass;
    w[3]     = st.fail;
    w[4]     = st.aborted;
    w[5]     = st.timeout;
    w[6]     = st.lock;
    w[7]     = st.missed_tick;
    w[8]     = st.post_pending;
    w[10:9]  = st.source;
    w[15:12] = st.err;
    w[23:16] = st.fail_map;
    return w;
  endfunction

  function automatic logic [31:0] id_word(lb_cfg_t cfg);
    return {16'h4C42, 8'h01, 7'b0, cfg.mfg};
  endfunction

endpackage
