// =============================================================================
// dsc_wake_if.sv : tag broadcast buses
// =============================================================================

interface dsc_wake_if;
  import dsc_pkg::*;

  // Issue-port buses first, then the late-wakeup lanes
  logic [NumWakeBuses-1:0]     valid;
  ptag_t [NumWakeBuses-1:0]    tag;
  poison_t [NumWakeBuses-1:0]  poison;

  modport sched(
      output valid,
      output tag,
      output poison
  );

  modport listen(
      input valid,
      input tag,
      input poison
  );
endinterface
