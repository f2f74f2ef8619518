// PMU model: late grant, random release and aborts on request
module lb_tb_pmu (
    input  logic            clk,
    input  longint unsigned edge_count,
    input  logic            pmu_req,
    output logic            pmu_gnt,
    output logic            pmu_abort
);
  timeunit 1ns; timeprecision 10ps;

  // Knobs, in clk cycles
  int unsigned     grant_min = 1;
  int unsigned     grant_max = 40;
  int unsigned     release_min = 0;
  int unsigned     release_max = 12;
  int unsigned     abort_hold_min = 3;
  int unsigned     abort_hold_max = 10;
  bit              grant_enable = 1'b1;

  // A test that sets manual drives both pins itself with drive_grant and drive_abort
  bit              manual = 1'b0;

  // An abort asked for by a test, counted from the first edge that sees the grant
  bit              abort_request;
  longint unsigned abort_after;

  // Records: the first clk edge at which each pin is seen high
  longint unsigned grant_edge;
  longint unsigned abort_edge;
  int unsigned     grants;
  int unsigned     aborts;

  initial begin
    pmu_gnt = 1'b0;
    pmu_abort = 1'b0;
    abort_request = 1'b0;
    grants = 0;
    aborts = 0;
  end

  // Pins change between 10% and 40% of a period after a rising edge, well clear of both
  // edges, so the first edge that sees a change is the next rising edge.
  task automatic settle();
    #(0.2ns + 0.1ns * real'($urandom_range(0, 6)));
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic raise_abort();
    settle();
    pmu_abort  = 1'b1;
    abort_edge = edge_count + 1;
    aborts++;
  endtask

  task automatic drive_grant(logic level);
    pmu_gnt = level;
    if (level) begin
      grant_edge = edge_count + 1;
      grants++;
    end
  endtask

  task automatic drive_abort(logic level);
    pmu_abort = level;
    if (level) begin
      abort_edge = edge_count + 1;
      aborts++;
    end
  endtask

  // Request, grant and release
  initial begin
    forever begin
      @(posedge clk iff pmu_req && !manual);
      fork
        begin
          if (grant_enable && !manual) begin
            wait_cycles($urandom_range(grant_min, grant_max));
            settle();
            pmu_gnt = 1'b1;
            grant_edge = edge_count + 1;
            grants++;
          end
          if (abort_request) begin
            wait_cycles(abort_after);
            abort_request = 1'b0;
            raise_abort();
          end
        end
        @(posedge clk iff !pmu_req);
      join_any
      disable fork;
      if (pmu_req) @(posedge clk iff !pmu_req);
      if (pmu_abort) wait_cycles($urandom_range(abort_hold_min, abort_hold_max));
      wait_cycles($urandom_range(release_min, release_max));
      settle();
      if (!manual) begin
        pmu_gnt   = 1'b0;
        pmu_abort = 1'b0;
      end
    end
  end

endmodule
