// =============================================================================
// dsc_top.sv : engine top level with flat ports
// =============================================================================

module dsc_top
  import dsc_pkg::*;
(
    // Clock and resets
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   presetn,

    // APB slave, 32-bit, no wait states
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic [ApbAddrWidth-1:0]                paddr,
    input  logic [ApbDataWidth-1:0]                pwdata,
    output logic [ApbDataWidth-1:0]                prdata,
    output logic                                   pready,
    output logic                                   pslverr,

`ifndef DSC_LITE
    // Trace request, taken when treq_valid and treq_ready[treq_thread] (F1)
    input  logic                                   treq_valid,
    input  thread_t                                treq_thread,
    input  pc_t                                    treq_pc,
    input  logic [TraceMaxBranches-1:0]            treq_dirs,
    input  fetch_id_t                              treq_fetch_id,
    input  ctx_t                                   treq_ctx,
    output logic [NumThreads-1:0]                  treq_ready,

    // Trace response, one cycle after the request is taken (F2)
    output logic                                   tresp_valid,
    output thread_t                                tresp_thread,
    output logic                                   tresp_hit,
    output logic [1:0]                             tresp_branches,
    output logic                                   tresp_indirect,
    output logic [4:0]                             tresp_count,
    output pc_t                                    tresp_next_pc,
    output fetch_id_t                              tresp_fetch_id,

    // Install notices
    output logic                                   fill_valid,
    output thread_t                                fill_thread,
    output pc_t                                    fill_pc,
    output ctx_t                                   fill_ctx,
    output logic [1:0]                             fill_branches,
    output logic [TraceMaxBranches-1:0]            fill_dirs,
    output logic [4:0]                             fill_count,
    output pc_t                                    fill_next_pc,
`endif

    // Decode group: lanes 0..n-1 valid, one thread, taken when dec_ready[dec_thread]
    input  logic [DecodeWidth-1:0]                 dec_valid,
    input  thread_t                                dec_thread,
    input  ctx_t                                   dec_ctx,
    input  uop_t [DecodeWidth-1:0]                 dec_uop,
    input  fetch_id_t [DecodeWidth-1:0]            dec_fetch_id,
    input  logic [DecodeWidth-1:0]                 dec_block_start,
    input  logic [DecodeWidth-1:0]                 dec_block_end,
    output logic [NumThreads-1:0]                  dec_ready,
    output logic [NumThreads-1:0]                  dec_enable,

    // Issue ports: I0 I1 I2 I3 LD0 LD1 ST FP0 FP1
    output logic [NumIssuePorts-1:0]               iss_valid,
    output issue_t [NumIssuePorts-1:0]             iss,

    // Poison bits resolved last cycle, acting this cycle
    output poison_t                                poison_clear,
    output poison_t                                poison_cancel,

    // Late wakeup (divides, FP divide and square root, missed loads)
    input  logic [NumLateLanes-1:0]                late_valid,
    input  late_wake_t [NumLateLanes-1:0]          late,

    // Completion: one lane per issue port, then two late lanes, then two LSQ lanes
    input  logic [NumCompLanes-1:0]                comp_valid,
    input  complete_t [NumCompLanes-1:0]           comp,

    // Branch resolution, one lane per thread
    input  logic [NumThreads-1:0]                  res_valid,
    input  resolve_t [NumThreads-1:0]              res,

    // Load outcome: lane k answers the load issued on LDk five cycles earlier
    input  logic [NumLoadPorts-1:0]                ld_resp_valid,
    input  load_outcome_e [NumLoadPorts-1:0]       ld_resp,

    // LSQ allocation and credit return
    output logic [BundleWidth-1:0]                 lsq_alloc_valid,
    output lsq_alloc_t [BundleWidth-1:0]           lsq_alloc,
    input  logic [NumThreads-1:0][1:0]             lsq_load_credit_return,
    input  logic [NumThreads-1:0]                  lsq_store_credit_return,

    // Commit, one thread a cycle
    output logic [CommitWidth-1:0]                 commit_valid,
    output thread_t                                commit_thread,
    output commit_t [CommitWidth-1:0]              commit,

    // Trap and flush
    output logic                                   trap_valid,
    output trap_t                                  trap,
    output logic [NumThreads-1:0]                  flush_valid,
    output logic [NumThreads-1:0]                  flush_all,
    output age_t [NumThreads-1:0]                  flush_age,
    output pc_t [NumThreads-1:0]                   flush_pc
);

  // ===========================================================================
  // Links between units
  // ===========================================================================

  dsc_line_if    line_link ();
  dsc_fill_if    fill_link ();
  dsc_bundle_if  bundle_link ();
  dsc_rename_if  rename_link ();
  dsc_release_if release_link ();
  dsc_flush_if   flush_link ();
  dsc_walk_if    walk_link ();
  dsc_avail_if   avail_link ();
  dsc_resolve_if resolve_link ();
  dsc_rob_if     rob_link ();
  dsc_capture_if capture_link ();
  dsc_commit_if  commit_link ();
  dsc_ctrl_if    ctrl_link ();
  dsc_event_if   event_link ();
  dsc_poison_if  poison_link ();

  logic [NumThreads-1:0] rename_hold;
  logic                  lookup_seen;

  // ===========================================================================
  // Front end
  // ===========================================================================

