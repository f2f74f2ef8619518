// Shared types, codes and the configuration struct
package lb_pkg;

  // Sizes
  localparam int unsigned NUM_CHAINS = 32;
  localparam int unsigned MAX_CHAIN_LEN = 256;
  localparam int unsigned LEN_W = 9;
  localparam int unsigned NUM_INTERVALS = 8;
  localparam int unsigned INTERVAL_W = 3;
  localparam int unsigned NUM_WSETS = 4;
  localparam int unsigned WSET_W = 2;
  localparam int unsigned WCODE_W = 3;
  localparam int unsigned PRPG_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned HOLD_W = 16;
  localparam int unsigned DENSITY_W = 4;
  localparam int unsigned DIV_W = 5;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned DEAD_W = 4;
  localparam int unsigned PULSE_W = 2;
  localparam int unsigned PATTERN_W = 16;
  localparam int unsigned RUN_LEN_W = 16;
  localparam int unsigned EXIT_W = 8;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned PRESCALE_W = 16;
  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned STIM_MAX_W = 32;
  localparam int unsigned NUM_CHANNELS = 4;

  // Fixed timing
  localparam int unsigned T_ENTRY = 24;
  localparam int unsigned CHECK_CYCLES = 16;
  localparam int unsigned ABORT_BOUND = 4;
  localparam int unsigned MIN_STAGGER = 4;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [2:0]              pprot;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } apb_rsp_t;

  // CUT scan interface
  typedef struct packed {
    logic                  test_mode;
    logic                  se;
    logic                  clk_en_core;
    logic                  clk_en_half;
    logic                  rst_n;
    logic                  so_gate;
    logic [NUM_CHAINS-1:0] si;
  } cut_req_t;

  typedef struct packed {
    logic                  half_phase;
    logic [NUM_CHAINS-1:0] so;
  } cut_rsp_t;

  // Weight codes, one per chain and set
  typedef enum logic [WCODE_W-1:0] {
    WEIGHT_1_8 = 3'd0,
    WEIGHT_1_4 = 3'd1,
    WEIGHT_1_2 = 3'd2,
    WEIGHT_3_4 = 3'd3,
    WEIGHT_7_8 = 3'd4
  } lb_weight_e;

  typedef logic [NUM_CHAINS-1:0][WCODE_W-1:0] lb_wset_t;

  // Configuration check results, lowest code wins
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_SHIFT_DIV   = 4'd1,
    ERR_SHIFT_LEN   = 4'd2,
    ERR_SHORT_SHIFT = 4'd3,
    ERR_COUNT       = 4'd4,
    ERR_SCHEDULE    = 4'd5,
    ERR_FIELD       = 4'd6,
    ERR_WINDOW      = 4'd7,
    ERR_ODD_WINDOW  = 4'd8,
    ERR_ZERO_SEED   = 4'd9,
    ERR_UNMASKED_X  = 4'd10,
    ERR_MODE        = 4'd11
  } lb_err_e;

  // Start sources, in priority order
  typedef enum logic [1:0] {
    SRC_POST  = 2'd0,
    SRC_JTAG  = 2'd1,
    SRC_APB   = 2'd2,
    SRC_TIMER = 2'd3
  } lb_src_e;

  // Run program: every field is a register, and its reset value is the POST program
  typedef struct packed {
    logic [LEN_W-1:0]                                  shift_len;
    logic [DIV_W-1:0]                                  shift_div;
    logic [WINDOW_W-1:0]                               window;
    logic [PULSE_W-1:0]                                core_pulses;
    logic [PULSE_W-1:0]                                half_pulses;
    logic [DEAD_W-1:0]                                 stagger;
    logic [DEAD_W-1:0]                                 se_lead;
    logic [DEAD_W-1:0]                                 se_trail;
    logic [DEAD_W-1:0]                                 se_settle;
    logic [DEAD_W-1:0]                                 so_release;
    logic [PATTERN_W-1:0]                              patterns;
    logic [3:0]                                        intervals;
    logic [DENSITY_W-1:0]                              hold_density;
    logic [NUM_CHAINS-1:0]                             hold_enable;
    logic [NUM_WSETS-1:0][RUN_LEN_W-1:0]               run_length;
    logic [EXIT_W-1:0]                                 rereset;
    logic [EXIT_W-1:0]                                 iso_hold;
    logic [TIMEOUT_W-1:0]                              grant_timeout;
    logic [TIMEOUT_W-1:0]                              retry_delay;
    logic [PRESCALE_W-1:0]                             timer_prescale;
    logic [PERIOD_W-1:0]                               timer_period;
    logic                                              period_enable;
    logic                                              compressed;
    logic [NUM_INTERVALS-1:0][PRPG_W-1:0]              seed;
    logic [NUM_INTERVALS-1:0][HOLD_W-1:0]              hold_seed;
    logic [NUM_INTERVALS-1:0][NUM_CHAINS-1:0]          x_mask;
    logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane;
    logic [NUM_INTERVALS-1:0][MISR_W-1:0]              golden;
    logic [NUM_CHAINS-1:0]                             compactor_mask;
  } lb_prog_t;

  // One configuration struct for both builds
  typedef struct packed {
    logic                             mfg;
    logic                             post_enable;
    logic [NUM_CHAINS-1:0][LEN_W-1:0] chain_length;
    logic [NUM_CHAINS-1:0]            x_source_chains;
    logic [7:0]                       stim_width;
    logic [STIM_MAX_W-1:0]            stim_safe;
    logic [31:0]                      idcode;
    lb_prog_t                         post;
  } lb_cfg_t;

  // Per-pattern descriptor, presented by lb_seq and taken at the prep strobe
  typedef struct packed {
    logic                  final_load;
    logic                  reseed;
    logic [INTERVAL_W-1:0] interval;
    logic [WSET_W-1:0]     wset;
    logic                  unload_valid;
    logic                  unload_first;
    logic                  unload_last;
    logic [INTERVAL_W-1:0] unload_interval;
  } lb_pat_t;

  // Run status as seen in the STATUS register
  typedef struct packed {
    logic [NUM_INTERVALS-1:0] fail_map;
    lb_err_e                  err;
    lb_src_e                  source;
    logic                     post_pending;
    logic                     missed_tick;
    logic                     lock;
    logic                     timeout;
    logic                     aborted;
    logic                     fail;
    logic                     pass;
    logic                     done;
    logic                     busy;
  } lb_status_t;

  // End of a power window, reported by lb_pwr
  typedef enum logic [1:0] {
    END_NORMAL  = 2'd0,
    END_ABORT   = 2'd1,
    END_TIMEOUT = 2'd2
  } lb_end_e;

  // Default POST program (uniform weights, nothing masked, golden left at zero).
  // The patterns are positional because Icarus does not take named ones.
  localparam lb_prog_t LB_PROG_DEFAULT = '{
      9'd256,  // shift_len
      5'd4,  // shift_div
      8'd24,  // window
      2'd1,  // core_pulses
      2'd1,  // half_pulses
      4'd4,  // stagger
      4'd4,  // se_lead
      4'd4,  // se_trail
      4'd4,  // se_settle
      4'd2,  // so_release
      16'd512,  // patterns
      4'd8,  // intervals
      4'd0,  // hold_density
      '1,  // hold_enable
      {16'd0, 16'd0, 16'd0, 16'd1},  // run_length
      8'd16,  // rereset
      8'd16,  // iso_hold
      24'd65536,  // grant_timeout
      24'd65536,  // retry_delay
      16'd1023,  // timer_prescale
      32'd1000,  // timer_period
      1'b0,  // period_enable
      1'b0,  // compressed
      {  // seed
        64'h8F1D_53C2_A6B4_7E09,
        64'h2C47_E19A_5B03_D8F6,
        64'hD36A_0F85_1CB7_294E,
        64'h6B90_C4E2_7A1F_35D8,
        64'hA5F0_3D69_E812_C74B,
        64'h1E84_B7A3_5C6D_F092,
        64'h73C9_2E0B_94F1_6AD5,
        64'h5A3C_96E1_0F7B_D248
      },
      {
        16'h9E37, 16'h4C1B, 16'hB5A2, 16'h2D6F, 16'hE0C9, 16'h71F4, 16'h3A8D, 16'hC65B
      },  // hold_seed
      '0,  // x_mask
      {4{32'h0, 32'hFFFF_FFFF, 32'h0}},  // weight_plane
      '0,  // golden
      '0  // compactor_mask
  };

  localparam lb_cfg_t LB_CFG_DEFAULT = '{
      1'b0,  // mfg
      1'b1,  // post_enable
      {NUM_CHAINS{9'd256}},  // chain_length
      '0,  // x_source_chains
      8'd16,  // stim_width
      '0,  // stim_safe
      32'h1B15_7A01,  // idcode
      LB_PROG_DEFAULT  // post
  };

endpackage
