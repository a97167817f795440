// =============================================================================
// dsc_sched_if.sv : dispatch writes into the scheduler banks
// =============================================================================

interface dsc_sched_if;
  import dsc_pkg::*;

  // One write lane per bundle lane, steered to a bank
  logic [BundleWidth-1:0]                        valid;
  logic [BundleWidth-1:0][1:0]                   bank;
  sched_write_t [BundleWidth-1:0]                entry;

  // Entries held per bank and thread
  logic [NumBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] count;

  modport disp(
      output valid,
      output bank,
      output entry,
      input  count
  );

  modport sched(
      input  valid,
      input  bank,
      input  entry,
      output count
  );
endinterface
