// =============================================================================
// dsc_ctrl_if.sv : register fields driven by the power manager
// =============================================================================

interface dsc_ctrl_if;
  import dsc_pkg::*;

  logic                                trace_en;
  logic [NumThreads-1:0]               thread_en;
  logic                                policy_rr;
  logic [NumThreads-1:0][RobRowWidth-1:0] rob_cap;
  logic [NumThreads-1:0][6:0]          sched_cap;
  logic [15:0]                         replay_threshold;
  logic [15:0]                         replay_window;
  logic [7:0]                          decode_hysteresis;

  // Decode enable per thread, also a top-level output
  logic [NumThreads-1:0]               decode_en;

  // Trace-cache tag and fill clock enables
  logic                                tc_clock_en;
  logic                                fill_clock_en;

  modport pm(
      output trace_en,
      output thread_en,
      output policy_rr,
      output rob_cap,
      output sched_cap,
      output replay_threshold,
      output replay_window,
      output decode_hysteresis,
      output decode_en,
      output tc_clock_en,
      output fill_clock_en
  );

  modport unit(
      input trace_en,
      input thread_en,
      input policy_rr,
      input rob_cap,
      input sched_cap,
      input replay_threshold,
      input replay_window,
      input decode_hysteresis,
      input decode_en,
      input tc_clock_en,
      input fill_clock_en
  );
endinterface