`ifndef DSC_LITE
  dsc_tc u_tc (
      .clk           (clk),
      .rst_n         (rst_n),
      .treq_valid    (treq_valid),
      .treq_thread   (treq_thread),
      .treq_pc       (treq_pc),
      .treq_dirs     (treq_dirs),
      .treq_fetch_id (treq_fetch_id),
      .treq_ctx      (treq_ctx),
      .treq_ready    (treq_ready),
      .tresp_valid   (tresp_valid),
      .tresp_thread  (tresp_thread),
      .tresp_hit     (tresp_hit),
      .tresp_branches(tresp_branches),
      .tresp_indirect(tresp_indirect),
      .tresp_count   (tresp_count),
      .tresp_next_pc (tresp_next_pc),
      .tresp_fetch_id(tresp_fetch_id),
      .line_if       (line_link),
      .fill_if       (fill_link),
      .flush_if      (flush_link),
      .resolve_if    (resolve_link),
      .ctrl_if       (ctrl_link),
      .event_if      (event_link)
  );

  dsc_tfill u_tfill (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_if   (capture_link),
      .commit_if    (commit_link),
      .flush_if     (flush_link),
      .resolve_if   (resolve_link),
      .ctrl_if      (ctrl_link),
      .fill_if      (fill_link),
      .fill_valid   (fill_valid),
      .fill_thread  (fill_thread),
      .fill_pc      (fill_pc),
      .fill_ctx     (fill_ctx),
      .fill_branches(fill_branches),
      .fill_dirs    (fill_dirs),
      .fill_count   (fill_count),
      .fill_next_pc (fill_next_pc)
  );

  assign lookup_seen = treq_valid;
`else
  // No trace path: the queue sees no lines and the fill side stays idle
  assign line_link.valid     = 1'b0;
  assign line_link.thread    = '0;
  assign line_link.line      = '0;
  assign line_link.fetch_id  = '0;
  assign line_link.ctx       = '0;
  assign fill_link.valid     = 1'b0;
  assign fill_link.busy      = 1'b0;
  assign fill_link.ready     = 1'b0;
  assign fill_link.resident  = 1'b0;
  assign fill_link.set       = '0;
  assign fill_link.tag       = '0;
  assign fill_link.line      = '0;
  assign event_link.lookup   = '0;
  assign event_link.hit      = '0;
  assign event_link.way_enable = '0;
  assign lookup_seen         = 1'b0;
`endif

  dsc_tsel u_tsel (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_valid      (dec_valid),
      .dec_thread     (dec_thread),
      .dec_ctx        (dec_ctx),
      .dec_uop        (dec_uop),
      .dec_fetch_id   (dec_fetch_id),
      .dec_block_start(dec_block_start),
      .dec_block_end  (dec_block_end),
      .dec_ready      (dec_ready),
      .rename_hold    (rename_hold),
      .line_if        (line_link),
      .bundle_if      (bundle_link),
      .rename_if      (rename_link),
      .flush_if       (flush_link),
      .resolve_if     (resolve_link),
      .avail_if       (avail_link),
      .ctrl_if        (ctrl_link),
      .event_if       (event_link)
  );

  // ===========================================================================
  // Rename
  // ===========================================================================

  dsc_rename u_rename (
      .clk        (clk),
      .rst_n      (rst_n),
      .bundle     (bundle_link),
      .rename     (rename_link),
      .releases   (release_link),
      .flush      (flush_link),
      .resolve    (resolve_link),
      .walk       (walk_link),
      .avail      (avail_link),
      .hold       (rename_hold),
      .map_events (event_link),
      .ckpt_events(event_link)
  );

  // ===========================================================================
  // Dispatch, scheduler and replay
  // ===========================================================================

  dsc_backend u_backend (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rename_if              (rename_link),
      .rob_if                 (rob_link),
      .capture_if             (capture_link),
      .avail_if               (avail_link),
      .flush_if               (flush_link),
      .ctrl_if                (ctrl_link),
      .resolve_if             (resolve_link),
      .poison_if              (poison_link),
      .event_sched_if         (event_link),
      .event_replay_if        (event_link),
      .iss_valid              (iss_valid),
      .iss                    (iss),
      .poison_clear           (poison_clear),
      .poison_cancel          (poison_cancel),
      .late_valid             (late_valid),
      .late                   (late),
      .ld_resp_valid          (ld_resp_valid),
      .ld_resp                (ld_resp),
      .res_valid              (res_valid),
      .res                    (res),
      .lsq_alloc_valid        (lsq_alloc_valid),
      .lsq_alloc              (lsq_alloc),
      .lsq_load_credit_return (lsq_load_credit_return),
      .lsq_store_credit_return(lsq_store_credit_return)
  );

  // ===========================================================================
  // Reorder buffer and commit
  // ===========================================================================

  dsc_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .dispatch     (rob_link),
      .free_list    (release_link),
      .flush        (flush_link),
      .walk         (walk_link),
      .retire       (commit_link),
      .resolve      (resolve_link),
      .poison       (poison_link),
      .events       (event_link),
      .comp_valid   (comp_valid),
      .comp         (comp),
      .late_valid   (late_valid),
      .late         (late),
      .commit_valid (commit_valid),
      .commit_thread(commit_thread),
      .commit       (commit),
      .trap_valid   (trap_valid),
      .trap         (trap),
      .flush_valid  (flush_valid),
      .flush_all    (flush_all),
      .flush_age    (flush_age),
      .flush_pc     (flush_pc)
  );

  // ===========================================================================
  // Registers, counters and power enables
  // ===========================================================================

  dsc_pm u_pm (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .treq_valid(lookup_seen),
      .flush     (flush_link),
      .retire    (commit_link),
      .capture   (capture_link),
      .fill      (fill_link),
      .events    (event_link),
      .ctrl      (ctrl_link),
      .dec_enable(dec_enable)
  );

endmodule
