// lb_lockstep_queue in five configurations, from the smallest queue to the deepest
module lb_tb_queue;
  import lb_lockstep_pkg::*;

  // Requests and side-band words that are not a whole number of bytes
  typedef struct packed {
    logic        valid;
    logic [11:0] data;
  } short_req_t;

  typedef struct packed {logic [2:0] level;} short_side_t;

  typedef struct packed {
    logic [31:0] data;
    logic        valid;
  } word_req_t;

  typedef struct packed {logic [16:0] level;} word_side_t;

  localparam int unsigned AGENTS = 5;

  logic clk = 1'b0;
  logic [AGENTS-1:0] done;
  int errors[AGENTS];

  always #5 clk = !clk;

  // The reference integration at the default configuration
  lb_tb_queue_agent #(
      .req_t          (lb_lockstep_bus_req_t),
      .side_t         (lb_lockstep_side_t),
      .DEPTH          (8),
      .MAX_OUTSTANDING(16),
      .DELAY          (2),
      .SEED           (21)
  ) u_default (
      .clk   (clk),
      .start (1'b1),
      .done  (done[0]),
      .errors(errors[0])
  );

  // The smallest queue, N + 4 at N = 1, with credits for a latency of 1
  lb_tb_queue_agent #(
      .req_t          (short_req_t),
      .side_t         (short_side_t),
      .DEPTH          (5),
      .MAX_OUTSTANDING(7),
      .DELAY          (1),
      .SEED           (22)
  ) u_smallest (
      .clk   (clk),
      .start (done[0]),
      .done  (done[1]),
      .errors(errors[1])
  );

  // A depth that is not a power of two, at N = 4
  lb_tb_queue_agent #(
      .req_t          (word_req_t),
      .side_t         (word_side_t),
      .DEPTH          (12),
      .MAX_OUTSTANDING(40),
      .DELAY          (4),
      .SEED           (23)
  ) u_deep (
      .clk   (clk),
      .start (done[1]),
      .done  (done[2]),
      .errors(errors[2])
  );

  // The open count binds long before the queue fills
  lb_tb_queue_agent #(
      .req_t          (lb_lockstep_bus_req_t),
      .side_t         (lb_lockstep_side_t),
      .DEPTH          (16),
      .MAX_OUTSTANDING(3),
      .DELAY          (3),
      .SEED           (24)
  ) u_tight (
      .clk   (clk),
      .start (done[2]),
      .done  (done[3]),
      .errors(errors[3])
  );

  // The largest count limits
  lb_tb_queue_agent #(
      .req_t          (short_req_t),
      .side_t         (word_side_t),
      .DEPTH          (7),
      .MAX_OUTSTANDING(255),
      .DELAY          (3),
      .SEED           (25)
  ) u_wide (
      .clk   (clk),
      .start (done[3]),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    fork
      wait (&done);
      begin
        #50000000;
        $display("ERROR: time-out");
        $display("FAIL");
        $finish;
      end
    join_any
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", total);
      $display("FAIL");
    end
    $finish;
  end

endmodule
