// =============================================================================
// dsc_event_if.sv : per-thread event counts for the counters
// =============================================================================

interface dsc_event_if;
  import dsc_pkg::*;

  // Rename, counted as bundles enter R1
  logic [NumThreads-1:0][2:0]      renamed;
  logic [NumThreads-1:0][2:0]      trace_renamed;
  logic [NumThreads-1:0][3:0]      map_reads;

  // Trace lookups and hits
  logic [NumThreads-1:0]           lookup;
  logic [NumThreads-1:0]           hit;

  // Enabled wakeup comparators this cycle
  logic [NumThreads-1:0][8:0]      comparators;

  // Loads replayed by a cancel
  logic [NumThreads-1:0][1:0]      replays;

  // Repair and walk
  logic [NumThreads-1:0]           repair;
  logic [NumThreads-1:0]           walk;
  logic [NumThreads-1:0]           walk_busy;

  // Commit
  logic [NumThreads-1:0][2:0]      commits;

  // Scheduler banks with their clock gated, and trace-cache ways with their macros enabled
  logic [NumBanks-1:0]             bank_gated;
  logic [TcWays-1:0]               way_enable;

  modport tsel(output renamed, output trace_renamed);
  modport rat(output map_reads);
  modport tc(output lookup, output hit, output way_enable);
  modport sched(output comparators, output bank_gated);
  modport replay(output replays);
  modport ckpt(output repair, output walk, output walk_busy);
  modport rob(output commits);

  modport pm(
      input renamed,
      input trace_renamed,
      input map_reads,
      input lookup,
      input hit,
      input comparators,
      input replays,
      input repair,
      input walk,
      input walk_busy,
      input commits,
      input bank_gated,
      input way_enable
  );
endinterface
