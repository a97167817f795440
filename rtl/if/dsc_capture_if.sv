// =============================================================================
// dsc_capture_if.sv : dispatched decode-path uops for trace build
// =============================================================================

interface dsc_capture_if;
  import dsc_pkg::*;

  logic                            valid;
  thread_t                         thread;
  ctx_t                            ctx;
  logic [BundleWidth-1:0]          lane_valid;
  capture_t [BundleWidth-1:0]      lane;

  modport disp(
      output valid,
      output thread,
      output ctx,
      output lane_valid,
      output lane
  );

  modport tfill(
      input valid,
      input thread,
      input ctx,
      input lane_valid,
      input lane
  );

  modport mon(
      input valid,
      input thread
  );
endinterface
