// =============================================================================
// dsc_flush_if.sv : per-thread flush and trace invalidate
// =============================================================================

interface dsc_flush_if;
  import dsc_pkg::*;

  // Squash every uop of the thread at or younger than age, or all of them
  logic [NumThreads-1:0]       valid;
  logic [NumThreads-1:0]       all;
  age_t [NumThreads-1:0]       age;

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
      input age,
      input branch_id,
      input invalidate,
      input arch_map,
      input oldest_valid,
      input oldest_age
  );
endinterface
