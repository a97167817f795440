// =============================================================================
// dsc_head_if.sv : free-list heads, snapshot and restore
// =============================================================================

interface dsc_head_if;
  import dsc_pkg::*;

  heads_t [NumThreads-1:0]     head;

  logic [NumThreads-1:0]       restore;
  heads_t [NumThreads-1:0]     restore_head;

  // Heads of the checkpoint named in the cycle before, as a repair restores them
  heads_t [NumThreads-1:0]     repair_head;

  modport free(
      output head,
      input  restore,
      input  restore_head,
      input  repair_head
  );

  modport ckpt(
      input  head,
      output restore,
      output restore_head,
      output repair_head
  );
endinterface
