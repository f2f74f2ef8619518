// Reference model of the stimulus path: PRPG, hold LFSR, weighting and holding
package lb_tb_stim_model_pkg;

  import lb_pkg::*;

  localparam int unsigned PRPG_OUTPUTS = 3 * NUM_CHAINS;
  localparam int unsigned HOLD_OUTPUTS = 4 * NUM_CHAINS;

  typedef logic [PRPG_W-1:0] poly_t;

  // Static methods keep each function out of line in Verilator
  class stim_model;

    // GF(2) polynomial arithmetic modulo x^degree + low
    static function poly_t times_x(poly_t value, poly_t low, int unsigned degree);
      poly_t mask;
      logic  carry;
      mask  = (degree == PRPG_W) ? '1 : ((poly_t'(1) << degree) - 1);
      carry = value[degree-1];
      value = (value << 1) & mask;
      if (carry) value ^= low;
      return value;
    endfunction

    static function poly_t multiply(poly_t a, poly_t b, poly_t low, int unsigned degree);
      poly_t product;
      product = '0;
      for (int i = int'(degree) - 1; i >= 0; i--) begin
        product = times_x(product, low, degree);
        if (b[i]) product ^= a;
      end
      return product;
    endfunction

    // x^count by square and multiply
    static function poly_t x_power(longint unsigned count, poly_t low, int unsigned degree);
      poly_t result;
      poly_t base;
      result = poly_t'(1);
      base   = poly_t'(2);
      while (count != 0) begin
        if (count[0]) result = multiply(result, base, low, degree);
        base  = multiply(base, base, low, degree);
        count = count >> 1;
      end
      return result;
    endfunction

    // A Galois step multiplies the state by x, so n steps from the seed give seed * x^n
    static function poly_t advanced(poly_t seed, longint unsigned steps, poly_t low,
                                    int unsigned degree);
      return multiply(seed, x_power(steps, low, degree), low, degree);
    endfunction

    static function logic [PRPG_W-1:0] prpg_after(logic [PRPG_W-1:0] seed, longint unsigned steps);
      return advanced(seed, steps, lb_const_pkg::PRPG_POLY, PRPG_W);
    endfunction

    static function logic [HOLD_W-1:0] hold_after(logic [HOLD_W-1:0] seed, longint unsigned steps);
      return HOLD_W'(advanced(poly_t'(seed), steps, poly_t'(lb_const_pkg::HOLD_POLY), HOLD_W));
    endfunction

    static function logic [PRPG_W-1:0] prpg_step(logic [PRPG_W-1:0] state);
      return times_x(state, lb_const_pkg::PRPG_POLY, PRPG_W);
    endfunction

    static function logic [HOLD_W-1:0] hold_step(logic [HOLD_W-1:0] state);
      return HOLD_W'(times_x(poly_t'(state), poly_t'(lb_const_pkg::HOLD_POLY), HOLD_W));
    endfunction

    // Phase shifters
    static function logic [PRPG_OUTPUTS-1:0] prpg_outputs(logic [PRPG_W-1:0] state);
      logic [PRPG_OUTPUTS-1:0] outputs;
      for (int j = 0; j < PRPG_OUTPUTS; j++) begin
        outputs[j] = 1'b0;
        for (int term = 0; term < 3; term++) begin
          outputs[j] ^= state[lb_const_pkg::PRPG_TAPS[j][term]];
        end
      end
      return outputs;
    endfunction

    static function logic [HOLD_OUTPUTS-1:0] hold_outputs(logic [HOLD_W-1:0] state);
      logic [HOLD_OUTPUTS-1:0] outputs;
      for (int j = 0; j < HOLD_OUTPUTS; j++) begin
        outputs[j] = 1'b0;
        for (int term = 0; term < 3; term++) begin
          outputs[j] ^= state[lb_const_pkg::HOLD_TAPS[j][term]];
        end
      end
      return outputs;
    endfunction

    // Weight code of one chain in one set
    static function int unsigned chain_code(
        logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane, int unsigned set,
        int unsigned chain);
      int unsigned code;
      code = 0;
      for (int b = 0; b < WCODE_W; b++) code |= int'(weight_plane[set][b][chain]) << b;
      return code;
    endfunction

    // Weighted bits of every chain for one PRPG state
    static function logic [NUM_CHAINS-1:0] weighted_bits(
        logic [PRPG_W-1:0] state, logic [NUM_WSETS-1:0][WCODE_W-1:0][NUM_CHAINS-1:0] weight_plane,
        int unsigned set);
      logic [PRPG_OUTPUTS-1:0] outputs;
      logic [  NUM_CHAINS-1:0] bits;
      logic b0, b1, b2;
      outputs = prpg_outputs(state);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        b0 = outputs[3*c];
        b1 = outputs[3*c+1];
        b2 = outputs[3*c+2];
        case (chain_code(
            weight_plane, set, c
        ))
          0: bits[c] = b0 && b1 && b2;
          1: bits[c] = b0 && b1;
          3: bits[c] = b0 || b1;
          4: bits[c] = b0 || b1 || b2;
          default: bits[c] = b0;
        endcase
      end
      return bits;
    endfunction

    // Held chains for one hold LFSR state
    static function logic [NUM_CHAINS-1:0] held_chains(
        logic [HOLD_W-1:0] state, logic [NUM_CHAINS-1:0] hold_enable, int unsigned density);
      logic [HOLD_OUTPUTS-1:0] outputs;
      logic [NUM_CHAINS-1:0] held;
      int unsigned value;
      outputs = hold_outputs(state);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        value   = 8 * outputs[4*c+3] + 4 * outputs[4*c+2] + 2 * outputs[4*c+1] + outputs[4*c];
        held[c] = hold_enable[c] && (value < density);
      end
      return held;
    endfunction

    // Weight set of pattern p, counted across the whole run
    static function int unsigned weight_set(int unsigned run_length[NUM_WSETS], int unsigned p);
      int unsigned total;
      int unsigned place;
      total = 0;
      foreach (run_length[set]) total += run_length[set];
      place = p % total;
      for (int set = 0; set < NUM_WSETS; set++) begin
        if (place < run_length[set]) return set;
        place -= run_length[set];
      end
      return 0;
    endfunction

  endclass

endpackage
