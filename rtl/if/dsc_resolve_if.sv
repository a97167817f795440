// =============================================================================
// dsc_resolve_if.sv : accepted branch resolutions, one lane per thread
// =============================================================================

interface dsc_resolve_if;
  import dsc_pkg::*;

  logic [NumThreads-1:0]       valid;
  resolve_t [NumThreads-1:0]   res;

  modport replay(
      output valid,
      output res
  );

  modport listen(
      input valid,
      input res
  );
endinterface
