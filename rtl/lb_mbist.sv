// Memory BIST controller: register file, sequencer, address generator, compare and analysis
module lb_mbist
  import lb_mbist_pkg::*;
#(
    parameter lb_mbist_cfg_t CFG = LB_MBIST_CFG_DEFAULT,
    parameter type apb_req_t = lb_mbist_pkg::lb_mbist_apb_req_t,
    parameter type apb_rsp_t = lb_mbist_pkg::lb_mbist_apb_rsp_t,
    parameter type bus_req_t = struct packed {
      logic [int'(CFG.num_mems)-1:0] own;
      logic [int'(CFG.num_mems)-1:0] free;
      logic [int'(CFG.num_mems)-1:0] op_valid;
      logic                          op_write;
      logic                          op_spare;
      logic                          op_apply;
      logic [ADDR_W-1:0]             op_addr;
      logic [width(CFG)-1:0]         op_wdata;
      logic [int'(CFG.num_mems)-1:0] rec_write;
      lb_mbist_rec_t                 rec;
    },
    parameter type bus_rsp_t = struct packed {
      logic [width(CFG)-1:0] rdata;
      lb_mbist_rec_t         rec;
    },
    localparam int unsigned NUM_MEMS = int'(CFG.num_mems),
    localparam int unsigned WIDTH = width(CFG)
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    input  logic start,
    output logic busy,
    output logic irq,

    output bus_req_t bus_req,
    input  bus_rsp_t bus_rsp[NUM_MEMS]
);

  // Program and run control
  lb_mbist_prog_t                           prog;
  lb_mbist_err_e                            check_err;
  logic                                     apb_start;
  logic                                     start_blocked;
  logic                                     apb_abort;
  logic                                     clear_done;
  logic                                     clear_refused;
  lb_mbist_status_t                         status;

  // Records
  logic                                     rec_commit;
  logic             [            MEM_W-1:0] rec_sel;
  lb_mbist_rec_t                            rec_staged;
  lb_mbist_rec_t                            rec_read;

  // Element jobs and operations
  logic                                     job_valid;
  lb_mbist_job_t                            job;
  logic                                     job_take;
  logic                                     job_done;
  logic                                     flush;
  logic                                     op_valid;
  logic                                     op_write;
  logic                                     op_spare;
  logic                                     op_apply;
  logic             [           ADDR_W-1:0] op_addr;
  logic             [            WIDTH-1:0] op_data;
  lb_mbist_tag_t                            op_tag;

  // Fails and the fail log
  logic                                     fail_valid;
  lb_mbist_tag_t                            fail_tag;
  logic             [            WIDTH-1:0] fail_vector;
  logic                                     log_clear;
  logic             [$clog2(LOG_DEPTH)-1:0] log_sel;
  logic             [      LOG_COUNT_W-1:0] log_count;
  logic             [       OVERFLOW_W-1:0] log_overflow;
  lb_mbist_tag_t                            log_tag;
  logic             [            WIDTH-1:0] log_vector;

  // Analysis
  logic                                     bira_clear;
  logic             [            MEM_W-1:0] bira_mem;
  logic                                     bira_fail_seen;
  logic                                     bira_repairable;
  lb_mbist_rec_t                            bira_rec;
  logic             [   MAX_SPARE_ROWS-1:0] bira_bad_rows;

  lb_mbist_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_req      (apb_req),
      .apb_rsp      (apb_rsp),
      .prog         (prog),
      .check_err    (check_err),
      .apb_start    (apb_start),
      .start_blocked(start_blocked),
      .apb_abort    (apb_abort),
      .clear_done   (clear_done),
      .clear_refused(clear_refused),
      .status       (status),
      .irq          (irq),
      .rec_commit   (rec_commit),
      .rec_sel      (rec_sel),
      .rec_staged   (rec_staged),
      .rec_read     (rec_read),
      .log_sel      (log_sel),
      .log_count    (log_count),
      .log_overflow (log_overflow),
      .log_tag      (log_tag),
      .log_vector   (log_vector)
  );

  lb_mbist_seq #(
      .CFG      (CFG),
      .bus_req_t(bus_req_t)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .prog           (prog),
      .check_err      (check_err),
      .apb_start      (apb_start),
      .start_blocked  (start_blocked),
      .apb_abort      (apb_abort),
      .clear_done     (clear_done),
      .clear_refused  (clear_refused),
      .busy           (busy),
      .status         (status),
      .rec_commit     (rec_commit),
      .rec_sel        (rec_sel),
      .rec_staged     (rec_staged),
      .job_valid      (job_valid),
      .job            (job),
      .job_take       (job_take),
      .job_done       (job_done),
      .flush          (flush),
      .op_valid       (op_valid),
      .op_write       (op_write),
      .op_spare       (op_spare),
      .op_apply       (op_apply),
      .op_addr        (op_addr),
      .op_data        (op_data),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .log_clear      (log_clear),
      .bira_clear     (bira_clear),
      .bira_mem       (bira_mem),
      .bira_fail_seen (bira_fail_seen),
      .bira_repairable(bira_repairable),
      .bira_rec       (bira_rec),
      .bira_bad_rows  (bira_bad_rows),
      .bus_req        (bus_req)
  );

  lb_mbist_agen #(
      .CFG(CFG)
  ) u_agen (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(job_valid),
      .job      (job),
      .job_take (job_take),
      .job_done (job_done),
      .flush    (flush),
      .op_valid (op_valid),
      .op_write (op_write),
      .op_spare (op_spare),
      .op_apply (op_apply),
      .op_addr  (op_addr),
      .op_data  (op_data),
      .op_tag   (op_tag)
  );

  lb_mbist_cmp #(
      .CFG      (CFG),
      .bus_rsp_t(bus_rsp_t)
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op_write    (op_write),
      .op_data     (op_data),
      .op_tag      (op_tag),
      .bus_rsp     (bus_rsp),
      .fail_valid  (fail_valid),
      .fail_tag    (fail_tag),
      .fail_vector (fail_vector),
      .log_clear   (log_clear),
      .log_sel     (log_sel),
      .log_count   (log_count),
      .log_overflow(log_overflow),
      .log_tag     (log_tag),
      .log_vector  (log_vector)
  );

  lb_mbist_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk            (clk),
      .rst_n          (rst_n),
      .bira_clear     (bira_clear),
      .bira_mem       (bira_mem),
      .fail_valid     (fail_valid),
      .fail_tag       (fail_tag),
      .fail_vector    (fail_vector),
      .bira_fail_seen (bira_fail_seen),
      .bira_repairable(bira_repairable),
      .bira_rec       (bira_rec),
      .bira_bad_rows  (bira_bad_rows)
  );

  // Record of the selected memory, already registered in its collar
  always_comb begin
    rec_read = '0;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      if (rec_sel == MEM_W'(m)) begin
        rec_read = bus_rsp[m].rec;
      end
    end
  end

endmodule
