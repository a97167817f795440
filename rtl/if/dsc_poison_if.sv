// =============================================================================
// dsc_poison_if.sv : load poison bits, clear and cancel
// =============================================================================

interface dsc_poison_if;
  import dsc_pkg::*;

  // Loads selected this cycle on LD0 and LD1
  logic [NumLoadPorts-1:0]               load_select;
  thread_t [NumLoadPorts-1:0]            load_thread;
  age_t [NumLoadPorts-1:0]               load_age;

  // Free bits offered to this cycle's loads
  logic [NumLoadPorts-1:0]               bit_ready;
  poison_id_t [NumLoadPorts-1:0]         bit_id;

  // Bits resolved last cycle, acting this cycle
  poison_t                               clear;
  poison_t                               cancel;

  // Threads that lose select this window
  logic [NumThreads-1:0]                 demote;

  modport sched(
      output load_select,
      output load_thread,
      output load_age,
      input  bit_ready,
      input  bit_id,
      input  clear,
      input  cancel,
      input  demote
  );

  modport replay(
      input  load_select,
      input  load_thread,
      input  load_age,
      output bit_ready,
      output bit_id,
      output clear,
      output cancel,
      output demote
  );

  modport listen(
      input clear,
      input cancel
  );
endinterface
