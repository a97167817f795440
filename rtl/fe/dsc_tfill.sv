// =============================================================================
// dsc_tfill.sv : trace build from retired decode-path uops
// =============================================================================

module dsc_tfill
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_capture_if.tfill  capture_if,
    dsc_commit_if.listen  commit_if,
    dsc_flush_if.unit     flush_if,
    dsc_resolve_if.listen resolve_if,
    dsc_ctrl_if.unit      ctrl_if,
    dsc_fill_if.tfill     fill_if,

    // Install notice
    output logic                           fill_valid,
    output thread_t                        fill_thread,
    output pc_t                            fill_pc,
    output ctx_t                           fill_ctx,
    output logic    [                 1:0] fill_branches,
    output logic    [TraceMaxBranches-1:0] fill_dirs,
    output logic    [                 4:0] fill_count,
    output pc_t                            fill_next_pc
);

  localparam int CaptureDepth = 48;

  logic     [NumThreads-1:0] head_valid;
  logic     [NumThreads-1:0] head_valid_next;
  capture_t [NumThreads-1:0] head_entry;
  uop_t     [NumThreads-1:0] head_uop;
  logic     [NumThreads-1:0] head_start;
  logic     [NumThreads-1:0] head_end;
  ctx_t     [NumThreads-1:0] head_ctx;
  logic     [NumThreads-1:0] head_bad;
  logic     [NumThreads-1:0] pop;
  logic     [NumThreads-1:0] holding;
  logic                      encoding;
  logic                      discard;

  // A disabled trace path keeps nothing, like an invalidate
  assign discard = flush_if.invalidate || !ctrl_if.trace_en;

  // ===========================================================================
  // Capture buffers
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_buffer
    logic                      capture_valid;
    logic    [CommitWidth-1:0] commit_valid;
    rob_id_t [CommitWidth-1:0] commit_rob_id;

    assign capture_valid = capture_if.valid && (capture_if.thread == thread_t'(t));
    assign commit_valid  = (commit_if.thread == thread_t'(t)) ? commit_if.valid : '0;

    for (genvar k = 0; k < CommitWidth; k++) begin : g_commit
      assign commit_rob_id[k] = commit_if.lane[k].rob_id;
    end

    dsc_tfill_buffer #(
        .Depth(CaptureDepth)
    ) u_buffer (
        .clk             (clk),
        .rst_n           (rst_n),
        .enable          (ctrl_if.fill_clock_en),
        .capture_valid   (capture_valid),
        .capture_ctx     (capture_if.ctx),
        .capture_lanes   (capture_if.lane_valid),
        .capture_lane    (capture_if.lane),
        .commit_valid    (commit_valid),
        .commit_rob_id   (commit_rob_id),
        .flush_valid     (flush_if.valid[t]),
        .flush_all       (flush_if.all[t]),
        .flush_age       (flush_if.age[t]),
        .mispredict_valid(resolve_if.valid[t] && resolve_if.res[t].mispredict),
        .mispredict_age  (resolve_if.res[t].age),
        .invalidate      (discard),
        .head_valid      (head_valid[t]),
        .head_valid_next (head_valid_next[t]),
        .head_entry      (head_entry[t]),
        .head_ctx        (head_ctx[t]),
        .head_bad        (head_bad[t]),
        .pop             (pop[t]),
        .holding         (holding[t])
    );

    assign head_uop[t]   = head_entry[t].uop;
    assign head_start[t] = head_entry[t].block_start;
    assign head_end[t]   = head_entry[t].block_end;
  end

  assign fill_if.busy = rst_n && ((holding != '0) || encoding);

  // ===========================================================================
  // Encoder
  // ===========================================================================

  dsc_tfill_encode u_encode (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (ctrl_if.fill_clock_en),
      .invalidate   (flush_if.invalidate),
      .trace_en     (ctrl_if.trace_en),
      .head_valid   (head_valid),
      .head_valid_next(head_valid_next),
      .head_uop     (head_uop),
      .head_start   (head_start),
      .head_end     (head_end),
      .head_ctx     (head_ctx),
      .head_bad     (head_bad),
      .pop          (pop),
      .active       (encoding),
      .fill_if      (fill_if),
      .fill_valid   (fill_valid),
      .fill_thread  (fill_thread),
      .fill_pc      (fill_pc),
      .fill_ctx     (fill_ctx),
      .fill_branches(fill_branches),
      .fill_dirs    (fill_dirs),
      .fill_count   (fill_count),
      .fill_next_pc (fill_next_pc)
  );

endmodule
