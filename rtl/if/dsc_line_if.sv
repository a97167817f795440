// =============================================================================
// dsc_line_if.sv : trace line delivery, F2 to the uop queue
// =============================================================================

interface dsc_line_if;
  import dsc_pkg::*;

  // Line out of F2
  logic                        valid;
  thread_t                     thread;
  tline_t                      line;
  fetch_id_t                   fetch_id;
  ctx_t                        ctx;

  // Free queue entries per thread, in whole lines
  logic [NumThreads-1:0][1:0]  lines_free;

  // A decode block ended in the queue (clears the outstanding miss)
  logic [NumThreads-1:0]       block_done;

  modport tc(
      output valid,
      output thread,
      output line,
      output fetch_id,
      output ctx,
      input  lines_free,
      input  block_done
  );

  modport tsel(
      input  valid,
      input  thread,
      input  line,
      input  fetch_id,
      input  ctx,
      output lines_free,
      output block_done
  );

  modport mon(
      input valid,
      input thread,
      input line,
      input fetch_id,
      input ctx,
      input lines_free,
      input block_done
  );
endinterface
