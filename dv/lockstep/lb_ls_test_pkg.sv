// Test library: one class a test, each in its own file under tests/
package lb_ls_test_pkg;
  import lb_lockstep_pkg::*;
  import lb_ls_tb_pkg::*;
  import lb_ls_model_pkg::*;
  import lb_ls_env_pkg::*;

  `include "full_rate.svh"
  `include "backpressure.svh"
  `include "selftest_length.svh"
  `include "core_reset.svh"
  `include "block_reset.svh"
  `include "protocol_error.svh"
  `include "ls1_core_reset.svh"
  `include "ls2_selftest_start.svh"
  `include "ls5_input_timing.svh"
  `include "mismatch.svh"
  `include "fault_hooks.svh"
  `include "fault_steps.svh"
  `include "fault_inject.svh"
  `include "selftest_fail.svh"
  `include "inject.svh"
  `include "inject_real.svh"
  `include "ls3_queue_upset.svh"
  `include "ls4_queue_address.svh"
  `include "ls4_register_upset.svh"
  `include "meet_reset.svh"
  `include "meet_status.svh"

  function automatic lb_ls_env create(string name, virtual lb_ls_tb_if vif, lb_lockstep_cfg_t cfg);
    case (name)
      "full_rate": begin
        lb_ls_full_rate test = new(vif, cfg);
        return test;
      end
      "backpressure": begin
        lb_ls_backpressure test = new(vif, cfg);
        return test;
      end
      "selftest_length": begin
        lb_ls_selftest_length test = new(vif, cfg);
        return test;
      end
      "core_reset": begin
        lb_ls_core_reset test = new(vif, cfg);
        return test;
      end
      "block_reset": begin
        lb_ls_block_reset test = new(vif, cfg);
        return test;
      end
      "protocol_error": begin
        lb_ls_protocol_error test = new(vif, cfg);
        return test;
      end
      "ls1_core_reset": begin
        lb_ls_ls1_core_reset test = new(vif, cfg);
        return test;
      end
      "ls2_selftest_start": begin
        lb_ls_ls2_selftest_start test = new(vif, cfg);
        return test;
      end
      "ls5_input_timing": begin
        lb_ls_ls5_input_timing test = new(vif, cfg);
        return test;
      end
      "mismatch": begin
        lb_ls_mismatch test = new(vif, cfg);
        return test;
      end
      "fault_hooks": begin
        lb_ls_fault_hooks test = new(vif, cfg);
        return test;
      end
      "fault_inject": begin
        lb_ls_fault_inject test = new(vif, cfg);
        return test;
      end
      "selftest_fail": begin
        lb_ls_selftest_fail test = new(vif, cfg);
        return test;
      end
      "inject": begin
        lb_ls_inject test = new(vif, cfg);
        return test;
      end
      "inject_real": begin
        lb_ls_inject_real test = new(vif, cfg);
        return test;
      end
      "ls3_queue_upset": begin
        lb_ls_ls3_queue_upset test = new(vif, cfg);
        return test;
      end
      "ls4_queue_address": begin
        lb_ls_ls4_queue_address test = new(vif, cfg);
        return test;
      end
      "ls4_register_upset": begin
        lb_ls_ls4_register_upset test = new(vif, cfg);
        return test;
      end
      "meet_reset": begin
        lb_ls_meet_reset test = new(vif, cfg);
        return test;
      end
      "meet_status": begin
        lb_ls_meet_status test = new(vif, cfg);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
