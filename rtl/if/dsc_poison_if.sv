// =============================================================================
// dsc_poison_if.sv : load poison bits, clear and cancel
// =============================================================================

interface dsc_poison_if;
  import dsc_pkg::*;

  // Loads selected this cycle on LD0 and LD1
  logic [NumLoadPorts-1:0]               load_select;
  thread_t [NumLoadPorts-1:0]            load_thread;
  age_t [NumLoadPorts-1:0]               load_age;
  poison_t [NumLoadPorts-1:0]            load_poison;

  // Free bits offered to this cycle's loads
  logic [NumLoadPorts-1:0]               bit_ready;
  poison_id_t [NumLoadPorts-1:0]         bit_id;

  // Bits resolved last cycle, acting this cycle
  poison_t                               clear;
  poison_t                               cancel;

  // Cancelled bits of loads that missed, the rest of cancel conflicted
  poison_t                               miss;

  // The same masks and demotion one cycle ahead, registered by each bank
  poison_t                               clear_next;
  poison_t                               cancel_next;
  poison_t                               miss_next;
  logic [NumThreads-1:0]                 demote_next;

  // Threads that lose select this window
  logic [NumThreads-1:0]                 demote;

  modport sched(
      output load_select,
      output load_thread,
      output load_age,
      output load_poison,
      input  bit_ready,
      input  bit_id,
      input  clear,
      input  cancel,
      input  miss,
      input  demote,
      input  clear_next,
      input  cancel_next,
      input  miss_next,
      input  demote_next
  );

  modport replay(
      input  load_select,
      input  load_thread,
      input  load_age,
      input  load_poison,
      output bit_ready,
      output bit_id,
      output clear,
      output cancel,
      output miss,
      output demote,
      output clear_next,
      output cancel_next,
      output miss_next,
      output demote_next
  );

  modport listen(
      input clear,
      input cancel
  );
endinterface
