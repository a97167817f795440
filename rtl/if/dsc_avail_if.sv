// =============================================================================
// dsc_avail_if.sv : resources left per thread, for thread select
// =============================================================================

interface dsc_avail_if;
  import dsc_pkg::*;

  // Free tags per thread and class
  logic [NumThreads-1:0][7:0]                          int_free;
  logic [NumThreads-1:0][7:0]                          fp_free;

  // Free tags per thread and class once the repair heads are restored
  logic [NumThreads-1:0][7:0]                          int_free_repair;
  logic [NumThreads-1:0][7:0]                          fp_free_repair;

  // ROB rows in the shared pool, rows held, free slots in the tail row
  logic [RobRowWidth-1:0]                              rows_free;
  logic [NumThreads-1:0][RobRowWidth-1:0]              rows_used;
  logic [NumThreads-1:0][RobColWidth:0]                tail_slots;

  // Bank entries a thread can still take, after the other thread's share
  logic [NumBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] bank_free;
  logic [NumThreads-1:0][6:0]                          sched_used;

  // Bank entries a thread holds, and the bank of each lane in D
  logic [NumBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] bank_held;
  logic [BundleWidth-1:0][1:0]                         lane_bank;

  // LSQ credits
  logic [NumThreads-1:0][CreditWidth-1:0]              load_credits;
  logic [NumThreads-1:0][CreditWidth-1:0]              store_credits;

  modport free(
      output int_free,
      output fp_free,
      output int_free_repair,
      output fp_free_repair
  );

  modport disp(
      output rows_free,
      output rows_used,
      output tail_slots,
      output bank_free,
      output sched_used,
      output bank_held,
      output lane_bank,
      output load_credits,
      output store_credits
  );

  modport tsel(
      input int_free,
      input fp_free,
      input int_free_repair,
      input fp_free_repair,
      input rows_free,
      input rows_used,
      input tail_slots,
      input bank_free,
      input sched_used,
      input bank_held,
      input lane_bank,
      input load_credits,
      input store_credits
  );
endinterface
