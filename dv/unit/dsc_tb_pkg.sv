// =============================================================================
// dsc_tb_pkg.sv : random stimulus and error log of the unit testbenches
// =============================================================================

package dsc_tb_pkg;
  import dsc_pkg::*;

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // A xorshift generator of the testbench's own, so that a seed gives the same
  // run in every simulator
  int unsigned rng_state = 32'd1;

  function automatic void rng_seed(int unsigned seed);
    rng_state = (seed == 0) ? 32'd1 : seed;
  endfunction

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // Every field random; the caller sets the fields that its case needs
  function automatic uop_t random_uop_bits();
    logic [$bits(uop_t)-1:0] bits;
    for (int i = 0; i < $bits(uop_t); i += 32) begin
      bits[i+:32] = $urandom;
    end
    return uop_t'(bits);
  endfunction

  // ===========================================================================
  // Resolution lane
  // ===========================================================================

  // The boundary drops a lane that a flush of its own cycle squashes, a full
  // flush or one older than the resolution, before it registers the lane
  function automatic bit lane_kept(bit valid, bit flush_valid, bit flush_all, age_t flush_age,
                                   age_t age);
    return valid && !(flush_valid && (flush_all || !age_younger(flush_age, age)));
  endfunction

  // ===========================================================================
  // Error log
  // ===========================================================================

  int    errors = 0;
  string first_error = "";

  // Keeps the first error and prints the first few
  function automatic void log_error(int cycle, string message);
    if (errors == 0) begin
      first_error = $sformatf("cycle %0d: %s", cycle, message);
    end
    errors++;
    if (errors < 10) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

endpackage
