// =============================================================================
// dsc_rob_if.sv : ROB allocation and row release
// =============================================================================

interface dsc_rob_if;
  import dsc_pkg::*;

  // Entries written at dispatch
  logic                            valid;
  thread_t                         thread;
  logic [BundleWidth-1:0]          lane_valid;
  rob_write_t [BundleWidth-1:0]    entry;

  // Rows appended to the thread's list, in program order
  logic [1:0]                      new_row_valid;
  logic [1:0][RobRowWidth-1:0]     new_row;

  // Rows returned to the shared pool this cycle
  logic [RobRows-1:0]              row_release;

  // Oldest uncommitted uop per thread, for serializing issue
  logic [NumThreads-1:0]           head_valid;
  age_t [NumThreads-1:0]           head_age;

  // Occupancy per thread, rows held and uops not yet committed
  logic [NumThreads-1:0][RobRowWidth-1:0] rows_held;
  logic [NumThreads-1:0][7:0]      uops_held;

  modport disp(
      output valid,
      output thread,
      output lane_valid,
      output entry,
      output new_row_valid,
      output new_row,
      input  row_release,
      input  rows_held,
      input  uops_held
  );

  modport rob(
      input  valid,
      input  thread,
      input  lane_valid,
      input  entry,
      input  new_row_valid,
      input  new_row,
      output row_release,
      output rows_held,
      output uops_held,
      output head_valid,
      output head_age
  );
endinterface
