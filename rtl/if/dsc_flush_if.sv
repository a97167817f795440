// =============================================================================
// dsc_flush_if.sv : per-thread flush and trace invalidate
// =============================================================================

interface dsc_flush_if;
  import dsc_pkg::*;

  // Squash every uop of the thread at or younger than age, or all of them
  logic [NumThreads-1:0]       valid;
  logic [NumThreads-1:0]       all;
  age_t [NumThreads-1:0]       age;

  // The same flushes without the one that rst_n shows, for hints whose
  // registers reset clears, so that the reset input stays off their paths
  logic [NumThreads-1:0]       squash;

  // Mispredicted branch of a partial flush, the last uop kept
  rob_id_t [NumThreads-1:0]    branch_id;

  // fence.i or sfence.vma committed
  logic                        invalidate;

  // Architectural maps, loaded into the speculative map on a full flush
  map_t [NumThreads-1:0]       arch_map;

  // Oldest uncommitted uop per thread, for serializing issue
  logic [NumThreads-1:0]       oldest_valid;
  age_t [NumThreads-1:0]       oldest_age;

  modport rob(
      output valid,
      output all,
      output squash,
      output age,
      output branch_id,
      output invalidate,
      output arch_map,
      output oldest_valid,
      output oldest_age
  );

  modport unit(
      input valid,
      input all,
      input squash,
      input age,
      input branch_id,
      input invalidate,
      input arch_map,
      input oldest_valid,
      input oldest_age
  );
endinterface
