// =============================================================================
// dsc_backend.sv : dispatch, scheduler and replay joined
// =============================================================================

module dsc_backend
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_rename_if.disp    rename_if,
    dsc_rob_if.disp       rob_if,
    dsc_capture_if.disp   capture_if,
    dsc_avail_if.disp     avail_if,
    dsc_flush_if.unit     flush_if,
    dsc_ctrl_if.unit      ctrl_if,
    dsc_resolve_if.replay resolve_if,
    dsc_poison_if         poison_if,
    dsc_event_if.sched    event_sched_if,
    dsc_event_if.replay   event_replay_if,

    // Issue ports: I0 I1 I2 I3 LD0 LD1 ST FP0 FP1
    output logic   [NumIssuePorts-1:0] iss_valid,
    output issue_t [NumIssuePorts-1:0] iss,

    // Poison bits resolved last cycle, acting this cycle
    output poison_t poison_clear,
    output poison_t poison_cancel,

    // Late wakeup
    input logic       [NumLateLanes-1:0] late_valid,
    input late_wake_t [NumLateLanes-1:0] late,

    // Load outcome
    input logic          [NumLoadPorts-1:0] ld_resp_valid,
    input load_outcome_e [NumLoadPorts-1:0] ld_resp,

    // Branch resolution
    input logic     [NumThreads-1:0] res_valid,
    input resolve_t [NumThreads-1:0] res,

    // LSQ allocation and credit return
    output logic       [BundleWidth-1:0]      lsq_alloc_valid,
    output lsq_alloc_t [BundleWidth-1:0]      lsq_alloc,
    input  logic       [ NumThreads-1:0][1:0] lsq_load_credit_return,
    input  logic       [ NumThreads-1:0]      lsq_store_credit_return
);

  // ===========================================================================
  // Interfaces between the three units
  // ===========================================================================

  dsc_sched_if sched_if ();
  dsc_wake_if wake_if ();

  // ===========================================================================
  // Units
  // ===========================================================================

  dsc_disp u_disp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rename_if              (rename_if),
      .rob_if                 (rob_if),
      .sched_if               (sched_if.disp),
      .wake_if                (wake_if.listen),
      .poison_if              (poison_if.listen),
      .capture_if             (capture_if),
      .avail_if               (avail_if),
      .flush_if               (flush_if),
      .lsq_alloc_valid        (lsq_alloc_valid),
      .lsq_alloc              (lsq_alloc),
      .lsq_load_credit_return (lsq_load_credit_return),
      .lsq_store_credit_return(lsq_store_credit_return)
  );

  dsc_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .sched_if  (sched_if.sched),
      .wake_if   (wake_if.sched),
      .poison_if (poison_if.sched),
      .flush_if  (flush_if),
      .event_if  (event_sched_if),
      .iss_valid (iss_valid),
      .iss       (iss),
      .late_valid(late_valid),
      .late      (late)
  );

  dsc_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .poison_if    (poison_if.replay),
      .resolve_if   (resolve_if),
      .flush_if     (flush_if),
      .ctrl_if      (ctrl_if),
      .event_if     (event_replay_if),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp      (ld_resp),
      .res_valid    (res_valid),
      .res          (res),
      .poison_clear (poison_clear),
      .poison_cancel(poison_cancel)
  );

endmodule
