// =============================================================================
// dsc_alloc_if.sv : free-list pops in R1
// =============================================================================

interface dsc_alloc_if;
  import dsc_pkg::*;

  logic                                pop;
  thread_t                             thread;
  logic [2:0]                          int_count;
  logic [2:0]                          fp_count;

  // Next tags at each list head, valid before the pop
  ptag_t [NumThreads-1:0][BundleWidth-1:0] int_tag;
  ptag_t [NumThreads-1:0][BundleWidth-1:0] fp_tag;

  modport rat(
      output pop,
      output thread,
      output int_count,
      output fp_count,
      input  int_tag,
      input  fp_tag
  );

  modport free(
      input  pop,
      input  thread,
      input  int_count,
      input  fp_count,
      output int_tag,
      output fp_tag
  );
endinterface
