// =============================================================================
// dsc_ckpt_if.sv : checkpoint capture and map restore
// =============================================================================

interface dsc_ckpt_if;
  import dsc_pkg::*;

  // Capture in R1, up to two trace starts of the bundle's thread. The maps
  // of the starts follow one cycle later.
  map_t [1:0]                          snap;
  ptag_ref_t [BundleWidth-1:0]         new_tag;

  // Checkpoint reference per R1 lane
  ckpt_ref_t [BundleWidth-1:0]         lane_ckpt;

  // Restore at the end of repair cycle 1, per thread
  logic [NumThreads-1:0]               restore;
  map_t [NumThreads-1:0]               restore_map;

  // Walk writes, one thread a cycle
  logic                                walk;
  thread_t                             walk_thread;
  map_write_t [WalkWidth-1:0]          walk_write;

  // Rename of this thread must wait (repair or walk in progress)
  logic [NumThreads-1:0]               hold;

  modport rat(
      output snap,
      output new_tag,
      input  lane_ckpt,
      input  restore,
      input  restore_map,
      input  walk,
      input  walk_thread,
      input  walk_write,
      input  hold
  );

  modport ckpt(
      input  snap,
      input  new_tag,
      output lane_ckpt,
      output restore,
      output restore_map,
      output walk,
      output walk_thread,
      output walk_write,
      output hold
  );
endinterface
