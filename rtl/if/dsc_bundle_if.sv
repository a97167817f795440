// =============================================================================
// dsc_bundle_if.sv : rename bundle, thread select to R1
// =============================================================================

interface dsc_bundle_if;
  import dsc_pkg::*;

  logic                              valid;
  thread_t                           thread;
  logic                              trace;
  ctx_t                              ctx;
  bundle_lane_t [BundleWidth-1:0]    lane;

  // Destinations per class, for the free-list pop
  logic [2:0]                        int_dsts;
  logic [2:0]                        fp_dsts;

  modport tsel(
      output valid,
      output thread,
      output trace,
      output ctx,
      output lane,
      output int_dsts,
      output fp_dsts
  );

  modport rename(
      input valid,
      input thread,
      input trace,
      input ctx,
      input lane,
      input int_dsts,
      input fp_dsts
  );
endinterface
