// =============================================================================
// dsc_walk_if.sv : ROB walk for repair without a checkpoint
// =============================================================================

interface dsc_walk_if;
  import dsc_pkg::*;

  // Walk request, oldest uncommitted uop up to and including the branch
  logic                            start;
  thread_t                         thread;
  rob_id_t                         last;

  // Entries read this cycle, oldest first
  logic [WalkWidth-1:0]            lane_valid;
  map_write_t [WalkWidth-1:0]      lane;
  logic                            done;

  // Checkpoints named by unresolved branches among the entries read
  logic [CkptsPerThread-1:0]       keep;

  // Commit heads after this cycle's commits, where a walk starts
  heads_t [NumThreads-1:0]         commit_head;

  // Commit of the walking thread is paused
  logic [NumThreads-1:0]           pause;

  modport ckpt(
      output start,
      output thread,
      output last,
      output pause,
      input  lane_valid,
      input  lane,
      input  done,
      input  keep,
      input  commit_head
  );

  modport rob(
      input  start,
      input  thread,
      input  last,
      input  pause,
      output lane_valid,
      output lane,
      output done,
      output keep,
      output commit_head
  );
endinterface
