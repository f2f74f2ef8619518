// APB4 registers of the lockstep comparator. The state behind them lives in
// lb_lockstep_ctrl, so this unit decodes the access, shows the status and
// passes STATUS clears and taken INJECT writes on as one-cycle strobes. The
// address is decoded in the cycle before the access, as in the memory BIST.
module lb_lockstep_regs
  import lb_lockstep_pkg::*;
#(
    parameter lb_lockstep_cfg_t CFG = LB_LOCKSTEP_CFG_DEFAULT,
    parameter int unsigned WIDTH = 78,
    parameter type apb_req_t = lb_lockstep_pkg::lb_lockstep_apb_req_t,
    parameter type apb_rsp_t = lb_lockstep_pkg::lb_lockstep_apb_rsp_t,
    localparam int unsigned GROUPS = groups(WIDTH, int'(CFG.group_bits)),
    localparam int unsigned STICKY_W = STATUS_PROTOCOL_ERROR + 1
) (
    input logic clk,
    input logic rst_n,

    // pprot is ignored because every register is open to every access type,
    // and the upper write data bits of STATUS and INJECT are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp,

    // Control
    input  lb_lockstep_status_t                   status,
    input  logic                                  inject_ok,
    output logic                                  inject,
    output logic                [BIT_INDEX_W-1:0] inject_bit,
    output logic                [   STICKY_W-1:0] clear_status
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;

  // CONFIG and SIZE fields
  localparam int unsigned CONFIG_DELAY = 0;
  localparam int unsigned CONFIG_QUEUE_DEPTH = 8;
  localparam int unsigned CONFIG_GROUP_BITS = 16;
  localparam int unsigned CONFIG_MAX_OUTSTANDING = 24;
  localparam int unsigned SIZE_WIDTH = 0;
  localparam int unsigned SIZE_GROUPS = 8;
  localparam int unsigned SIZE_GROUPS_W = 6;

  // Register words, in address order
  localparam int unsigned WORD_STATUS = 0;
  localparam int unsigned WORD_SYNDROME = 1;
  localparam int unsigned WORD_COUNT = 2;
  localparam int unsigned WORD_SELFTEST = 3;
  localparam int unsigned WORD_INJECT = 4;
  localparam int unsigned WORD_CONFIG = 5;
  localparam int unsigned WORD_SIZE = 6;
  localparam int unsigned NUM_WORDS = 7;

  function automatic logic [APB_ADDR_W-1:0] word_address(int unsigned index);
    case (index)
      WORD_STATUS:   return ADDR_STATUS;
      WORD_SYNDROME: return ADDR_SYNDROME;
      WORD_COUNT:    return ADDR_COUNT;
      WORD_SELFTEST: return ADDR_SELFTEST;
      WORD_INJECT:   return ADDR_INJECT;
      WORD_CONFIG:   return ADDR_CONFIG;
      default:       return ADDR_SIZE;
    endcase
  endfunction

  // Request fields
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [ APB_ADDR_W-1:0]                 paddr;
  logic [     STRB_W-1:0]                 pstrb;
  logic [BIT_INDEX_W-1:0]                 write_bit;
  logic [   STICKY_W-1:0]                 write_clear;
  logic                                   transfer;

  // Word select, one cycle ahead
  logic [  NUM_WORDS-1:0]                 select_next;
  logic [  NUM_WORDS-1:0]                 select_q;
  logic                                   mapped_q;

  // Read view
  logic [  NUM_WORDS-1:0][APB_DATA_W-1:0] read_words;
  logic [ APB_DATA_W-1:0]                 read_word;

  // Access rules
  logic                                   inject_refused;
  logic                                   access_error;
  logic                                   write_accept;

  assign psel        = apb_req.psel;
  assign penable     = apb_req.penable;
  assign pwrite      = apb_req.pwrite;
  assign paddr       = apb_req.paddr;
  assign pstrb       = apb_req.pstrb;
  assign write_bit   = apb_req.pwdata[BIT_INDEX_W-1:0];
  assign write_clear = apb_req.pwdata[STICKY_W-1:0];

  // PREADY is held low in reset so that no transfer completes then
  assign transfer    = psel && penable && rst_n;

  // Address decode
  for (genvar index = 0; index < NUM_WORDS; index++) begin : g_select
    localparam logic [APB_ADDR_W-1:0] WORD_ADDR = word_address(index);
    assign select_next[index] = paddr == WORD_ADDR;
  end

  // APB holds paddr from the setup phase through the access phase, so the
  // select of the access is the one registered in the cycle before. These
  // flops have no reset because a setup phase may fall in the last cycle of
  // reset, and its access is served in the first cycle after the release.
  always_ff @(posedge clk) begin
    select_q <= select_next;
    mapped_q <= |select_next;
  end

  // Read view
  always_comb begin
    read_words = '0;

    read_words[WORD_STATUS][STATUS_MISMATCH] = status.mismatch;
    read_words[WORD_STATUS][STATUS_QUEUE_ERROR] = status.queue_error;
    read_words[WORD_STATUS][STATUS_SELFTEST_FAIL] = status.selftest_fail;
    read_words[WORD_STATUS][STATUS_PROTOCOL_ERROR] = status.protocol_error;
    read_words[WORD_STATUS][STATUS_CONTAINED] = status.contained;
    read_words[WORD_STATUS][STATUS_RUNNING] = status.running;
    read_words[WORD_STATUS][STATUS_SELFTEST_BUSY] = status.selftest_busy;
    read_words[WORD_STATUS][STATUS_ERR] = status.err;

    read_words[WORD_SYNDROME][GROUPS-1:0] = status.syndrome[GROUPS-1:0];
    read_words[WORD_COUNT][COUNT_W-1:0] = status.count;

    read_words[WORD_SELFTEST][SELFTEST_DONE] = status.selftest_done;
    read_words[WORD_SELFTEST][SELFTEST_PASS] = status.selftest_pass;
    read_words[WORD_SELFTEST][SELFTEST_FAIL_BIT_LSB+:BIT_INDEX_W] = status.fail_bit;

    read_words[WORD_CONFIG][CONFIG_DELAY+:$bits(CFG.delay)] = CFG.delay;
    read_words[WORD_CONFIG][CONFIG_QUEUE_DEPTH+:$bits(CFG.queue_depth)] = CFG.queue_depth;
    read_words[WORD_CONFIG][CONFIG_GROUP_BITS+:$bits(CFG.group_bits)] = CFG.group_bits;
    read_words[WORD_CONFIG][CONFIG_MAX_OUTSTANDING+:$bits(CFG.max_outstanding)] =
        CFG.max_outstanding;

    read_words[WORD_SIZE][SIZE_WIDTH+:BIT_INDEX_W] = BIT_INDEX_W'(WIDTH);
    read_words[WORD_SIZE][SIZE_GROUPS+:SIZE_GROUPS_W] = SIZE_GROUPS_W'(GROUPS);
  end

  always_comb begin
    read_word = '0;
    for (int unsigned index = 0; index < NUM_WORDS; index++) begin
      read_word = read_word | (read_words[index] & {APB_DATA_W{select_q[index]}});
    end
  end

  // Access rules
  assign inject_refused = select_q[WORD_INJECT] && !(inject_ok && write_bit < BIT_INDEX_W'(WIDTH));
  assign access_error = !mapped_q || (pwrite && (pstrb != '1 || inject_refused));
  assign write_accept = transfer && pwrite && !access_error;

  // Strobes to lb_lockstep_ctrl
  assign inject = write_accept && select_q[WORD_INJECT];
  assign inject_bit = write_bit;
  assign clear_status = (write_accept && select_q[WORD_STATUS]) ? write_clear : '0;

  // Response
  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = rst_n;
    apb_rsp.pslverr = transfer && access_error;
    apb_rsp.prdata  = (transfer && !pwrite) ? read_word : '0;
  end

  // Elaboration checks
  if (WIDTH > MAX_WIDTH) begin : g_bad_width
    $error("lb_lockstep_regs: WIDTH is %0d, the limit is %0d", WIDTH, MAX_WIDTH);
  end
  if (GROUPS > MAX_GROUPS) begin : g_bad_groups
    $error("lb_lockstep_regs: %0d groups, the limit is %0d", GROUPS, MAX_GROUPS);
  end

`ifndef SYNTHESIS
  property p_ready_out_of_reset;
    @(posedge clk) apb_rsp.pready == rst_n;
  endproperty
  a_ready_out_of_reset :
  assert property (p_ready_out_of_reset);

  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_enable_needs_select :
  assert property (p_enable_needs_select);

  // The registered select relies on this
  property p_access_address_held;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
        psel
    ) && $stable(
        paddr
    );
  endproperty
  a_access_address_held :
  assert property (p_access_address_held);

  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access);

  property p_strobes_in_write;
    @(posedge clk) disable iff (!rst_n) inject || clear_status != '0 |-> transfer && pwrite;
  endproperty
  a_strobes_in_write :
  assert property (p_strobes_in_write);

  property p_inject_allowed;
    @(posedge clk) disable iff (!rst_n) inject |-> inject_ok && inject_bit < BIT_INDEX_W'(WIDTH);
  endproperty
  a_inject_allowed :
  assert property (p_inject_allowed);

  property p_inject_refused;
    @(posedge clk) disable iff (!rst_n)
        transfer && pwrite && select_q[WORD_INJECT] && !inject_ok |-> apb_rsp.pslverr;
  endproperty
  a_inject_refused :
  assert property (p_inject_refused);

  property p_error_no_strobe;
    @(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> !inject && clear_status == '0;
  endproperty
  a_error_no_strobe :
  assert property (p_error_no_strobe);

  property p_read_data_in_read;
    @(posedge clk) disable iff (!rst_n) !(transfer && !pwrite) |-> apb_rsp.prdata == '0;
  endproperty
  a_read_data_in_read :
  assert property (p_read_data_in_read);
`endif

endmodule
