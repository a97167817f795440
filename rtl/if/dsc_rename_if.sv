// =============================================================================
// dsc_rename_if.sv : renamed bundle, R3 to dispatch
// =============================================================================

interface dsc_rename_if;
  import dsc_pkg::*;

  logic                          valid;
  thread_t                       thread;
  logic                          trace;
  ctx_t                          ctx;
  logic [BundleWidth-1:0]        lane_valid;
  ren_uop_t [BundleWidth-1:0]    lane;
  logic [BundleWidth-1:0]        block_start;
  logic [BundleWidth-1:0]        block_end;

  modport rat(
      output valid,
      output thread,
      output trace,
      output ctx,
      output lane_valid,
      output lane,
      output block_start,
      output block_end
  );

  modport disp(
      input valid,
      input thread,
      input trace,
      input ctx,
      input lane_valid,
      input lane,
      input block_start,
      input block_end
  );
endinterface
