// Held bits of the lockstep design, forced while their mask bit in lb_ls_fault_if is set.
// A force in Verilator takes only a constant select, so every bit has its own process.
module lb_ls_tb_faults
  import lb_ls_tb_pkg::*;
#(
    parameter int unsigned ADDR_BITS = 3
) (
    lb_ls_fault_if fault
);

  for (genvar b = 0; b < WORD_W; b++) begin : g_word
    always @(fault.chk_word_mask[b] or fault.chk_word_value[b]) begin
      if (fault.chk_word_mask[b]) begin
        force lb_ls_tb_top.dut.u_lockstep.u_cmp.chk_word_q[b] = fault.chk_word_value[b];
      end else begin
        release lb_ls_tb_top.dut.u_lockstep.u_cmp.chk_word_q[b];
      end
    end

    always @(fault.diff_mask[b] or fault.diff_value[b]) begin
      if (fault.diff_mask[b]) force lb_ls_tb_top.dut.u_lockstep.u_cmp.diff[b] = fault.diff_value[b];
      else release lb_ls_tb_top.dut.u_lockstep.u_cmp.diff[b];
    end
  end

  for (genvar b = 0; b < ADDR_BITS; b++) begin : g_addr
    always @(fault.write_addr_mask[b] or fault.write_addr_value[b]) begin
      if (fault.write_addr_mask[b]) begin
        force lb_ls_tb_top.dut.u_lockstep.u_queue.write_addr[b] = fault.write_addr_value[b];
      end else begin
        release lb_ls_tb_top.dut.u_lockstep.u_queue.write_addr[b];
      end
    end

    always @(fault.read_addr_mask[b] or fault.read_addr_value[b]) begin
      if (fault.read_addr_mask[b]) begin
        force lb_ls_tb_top.dut.u_lockstep.u_queue.read_addr[b] = fault.read_addr_value[b];
      end else begin
        release lb_ls_tb_top.dut.u_lockstep.u_queue.read_addr[b];
      end
    end
  end

endmodule
