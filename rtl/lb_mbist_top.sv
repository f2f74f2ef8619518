// Reference integration of the memory BIST, one controller and one collar per memory
module lb_mbist_top
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    localparam int unsigned NUM_MEMS = int'(CFG.num_mems),
    localparam int unsigned WIDTH = width(CFG)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_MEMS-1:0] fn_rst_n,

    input  lb_mbist_apb_req_t apb_req,
    output lb_mbist_apb_rsp_t apb_rsp,

    input  logic start,
    output logic busy,
    output logic irq,

    input  lb_mbist_fn_req_t [NUM_MEMS-1:0] fn_req,
    output lb_mbist_fn_rsp_t [NUM_MEMS-1:0] fn_rsp
);

  // Test bus
  typedef struct packed {
    logic [NUM_MEMS-1:0] own;
    logic [NUM_MEMS-1:0] free;
    logic [NUM_MEMS-1:0] op_valid;
    logic                op_write;
    logic                op_spare;
    logic                op_apply;
    logic [ADDR_W-1:0]   op_addr;
    logic [WIDTH-1:0]    op_wdata;
    logic [NUM_MEMS-1:0] rec_write;
    lb_mbist_rec_t       rec;
  } bus_req_t;

  typedef struct packed {
    logic [WIDTH-1:0] rdata;
    lb_mbist_rec_t    rec;
  } bus_rsp_t;

  bus_req_t bus_req;
  bus_rsp_t bus_rsp [NUM_MEMS];

  lb_mbist #(
      .CFG      (CFG),
      .bus_req_t(bus_req_t),
      .bus_rsp_t(bus_rsp_t)
  ) u_mbist (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .start  (start),
      .busy   (busy),
      .irq    (irq),
      .bus_req(bus_req),
      .bus_rsp(bus_rsp)
  );

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_collar
    lb_mbist_collar #(
        .CFG      (CFG),
        .INDEX    (m),
        .bus_req_t(bus_req_t),
        .bus_rsp_t(bus_rsp_t)
    ) u_collar (
        .clk    (clk),
        .rst_n  (fn_rst_n[m]),
        .fn_req (fn_req[m]),
        .fn_rsp (fn_rsp[m]),
        .bus_req(bus_req),
        .bus_rsp(bus_rsp[m])
    );
  end

  // Configuration limits
  localparam int unsigned MAX_COL_BITS = 4;

  if (NUM_MEMS < 1 || NUM_MEMS > MAX_MEMS) begin : g_bad_num_mems
    $error("lb_mbist_top: num_mems is %0d, the limit is 1 to %0d", NUM_MEMS, MAX_MEMS);
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_check
    localparam lb_mbist_mem_t MEM = CFG.mem[m];

    if (int'(MEM.addr_bits) < 1 || int'(MEM.addr_bits) > ADDR_W) begin : g_bad_addr_bits
      $error(
          "lb_mbist_top: memory %0d has addr_bits %0d, the limit is 1 to %0d",
          m,
          MEM.addr_bits,
          ADDR_W
      );
    end
    if (int'(MEM.col_bits) > MAX_COL_BITS || int'(MEM.col_bits) >= int'(MEM.addr_bits)) begin : g_bad_col_bits
      $error(
          "lb_mbist_top: memory %0d has col_bits %0d, the limit is 0 to %0d below addr_bits",
          m,
          MEM.col_bits,
          MAX_COL_BITS
      );
    end
    if (int'(MEM.data_bits) < 1 || int'(MEM.data_bits) > MAX_DATA_W) begin : g_bad_data_bits
      $error(
          "lb_mbist_top: memory %0d has data_bits %0d, the limit is 1 to %0d",
          m,
          MEM.data_bits,
          MAX_DATA_W
      );
    end
    if (int'(MEM.spare_rows) > MAX_SPARE_ROWS) begin : g_bad_spare_rows
      $error(
          "lb_mbist_top: memory %0d has %0d spare rows, the limit is %0d",
          m,
          MEM.spare_rows,
          MAX_SPARE_ROWS
      );
    end
    if (int'(MEM.spare_ios) > MAX_SPARE_IOS) begin : g_bad_spare_ios
      $error(
          "lb_mbist_top: memory %0d has %0d spare IOs, the limit is %0d",
          m,
          MEM.spare_ios,
          MAX_SPARE_IOS
      );
    end
  end

endmodule
