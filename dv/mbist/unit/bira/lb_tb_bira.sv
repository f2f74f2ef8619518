// lb_mbist_bira on every pair of spare counts from 0 to 4
module lb_tb_bira;
  import lb_mbist_pkg::*;

  localparam int unsigned ANALYSES = 250;

  typedef struct packed {
    logic [4:0] addr_bits;
    logic [2:0] col_bits;
    logic [6:0] data_bits;
    logic [2:0] spare_rows;
    logic [2:0] spare_ios;
  } geometry_t;

  function automatic lb_mbist_cfg_t make_cfg(input geometry_t geometry[8], input int unsigned count);
    lb_mbist_cfg_t cfg;
    cfg          = '0;
    cfg.num_mems = 4'(count);
    for (int m = 0; m < int'(count); m++) begin
      cfg.mem[m].addr_bits  = geometry[m].addr_bits;
      cfg.mem[m].col_bits   = geometry[m].col_bits;
      cfg.mem[m].data_bits  = geometry[m].data_bits;
      cfg.mem[m].spare_rows = geometry[m].spare_rows;
      cfg.mem[m].spare_ios  = geometry[m].spare_ios;
    end
    return cfg;
  endfunction

  // Spare counts 0/1 to 0/4 and 1/0 to 1/3
  localparam geometry_t SET_A[8] = '{
      '{5'd5, 3'd0, 7'd8, 3'd0, 3'd1},
      '{5'd6, 3'd1, 7'd12, 3'd0, 3'd2},
      '{5'd4, 3'd2, 7'd5, 3'd0, 3'd3},
      '{5'd7, 3'd1, 7'd16, 3'd0, 3'd4},
      '{5'd6, 3'd2, 7'd9, 3'd1, 3'd0},
      '{5'd5, 3'd1, 7'd3, 3'd1, 3'd1},
      '{5'd8, 3'd3, 7'd20, 3'd1, 3'd2},
      '{5'd4, 3'd0, 7'd6, 3'd1, 3'd3}
  };

  // 1/4, 2/1, 2/3, 2/4 and 3/0 to 3/3
  localparam geometry_t SET_B[8] = '{
      '{5'd6, 3'd1, 7'd10, 3'd1, 3'd4},
      '{5'd5, 3'd2, 7'd7, 3'd2, 3'd1},
      '{5'd7, 3'd2, 7'd24, 3'd2, 3'd3},
      '{5'd4, 3'd1, 7'd4, 3'd2, 3'd4},
      '{5'd6, 3'd0, 7'd11, 3'd3, 3'd0},
      '{5'd5, 3'd1, 7'd2, 3'd3, 3'd1},
      '{5'd8, 3'd2, 7'd30, 3'd3, 3'd2},
      '{5'd4, 3'd0, 7'd1, 3'd3, 3'd3}
  };

  // 3/4 and 4/0 to 4/4, the limit of 70 sub-analyzers last
  localparam geometry_t SET_C[8] = '{
      '{5'd6, 3'd1, 7'd14, 3'd3, 3'd4},
      '{5'd5, 3'd0, 7'd9, 3'd4, 3'd0},
      '{5'd7, 3'd2, 7'd6, 3'd4, 3'd1},
      '{5'd6, 3'd1, 7'd18, 3'd4, 3'd2},
      '{5'd4, 3'd1, 7'd3, 3'd4, 3'd3},
      '{5'd8, 3'd2, 7'd32, 3'd4, 3'd4},
      '{5'd0, 3'd0, 7'd0, 3'd0, 3'd0},
      '{5'd0, 3'd0, 7'd0, 3'd0, 3'd0}
  };

  localparam lb_mbist_cfg_t CFG_A = make_cfg(SET_A, 8);
  localparam lb_mbist_cfg_t CFG_B = make_cfg(SET_B, 8);
  localparam lb_mbist_cfg_t CFG_C = make_cfg(SET_C, 6);

  logic clk = 1'b0;
  logic [3:0] done;
  int errors[4];

  always #1 clk = !clk;

  // The default set has 2/0, 2/2 and 0/0
  lb_tb_bira_agent #(
      .CFG     (LB_MBIST_CFG_DEFAULT),
      .SEED    (11),
      .ANALYSES(ANALYSES)
  ) u_default (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  lb_tb_bira_agent #(
      .CFG     (CFG_A),
      .SEED    (12),
      .ANALYSES(ANALYSES)
  ) u_set_a (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  lb_tb_bira_agent #(
      .CFG     (CFG_B),
      .SEED    (13),
      .ANALYSES(ANALYSES)
  ) u_set_b (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  lb_tb_bira_agent #(
      .CFG     (CFG_C),
      .SEED    (14),
      .ANALYSES(ANALYSES)
  ) u_set_c (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    fork
      wait (&done);
      begin
        #4000000;
        $display("ERROR: time-out");
        $display("FAIL");
        $finish;
      end
    join_any
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", total);
      $display("FAIL");
    end
    $finish;
  end

endmodule
