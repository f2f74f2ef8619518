// Pins of lb_lockstep_top and the testbench's core hooks, as the testbench classes see them
interface lb_ls_tb_if;
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;

  logic                 clk;
  longint unsigned      edge_count;
  logic                 rst_n;
  logic                 core_reset_req;
  logic                 main_rst_n;
  logic                 chk_rst_n;
  req_t                 main_req;
  side_t                main_side;
  req_t                 chk_req;
  side_t                chk_side;
  rsp_t                 main_rsp;
  rsp_t                 chk_rsp;
  req_t                 sys_req;
  side_t                sys_side;
  rsp_t                 sys_rsp;
  logic                 err;
  logic                 err_n;
  lb_lockstep_apb_req_t apb_req;
  lb_lockstep_apb_rsp_t apb_rsp;

  // Core programs and fault hooks, driven by the testbench top
  lb_ls_program_t       main_program;
  lb_ls_program_t       chk_program;
  lb_ls_core_state_t    main_state_flip;
  lb_ls_core_state_t    chk_state_flip;
  word_t                main_output_flip;
  word_t                chk_output_flip;

  // Counts of the testbench's own run events
  int unsigned          notes            [NUM_NOTES];
endinterface
