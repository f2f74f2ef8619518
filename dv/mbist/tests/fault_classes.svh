// Every fault class against algorithms that detect it in theory and one that misses it
class lb_mbist_fault_classes extends lb_mbist_env;

  function new(virtual lb_mbist_tb_if vif, lb_mbist_cfg_t cfg);
    super.new(vif, cfg);
  endfunction

  typedef enum int {
    ALG_ZERO_ONE,
    ALG_ONES,
    ALG_MATS_PLUS,
    ALG_MARCH_X,
    ALG_MARCH_C,
    ALG_MARCH_SS,
    ALG_RETENTION_SHORT,
    ALG_RETENTION_LONG
  } algorithm_e;

  function lb_mbist_prog_t algorithm(algorithm_e which, logic [7:0] memories);
    case (which)
      ALG_ZERO_ONE: return zero_one(memories);
      ALG_ONES:
      return make_prog('{march(ORDER_EITHER, "w1"), march(ORDER_EITHER, "r1")}, 4'b0001, 1'b0, memories);
      ALG_MATS_PLUS: return mats_plus(memories);
      ALG_MARCH_X: return march_x(memories);
      ALG_MARCH_C: return march_c(memories);
      ALG_MARCH_SS: return march_ss(memories);
      ALG_RETENTION_SHORT: return retention(memories, 500);
      default: return retention(memories, 3000);
    endcase
  endfunction

  // One fault on a memory filled with zeros, run by one algorithm, detected or not as
  // theory says and exactly as the model predicts
  task fault_case(string name, fault_t fault, algorithm_e which, bit detected);
    int unsigned M;
    M = 2;
    clear_all_faults();
    ram(M, 1'b0).fill('0);
    inject(M, 1'b0, fault);
    run_checked(algorithm(which, 8'(1 << M)), $sformatf("%s, %s", name, which.name()));
    lb_mbist_report::check(model.fail_raw[M] == detected, now(), $sformatf(
                           "%s: %s %s the fault, theory says it %s", name, which.name(),
                           model.fail_raw[M] ? "detects" : "misses", detected ? "detects" : "misses"));
    lb_mbist_report::check(model.result[M] == (detected ? RESULT_UNREPAIRABLE : RESULT_PASS), now(),
                           $sformatf("%s: result %0d", name, model.result[M]));
  endtask

  task body();
    watchdog_limit = 400_000;
    power_on(5);

    // Stuck-at cells need both values read
    fault_case("stuck-at-0", stuck(10, 3, 1'b0), ALG_ZERO_ONE, 1'b0);
    fault_case("stuck-at-0", stuck(10, 3, 1'b0), ALG_MATS_PLUS, 1'b1);
    fault_case("stuck-at-0", stuck(10, 3, 1'b0), ALG_MARCH_C, 1'b1);
    fault_case("stuck-at-1", stuck(41, 20, 1'b1), ALG_ONES, 1'b0);
    fault_case("stuck-at-1", stuck(41, 20, 1'b1), ALG_MATS_PLUS, 1'b1);

    // Transition faults. MATS+ never reads after its last w0, so it misses a cell that
    // cannot fall.
    fault_case("rising transition", transition(22, 7, 1'b1), ALG_ZERO_ONE, 1'b0);
    fault_case("rising transition", transition(22, 7, 1'b1), ALG_MATS_PLUS, 1'b1);
    fault_case("falling transition", transition(22, 7, 1'b0), ALG_MATS_PLUS, 1'b0);
    fault_case("falling transition", transition(22, 7, 1'b0), ALG_MARCH_X, 1'b1);
    fault_case("falling transition", transition(22, 7, 1'b0), ALG_MARCH_C, 1'b1);

    // Inversion coupling, falling aggressor below its victim
    fault_case("inversion coupling", coupling(FAULT_CF_INV, 12, 2, 1'b0, 40, 5, 1'b0), ALG_MATS_PLUS, 1'b0);
    fault_case("inversion coupling", coupling(FAULT_CF_INV, 12, 2, 1'b0, 40, 5, 1'b0), ALG_MARCH_X, 1'b1);
    fault_case("inversion coupling", coupling(FAULT_CF_INV, 12, 2, 1'b0, 40, 5, 1'b0), ALG_MARCH_C, 1'b1);

    // Idempotent coupling, rising aggressor above its victim sets it to 1
    fault_case("idempotent coupling", coupling(FAULT_CF_ID, 50, 9, 1'b1, 17, 9, 1'b1), ALG_MATS_PLUS, 1'b0);
    fault_case("idempotent coupling", coupling(FAULT_CF_ID, 50, 9, 1'b1, 17, 9, 1'b1), ALG_MARCH_X, 1'b0);
    fault_case("idempotent coupling", coupling(FAULT_CF_ID, 50, 9, 1'b1, 17, 9, 1'b1), ALG_MARCH_C, 1'b1);
    fault_case("idempotent coupling", coupling(FAULT_CF_ID, 50, 9, 1'b1, 17, 9, 1'b1), ALG_MARCH_SS, 1'b1);

    // State coupling, an aggressor at 0 below its victim holds the victim at 0
    fault_case("state coupling", coupling(FAULT_CF_STATE, 8, 4, 1'b0, 33, 11, 1'b0), ALG_MATS_PLUS, 1'b0);
    fault_case("state coupling", coupling(FAULT_CF_STATE, 8, 4, 1'b0, 33, 11, 1'b0), ALG_MARCH_C, 1'b1);
    fault_case("state coupling", coupling(FAULT_CF_STATE, 8, 4, 1'b0, 33, 11, 1'b0), ALG_MARCH_SS, 1'b1);

    // Address decoder faults
    fault_case("address alias", decoder(FAULT_AF_ALIAS, 5, 45), ALG_ZERO_ONE, 1'b0);
    fault_case("address alias", decoder(FAULT_AF_ALIAS, 5, 45), ALG_MATS_PLUS, 1'b1);
    fault_case("address alias", decoder(FAULT_AF_ALIAS, 5, 45), ALG_MARCH_SS, 1'b1);
    fault_case("extra address", decoder(FAULT_AF_EXTRA, 30, 3), ALG_ZERO_ONE, 1'b0);
    fault_case("extra address", decoder(FAULT_AF_EXTRA, 30, 3), ALG_MATS_PLUS, 1'b1);

    // Whole columns and rows
    fault_case("stuck IO", stuck_io(13, 1'b0), ALG_ZERO_ONE, 1'b0);
    fault_case("stuck IO", stuck_io(13, 1'b0), ALG_MATS_PLUS, 1'b1);
    fault_case("faulty row", row_fault(18, 2, 1'b0), ALG_ZERO_ONE, 1'b0);
    fault_case("faulty row", row_fault(18, 2, 1'b0), ALG_MATS_PLUS, 1'b1);

    // Retention: only a pause longer than the cell holds its value finds it
    fault_case("retention", leak(27, 6, 1'b0, 2000), ALG_MARCH_C, 1'b0);
    fault_case("retention", leak(27, 6, 1'b0, 2000), ALG_RETENTION_SHORT, 1'b0);
    fault_case("retention", leak(27, 6, 1'b0, 2000), ALG_RETENTION_LONG, 1'b1);
    fault_case("retention to 1", leak(27, 6, 1'b1, 2000), ALG_MARCH_SS, 1'b0);
    fault_case("retention to 1", leak(27, 6, 1'b1, 2000), ALG_RETENTION_LONG, 1'b1);
    clear_all_faults();
  endtask
endclass
