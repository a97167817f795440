// =============================================================================
// dsc_resolve_if.sv : branch resolutions, one lane per thread
// =============================================================================

interface dsc_resolve_if;
  import dsc_pkg::*;

  // Accepted lane as registered at the boundary, acting in cycle 1
  logic [NumThreads-1:0]       valid;
  resolve_t [NumThreads-1:0]   res;

  // Filtered lane of cycle 0, for thread-wide front-end actions, for the
  // squash terms that the ROB registers beside the boundary register and for
  // the checkpoint's repair select
  logic [NumThreads-1:0]       early_valid;
  resolve_t [NumThreads-1:0]   early_res;

  modport replay(
      output valid,
      output res,
      output early_valid,
      output early_res
  );

  modport listen(
      input valid,
      input res
  );

  modport repair(
      input valid,
      input res,
      input early_res
  );

  modport rob(
      input valid,
      input res,
      input early_valid,
      input early_res
  );

  modport early(
      input early_valid,
      input early_res
  );
endinterface
