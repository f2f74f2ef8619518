// Reference model of compressed scan: pattern timing, ring, phase shifter and compactor
package lb_decomp_model_pkg;

  import lb_pkg::*;

  localparam int FILL_PERIODS = 8;
  localparam int RING_BITS = 32;
  localparam int CHANNEL_STEP = RING_BITS / NUM_CHANNELS;

  typedef logic [RING_BITS-1:0] ring_t;
  typedef logic [NUM_CHAINS-1:0] chains_t;
  typedef logic [NUM_CHANNELS-1:0] channels_t;

  // The class belongs with the package that holds its types
  /* verilator lint_off DECLFILENAME */
  class decomp_model;
    /* verilator lint_on DECLFILENAME */

    // One ring step at a strobe, channel i entering at bit 8i
    static function ring_t ring_step(ring_t ring, channels_t chan_in);
      ring_t next;
      next = {ring[RING_BITS-2:0], 1'b0};
      if (ring[RING_BITS-1]) next ^= lb_const_pkg::RING_POLY;
      for (int i = 0; i < NUM_CHANNELS; i++) next[CHANNEL_STEP*i] ^= chan_in[i];
      return next;
    endfunction

    // Chain c gets the XOR of the three ring bits in its row of DECOMP_TAPS
    static function chains_t chain_inputs(ring_t ring);
      chains_t bits;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        bits[c] = 1'b0;
        for (int term = 0; term < 3; term++) begin
          bits[c] ^= ring[lb_const_pkg::DECOMP_TAPS[c][term]];
        end
      end
      return bits;
    endfunction

    // Unload sample s, masked by COMP_MASK and the chain lengths, chain c into channel c mod 4
    static function channels_t compact(chains_t sample, chains_t comp_mask,
                                       logic [NUM_CHAINS-1:0][LEN_W-1:0] length, int s);
      channels_t folded;
      folded = '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!comp_mask[c] && s < int'(length[c])) folded[c%NUM_CHANNELS] ^= sample[c];
      end
      return folded;
    endfunction

    // Cycle numbers of one run, counted from cycle 0 of the run
    int len;
    int div;
    int window;
    int patterns;
    int fill;

    function new(int shift_len, int shift_div, int window_len, int pattern_count, bit compressed);
      len      = shift_len;
      div      = shift_div;
      window   = window_len;
      patterns = pattern_count;
      fill     = compressed ? FILL_PERIODS : 0;
    endfunction

    function int load_cycles();
      return (len + fill) * div;
    endfunction

    function int load_start(int p);
      return int'(T_ENTRY) + p * (load_cycles() + window);
    endfunction

    // First cycle of period j of load p
    function int period_start(int p, int j);
      return load_start(p) + j * div;
    endfunction

    function int exit_cycle();
      return load_start(patterns) + load_cycles();
    endfunction
  endclass

endpackage
