// Register map model of lb_acc, shared by the APB and JTAG unit benches
package lb_reg_model_pkg;
  import lb_pkg::*;

  // Register table
  localparam int A_CTRL = 'h000;
  localparam int A_STATUS = 'h004;
  localparam int A_ID = 'h008;
  localparam int A_SHIFT = 'h010;
  localparam int A_MODE = 'h040;
  localparam int A_COMP_MASK = 'h044;
  localparam int A_SIG = 'h300;

  function automatic bit is_sig(lb_cfg_t cfg, int addr);
    return cfg.mfg && addr >= A_SIG && addr < 'h340 && addr % 4 == 0;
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
    int s;
    int b;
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
          k = (addr - 'h140) / 4;
          w[15:0] = p.hold_seed[k];
        end else if (addr >= 'h160 && addr < 'h180) begin
          k = (addr - 'h160) / 4;
          w = p.x_mask[k];
        end else if (addr >= 'h180 && addr < 'h1C0) begin
          s = (addr - 'h180) / 16;
          b = ((addr - 'h180) % 16) / 4;
          if (b < 3) w = p.weight_plane[s][b];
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

  // Half of an interval signature at its read address
  function automatic logic [31:0] sig_word(logic [63:0] sig, int addr);
    return (addr % 8 == 4) ? sig[63:32] : sig[31:0];
  endfunction

endpackage
