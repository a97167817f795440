// =============================================================================
// dsc_sched_if.sv : dispatch writes into the scheduler banks
// =============================================================================

interface dsc_sched_if;
  import dsc_pkg::*;

  // One write lane per bundle lane, steered to a bank
  logic [BundleWidth-1:0]                        valid;
  logic [BundleWidth-1:0][1:0]                   bank;
  sched_write_t [BundleWidth-1:0]                entry;

  // Sources that a bus of the write cycle may wake: present and not produced by an older lane
  logic [BundleWidth-1:0][NumSrcs-1:0]                    src_open;

  // Lanes of the bundle in R3, which the banks place among their free entries: those of a
  // fixed bank, the ALU lanes, and the number of ALU lanes that go to bank 0 (one-hot)
  logic [NumBanks-1:0][BundleWidth-1:0]          next_fixed;
  logic [BundleWidth-1:0]                        next_alu;
  logic [BundleWidth:0]                          next_split;

  // Entries held per bank and thread
  logic [NumBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] count;

  modport disp(
      output valid,
      output bank,
      output entry,
      output src_open,
      output next_fixed,
      output next_alu,
      output next_split,
      input  count
  );

  modport sched(
      input  valid,
      input  bank,
      input  entry,
      input  src_open,
      input  next_fixed,
      input  next_alu,
      input  next_split,
      output count
  );
endinterface
