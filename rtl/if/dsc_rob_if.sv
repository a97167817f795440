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

  modport disp(
      output valid,
      output thread,
      output lane_valid,
      output entry,
      output new_row_valid,
      output new_row,
      input  row_release
  );

  modport rob(
      input  valid,
      input  thread,
      input  lane_valid,
      input  entry,
      input  new_row_valid,
      input  new_row,
      output row_release
  );
endinterface
