// Upsets and held bits in the internal names of the lockstep design. A flip is a deposit
// that lasts until the register is next loaded; a held bit is a force that lb_ls_tb_faults
// applies for as long as its mask bit is set. Verilator takes a deposit into a register of
// the design only as a whole-word non-blocking assignment, so each flip is one.
interface lb_ls_fault_if;
  import lb_ls_tb_pkg::*;

  localparam logic [255:0] BIT = 256'd1;

  word_t       chk_word_mask;
  word_t       chk_word_value;
  word_t       diff_mask;
  word_t       diff_value;
  logic  [7:0] write_addr_mask;
  logic  [7:0] write_addr_value;
  logic  [7:0] read_addr_mask;
  logic  [7:0] read_addr_value;

  initial begin
    chk_word_mask = '0;
    chk_word_value = '0;
    diff_mask = '0;
    diff_value = '0;
    write_addr_mask = '0;
    write_addr_value = '0;
    read_addr_mask = '0;
    read_addr_value = '0;
  end

  // Compare pipeline: stage 0 is main_in_q, stage k the k-th stage of u_main_delay
  task automatic flip_main_stage(int unsigned stage, int unsigned bit_index);
    if (stage == 0) begin
      lb_ls_tb_top.dut.u_lockstep.u_cmp.main_in_q <= lb_ls_tb_top.dut.u_lockstep.u_cmp.main_in_q ^ (BIT << bit_index);
    end else begin
      lb_ls_tb_top.dut.u_lockstep.u_cmp.u_main_delay.stage_q[stage-1] <= lb_ls_tb_top.dut.u_lockstep.u_cmp.u_main_delay.stage_q[stage-1] ^ (BIT << bit_index);
    end
  endtask

  task automatic flip_chk_word(int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.u_cmp.chk_word_q <= lb_ls_tb_top.dut.u_lockstep.u_cmp.chk_word_q ^ (BIT << bit_index);
  endtask

  // Checker inputs and reset: stage k of u_chk_rsp_delay and of u_chk_rst_delay
  task automatic flip_chk_rsp_stage(int unsigned stage, int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.u_chk_rsp_delay.stage_q[stage] <= lb_ls_tb_top.dut.u_lockstep.u_chk_rsp_delay.stage_q[stage] ^ (BIT << bit_index);
  endtask

  task automatic flip_chk_rst_stage(int unsigned stage);
    lb_ls_tb_top.dut.u_lockstep.u_ctrl.u_chk_rst_delay.stage_q[stage] <= ~lb_ls_tb_top.dut.u_lockstep.u_ctrl.u_chk_rst_delay.stage_q[stage];
  endtask

  task automatic flip_rsp_q(int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.rsp_q <= lb_ls_tb_top.dut.u_lockstep.rsp_q ^ (BIT << bit_index);
  endtask

  // Queue storage, release register and sys_side register
  task automatic flip_entry(int unsigned index, int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.u_queue.entry_q[index] <= lb_ls_tb_top.dut.u_lockstep.u_queue.entry_q[index] ^ (BIT << bit_index);
  endtask

  task automatic flip_release(int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.u_queue.release_q <= lb_ls_tb_top.dut.u_lockstep.u_queue.release_q ^ (BIT << bit_index);
  endtask

  task automatic flip_side(int unsigned bit_index);
    lb_ls_tb_top.dut.u_lockstep.u_queue.side_q <= lb_ls_tb_top.dut.u_lockstep.u_queue.side_q ^ (BIT << bit_index);
  endtask

  // Registered group flags of the compare
  function automatic logic [31:0] compare_flags();
    return 32'(lb_ls_tb_top.dut.u_lockstep.u_cmp.flags);
  endfunction

  function automatic int unsigned read_addr();
    return int'(lb_ls_tb_top.dut.u_lockstep.u_queue.read_addr);
  endfunction

  function automatic int unsigned write_addr();
    return int'(lb_ls_tb_top.dut.u_lockstep.u_queue.write_addr);
  endfunction

  function automatic int unsigned entry_bits();
    return $bits(lb_ls_tb_top.dut.u_lockstep.u_queue.entry_q[0]);
  endfunction

  function automatic int unsigned release_bits();
    return $bits(lb_ls_tb_top.dut.u_lockstep.u_queue.release_q);
  endfunction
endinterface
