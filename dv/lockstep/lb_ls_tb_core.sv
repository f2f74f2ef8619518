// Behavioural controller core of the lockstep testbench. It issues a request a cycle, or
// fewer with gaps, each computed from the read data it has taken so far, and an interrupt
// makes it write its side-band level out and change it. A fault hook flips state bits at
// the end of a cycle and output bits within a cycle.
module lb_ls_tb_core
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  lb_ls_program_t       program_in,
    input  lb_lockstep_bus_rsp_t rsp,
    output lb_lockstep_bus_req_t req,
    output lb_lockstep_side_t    side,
    input  lb_ls_core_state_t    state_flip,
    input  word_t                output_flip
);

  lb_ls_core_state_t state_q;
  lb_ls_core_state_t state_d;

  function automatic lb_ls_core_state_t reset_state(lb_ls_program_t prog);
    lb_ls_core_state_t state;
    state.acc = 32'h1357_9BDF ^ prog.seed;
    state.seq = prog.seed | 32'd1;
    state.idle = '0;
    state.mode = 1'b0;
    state.started = 1'b0;
    state.level = prog.sleep_level;
    state.req.valid = prog.boot_fetch && !prog.halt;
    state.req.write = 1'b0;
    state.req.addr = prog.boot_addr;
    state.req.wdata = '0;
    state.req.be = 4'hF;
    return state;
  endfunction

  function automatic logic [31:0] xorshift(logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  always_comb begin
    logic accepted;
    logic [31:0] seq;
    state_d = state_q;
    accepted = state_q.req.valid && rsp.ready;
    seq = state_q.seq;
    if (!state_q.started) begin
      state_d.started = 1'b1;
      state_d.level   = program_in.run_level;
    end

    // Read data and interrupts
    if (rsp.rvalid) begin
      state_d.acc = {state_q.acc[26:0], state_q.acc[31:27]} ^ rsp.rdata ^ {31'd0, rsp.error};
      state_d.level[7:4] = state_d.acc[31:28];
    end
    if (rsp.irq != '0) begin
      state_d.mode  = 1'b1;
      state_d.level = state_d.level ^ rsp.irq;
      state_d.idle  = 3'(rsp.irq[2:0] ^ state_q.acc[2:0]);
    end

    // Next request, once the current one is taken
    if (!state_q.req.valid || accepted) begin
      seq = xorshift(state_q.seq);
      state_d.seq = seq;
      state_d.req.valid = 1'b0;
      if (program_in.halt) begin
        state_d.req.addr = state_q.req.addr ^ {24'd0, state_q.level};
      end else if (state_q.idle != '0 && rsp.irq == '0) begin
        state_d.idle = state_q.idle - 3'd1;
        state_d.req.wdata = state_q.req.wdata ^ seq;
      end else if (state_q.mode) begin
        state_d.mode = rsp.irq != '0;
        state_d.req.valid = 1'b1;
        state_d.req.write = 1'b1;
        state_d.req.addr = program_in.irq_addr;
        state_d.req.wdata = {state_q.acc[23:0], state_q.level};
        state_d.req.be = 4'hF;
      end else begin
        state_d.req.valid = 1'b1;
        state_d.req.write = seq[7:0] < program_in.write_thr;
        state_d.req.addr = program_in.base | {24'd0, seq[13:8] ^ state_q.acc[5:0], 2'b00};
        state_d.req.wdata = state_q.acc ^ seq;
        state_d.req.be = state_d.req.write ? (seq[17:14] | 4'b0001) : 4'hF;
        if (seq[23:20] < program_in.gap_thr && rsp.irq == '0) state_d.idle = seq[26:24];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= reset_state(program_in);
    else state_q <= state_d ^ state_flip;
  end

  assign req  = state_q.req ^ output_flip[REQ_W-1:0];
  assign side = state_q.level ^ output_flip[WORD_W-1:REQ_W];

  // The core keeps a request stable until it is taken
  property p_request_held;
    @(posedge clk) disable iff (!rst_n)
    state_q.req.valid && !rsp.ready && state_flip == '0 |=> state_q.req.valid && $stable(
        state_q.req
    );
  endproperty
  a_request_held :
  assert property (p_request_held);

endmodule
