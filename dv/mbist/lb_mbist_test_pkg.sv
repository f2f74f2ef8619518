// Test library: one class a test, each in its own file under tests/
package lb_mbist_test_pkg;
  import lb_mbist_pkg::*;
  import lb_mbist_fault_pkg::*;
  import lb_mbist_model_pkg::*;
  import lb_mbist_tb_pkg::*;
  import lb_mbist_env_pkg::*;

  `include "post_default.svh"
  `include "fault_classes.svh"
  `include "repair_random.svh"
  `include "run_length.svh"
  `include "fail_log.svh"
  `include "config_errors.svh"
  `include "start_collisions.svh"
  `include "abort_random.svh"
  `include "reset_cases.svh"
  `include "record_restore.svh"
  `include "traffic_hold.svh"
  `include "register_map.svh"
  `include "abort_points.svh"
  `include "take_reset.svh"

  function automatic lb_mbist_env create(string name, virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    case (name)
      "post_default": begin
        lb_mbist_post_default test = new(vif, cfg);
        return test;
      end
      "fault_classes": begin
        lb_mbist_fault_classes test = new(vif, cfg);
        return test;
      end
      "repair_random": begin
        lb_mbist_repair_random test = new(vif, cfg);
        return test;
      end
      "run_length": begin
        lb_mbist_run_length test = new(vif, cfg);
        return test;
      end
      "fail_log": begin
        lb_mbist_fail_log test = new(vif, cfg);
        return test;
      end
      "config_errors": begin
        lb_mbist_config_errors test = new(vif, cfg);
        return test;
      end
      "start_collisions": begin
        lb_mbist_start_collisions test = new(vif, cfg);
        return test;
      end
      "abort_random": begin
        lb_mbist_abort_random test = new(vif, cfg);
        return test;
      end
      "reset_cases": begin
        lb_mbist_reset_cases test = new(vif, cfg);
        return test;
      end
      "record_restore": begin
        lb_mbist_record_restore test = new(vif, cfg);
        return test;
      end
      "traffic_hold": begin
        lb_mbist_traffic_hold test = new(vif, cfg);
        return test;
      end
      "register_map": begin
        lb_mbist_register_map test = new(vif, cfg);
        return test;
      end
      "abort_points": begin
        lb_mbist_abort_points test = new(vif, cfg);
        return test;
      end
      "take_reset": begin
        lb_mbist_take_reset test = new(vif, cfg);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
