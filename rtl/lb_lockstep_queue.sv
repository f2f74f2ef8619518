// Containment queue of the lockstep comparator. Requests that compared clean
// are pushed with byte parity and their write pointer, and leave in order
// through the release register, which a push loads directly when the FIFO is
// empty. Every read checks the parity and the stored pointer, and an error
// drops the entry and everything behind it. The credit ready, the open and
// awaited counts and the stale marks of requests older than a core reset are
// kept here too.
module lb_lockstep_queue
  import lb_lockstep_pkg::*;
#(
    parameter type req_t = lb_lockstep_bus_req_t,
    parameter type side_t = lb_lockstep_side_t,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned MAX_OUTSTANDING = 16
) (
    input logic clk,
    input logic rst_n,

    // Credit ready to the main core
    input  logic allow,
    input  logic held,
    input  logic main_valid,
    output logic ready,

    // Compared request and side-band words
    input logic  push_valid,
    input logic  push_ok,
    input req_t  push_req,
    input side_t push_side,

    // Towards the system
    output req_t  sys_req,
    output side_t sys_side,
    input  logic  sys_ready,

    // Response register
    input  logic rsp_valid,
    output logic rsp_deliver,

    output logic queue_error,
    output logic protocol_error
);

  localparam int unsigned REQ_W = $bits(req_t);
  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned REQ_BYTES = (REQ_W + 7) / 8;
  localparam int unsigned SIDE_BYTES = (SIDE_W + 7) / 8;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned QUEUED_W = $clog2(DEPTH + 1);
  localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned OUTSTANDING_LIMIT = 2 ** $bits(
      LB_LOCKSTEP_CFG_DEFAULT.max_outstanding
  ) - 1;

  // Limits
  if (DEPTH < 2 || DEPTH > MAX_QUEUE_DEPTH) begin : g_bad_depth
    $error("lb_lockstep_queue: DEPTH is %0d, the limit is 2 to %0d", DEPTH, MAX_QUEUE_DEPTH);
  end
  if (MAX_OUTSTANDING < 1 || MAX_OUTSTANDING > OUTSTANDING_LIMIT) begin : g_bad_outstanding
    $error(
        "lb_lockstep_queue: MAX_OUTSTANDING is %0d, the limit is 1 to %0d",
        MAX_OUTSTANDING,
        OUTSTANDING_LIMIT
    );
  end

  typedef logic [REQ_BYTES-1:0] req_parity_t;
  typedef logic [SIDE_BYTES-1:0] side_parity_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [QUEUED_W-1:0] queued_t;
  typedef logic [OPEN_W-1:0] open_t;

  typedef struct packed {
    logic   wrap;
    index_t index;
  } pointer_t;

  typedef struct packed {
    req_t        req;
    req_parity_t req_parity;
    pointer_t    pointer;
    logic        pointer_parity;
  } entry_t;

  // A slot never written since reset reads with bad parity
  localparam entry_t EMPTY_ENTRY = '{
      req: '0,
      req_parity: '1,
      pointer: '0,
      pointer_parity: 1'b1
  };

  function automatic req_parity_t req_parity(input req_t value);
    logic        [REQ_BYTES*8-1:0] padded;
    req_parity_t                   parity;
    padded            = '0;
    padded[REQ_W-1:0] = value;
    for (int b = 0; b < int'(REQ_BYTES); b++) parity[b] = ^padded[8*b+:8];
    return parity;
  endfunction

  function automatic side_parity_t side_parity(input side_t value);
    logic         [SIDE_BYTES*8-1:0] padded;
    side_parity_t                    parity;
    padded             = '0;
    padded[SIDE_W-1:0] = value;
    for (int b = 0; b < int'(SIDE_BYTES); b++) parity[b] = ^padded[8*b+:8];
    return parity;
  endfunction

  function automatic pointer_t next_pointer(input pointer_t pointer);
    pointer_t next;
    if (pointer.index == index_t'(DEPTH - 1)) begin
      next.wrap  = !pointer.wrap;
      next.index = '0;
    end else begin
      next.wrap  = pointer.wrap;
      next.index = pointer.index + index_t'(1);
    end
    return next;
  endfunction

  // State
  pointer_t                 write_pointer_q;
  pointer_t                 read_pointer_q;
  index_t                   write_addr;
  index_t                   read_addr;
  entry_t                   entry_q          [DEPTH];
  logic         [DEPTH-1:0] entry_stale_q;
  req_t                     release_q;
  req_parity_t              release_parity_q;
  logic                     release_stale_q;
  side_t                    side_q;
  side_parity_t             side_parity_q;
  logic                     ready_q;
  queued_t                  pending_q;
  queued_t                  pending_stale_q;
  queued_t                  queued_q;
  open_t                    open_q;
  open_t                    awaited_q;
  open_t                    awaited_stale_q;

  assign write_addr = write_pointer_q.index;
  assign read_addr  = read_pointer_q.index;

  // Release register check and handover
  logic release_bad;
  logic release_valid;
  logic handed;
  logic release_free;

  assign release_bad   = |(req_parity(release_q) ^ release_parity_q);
  assign release_valid = release_q.valid && !release_bad;
  assign handed        = release_valid && sys_ready;
  assign release_free  = !release_q.valid || handed;

  // Head of the FIFO and its read check
  entry_t head;
  logic   head_stale;
  logic   head_bad;
  logic   fifo_empty;
  logic   fifo_full;

  always_comb begin
    head       = EMPTY_ENTRY;
    head_stale = 1'b0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (read_addr == index_t'(i)) begin
        head       = entry_q[i];
        head_stale = entry_stale_q[i];
      end
    end
  end

  assign head_bad = |(req_parity(
      head.req
  ) ^ head.req_parity) || (^head.pointer != head.pointer_parity) || head.pointer != read_pointer_q;
  assign fifo_empty = write_pointer_q == read_pointer_q;
  assign fifo_full = write_pointer_q.index == read_pointer_q.index &&
      write_pointer_q.wrap != read_pointer_q.wrap;

  // Read, push and flush
  logic        read;
  logic        entry_error;
  logic        side_bad;
  logic        flush;
  logic        push;
  logic        fall_through;
  logic        fifo_push;
  logic        fifo_pop;
  logic        dropped;
  logic        push_stale;
  req_parity_t push_parity;
  entry_t      push_entry;

  assign read         = !fifo_empty && release_free && !release_bad;
  assign entry_error  = read && head_bad;
  assign fifo_pop     = read && !head_bad;
  assign flush        = entry_error || release_bad;
  assign side_bad     = |(side_parity(side_q) ^ side_parity_q);
  assign queue_error  = flush || side_bad;

  assign push         = push_valid && push_ok && !flush;
  assign fall_through = push && fifo_empty && release_free;
  assign fifo_push    = push && !fall_through;
  assign dropped      = push_valid && !push;
  assign push_stale   = held || pending_stale_q != '0;
  assign push_parity  = req_parity(push_req);

  always_comb begin
    push_entry.req            = push_req;
    push_entry.req_parity     = push_parity;
    push_entry.pointer        = write_pointer_q;
    push_entry.pointer_parity = ^write_pointer_q;
  end

  // Storage
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[i] <= EMPTY_ENTRY;
      end else if (fifo_push && write_addr == index_t'(i)) begin
        entry_q[i] <= push_entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stale_q[i] <= 1'b0;
      end else if (held) begin
        entry_stale_q[i] <= 1'b1;
      end else if (fifo_push && write_addr == index_t'(i)) begin
        entry_stale_q[i] <= push_stale;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (fifo_push) begin
      write_pointer_q <= next_pointer(write_pointer_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (flush) begin
      read_pointer_q <= write_pointer_q;
    end else if (fifo_pop) begin
      read_pointer_q <= next_pointer(read_pointer_q);
    end
  end

  // Release register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q        <= '0;
      release_parity_q <= '0;
    end else if (release_bad) begin
      release_q        <= '0;
      release_parity_q <= '0;
    end else if (fifo_pop) begin
      release_q        <= head.req;
      release_parity_q <= head.req_parity;
    end else if (fall_through) begin
      release_q        <= push_req;
      release_parity_q <= push_parity;
    end else if (release_free) begin
      release_q        <= '0;
      release_parity_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_stale_q <= 1'b0;
    end else if (held) begin
      release_stale_q <= 1'b1;
    end else if (fifo_pop) begin
      release_stale_q <= head_stale;
    end else if (fall_through) begin
      release_stale_q <= push_stale;
    end
  end

  always_comb begin
    sys_req       = release_q;
    sys_req.valid = release_valid;
  end

  // Side-band register. On a parity error we keep the word and take its
  // parity afresh, so the error is reported once and a second flip is seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q        <= '0;
      side_parity_q <= '0;
    end else if (side_bad) begin
      side_parity_q <= side_parity(side_q);
    end else if (push_ok) begin
      side_q        <= push_side;
      side_parity_q <= side_parity(push_side);
    end
  end

  assign sys_side = side_q;

  // Requests not yet at their compare, oldest stale ones first
  logic    accept;
  queued_t pending_next;

  assign accept       = main_valid && ready_q;
  assign pending_next = pending_q + queued_t'(accept) - queued_t'(push_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_stale_q <= '0;
    end else begin
      pending_q <= pending_next;
      if (held) begin
        pending_stale_q <= pending_next;
      end else if (push_valid && pending_stale_q != '0) begin
        pending_stale_q <= pending_stale_q - queued_t'(1);
      end
    end
  end

  // Responses, oldest stale ones first
  logic  answer;
  logic  answer_stale;
  open_t awaited_next;

  assign answer         = rsp_valid && awaited_q != '0;
  assign answer_stale   = awaited_stale_q != '0 || held;
  assign rsp_deliver    = answer && !answer_stale;
  assign protocol_error = rsp_valid && awaited_q == '0;
  assign awaited_next   = awaited_q + open_t'(handed) - open_t'(answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited_q       <= '0;
      awaited_stale_q <= '0;
    end else begin
      awaited_q <= awaited_next;
      if (held) begin
        awaited_stale_q <= awaited_next;
      end else begin
        awaited_stale_q <= awaited_stale_q + open_t'(handed && release_stale_q) -
            open_t'(answer && awaited_stale_q != '0);
      end
    end
  end

  // Credit counts. A flush empties the FIFO and the release register, so only
  // the requests still before their compare stay in the queue.
  queued_t queued_next;
  open_t   open_next;

  assign queued_next = queued_q + queued_t'(accept) - queued_t'(handed) - queued_t'(dropped);
  assign open_next   = open_q + open_t'(accept) - open_t'(dropped) - open_t'(answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      open_q   <= '0;
    end else if (flush) begin
      queued_q <= pending_next;
      open_q   <= open_t'(pending_next) + awaited_next;
    end else begin
      queued_q <= queued_next;
      open_q   <= open_next;
    end
  end

  // A queue error contains the block from the next cycle, so the flush case
  // never raises ready and stays off this path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= allow && !queue_error && queued_next < queued_t'(DEPTH) &&
          open_next < open_t'(MAX_OUTSTANDING);
    end
  end

  assign ready = ready_q;

`ifndef SYNTHESIS
  queued_t fifo_count;
  queued_t release_count;

  assign fifo_count = write_pointer_q.wrap == read_pointer_q.wrap ?
      queued_t'(write_pointer_q.index) - queued_t'(read_pointer_q.index) :
      queued_t'(DEPTH) - queued_t'(read_pointer_q.index) + queued_t'(write_pointer_q.index);
  assign release_count = queued_t'(release_q.valid);

  property p_fifo_no_overflow;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full;
  endproperty
  a_fifo_no_overflow :
  assert property (p_fifo_no_overflow);

  property p_queued_bound;
    @(posedge clk) disable iff (!rst_n) queued_q <= queued_t'(DEPTH) && pending_q <= queued_q;
  endproperty
  a_queued_bound :
  assert property (p_queued_bound);

  property p_open_bound;
    @(posedge clk) disable iff (!rst_n) open_q <= open_t'(MAX_OUTSTANDING) && awaited_q <= open_q;
  endproperty
  a_open_bound :
  assert property (p_open_bound);

  property p_stale_bound;
    @(posedge clk) disable iff (!rst_n)
        pending_stale_q <= pending_q && awaited_stale_q <= awaited_q;
  endproperty
  a_stale_bound :
  assert property (p_stale_bound);

  property p_ready_credit;
    @(posedge clk) disable iff (!rst_n)
        ready_q |-> queued_q < queued_t'(DEPTH) && open_q < open_t'(MAX_OUTSTANDING) && !held;
  endproperty
  a_ready_credit :
  assert property (p_ready_credit);

  property p_valid_parity;
    @(posedge clk) disable iff (!rst_n) sys_req.valid |-> !release_bad;
  endproperty
  a_valid_parity :
  assert property (p_valid_parity);

  property p_sys_req_stable;
    @(posedge clk) disable iff (!rst_n)
        sys_req.valid && !sys_ready |=> release_bad || (sys_req.valid && sys_req == $past(
        sys_req
    ));
  endproperty
  a_sys_req_stable :
  assert property (p_sys_req_stable);

  property p_push_needs_ok;
    @(posedge clk) disable iff (!rst_n) !push_ok |-> !push && !fifo_push && !fall_through;
  endproperty
  a_push_needs_ok :
  assert property (p_push_needs_ok);

  property p_push_is_request;
    @(posedge clk) disable iff (!rst_n) push |-> push_req.valid;
  endproperty
  a_push_is_request :
  assert property (p_push_is_request);

  property p_compare_was_accepted;
    @(posedge clk) disable iff (!rst_n) push_valid |-> pending_q != '0;
  endproperty
  a_compare_was_accepted :
  assert property (p_compare_was_accepted);

  property p_flush_empties;
    @(posedge clk) disable iff (!rst_n) flush |=> fifo_empty && !release_q.valid;
  endproperty
  a_flush_empties :
  assert property (p_flush_empties);

  property p_deliver_awaited;
    @(posedge clk) disable iff (!rst_n) rsp_deliver |-> rsp_valid && awaited_q != '0 && !held;
  endproperty
  a_deliver_awaited :
  assert property (p_deliver_awaited);

  // The two below fail by design when a test upsets the storage or the
  // release register, so a fault-injection run turns them off with
  // +lb_lockstep_upsets.
  bit upsets;

  initial upsets = $test$plusargs("lb_lockstep_upsets");

  property p_read_pointer_match;
    @(posedge clk) disable iff (!rst_n || upsets) read |-> !head_bad;
  endproperty
  a_read_pointer_match :
  assert property (p_read_pointer_match);

  property p_queued_count;
    @(posedge clk) disable iff (!rst_n || upsets) queued_q == pending_q + fifo_count + release_count;
  endproperty
  a_queued_count :
  assert property (p_queued_count);
`endif

endmodule
