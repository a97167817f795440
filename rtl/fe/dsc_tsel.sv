// =============================================================================
// dsc_tsel.sv : uop queues, thread select and bundle formation
// =============================================================================

module dsc_tsel
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decode group
    input  logic      [DecodeWidth-1:0] dec_valid,
    input  thread_t                     dec_thread,
    input  ctx_t                        dec_ctx,
    input  uop_t      [DecodeWidth-1:0] dec_uop,
    input  fetch_id_t [DecodeWidth-1:0] dec_fetch_id,
    input  logic      [DecodeWidth-1:0] dec_block_start,
    input  logic      [DecodeWidth-1:0] dec_block_end,
    output logic      [ NumThreads-1:0] dec_ready,

    // Rename of the thread waits for repair or walk
    input logic [NumThreads-1:0] rename_hold,

    dsc_line_if.tsel      line_if,
    dsc_bundle_if.tsel    bundle_if,
    dsc_rename_if.tsel    rename_if,
    dsc_flush_if.unit     flush_if,
    dsc_resolve_if.early  resolve_if,
    dsc_avail_if.tsel     avail_if,
    dsc_ctrl_if.unit      ctrl_if,
    dsc_event_if.tsel     event_if
);

  // ===========================================================================
  // Flush, redirect and decode port
  // ===========================================================================

  logic [NumThreads-1:0]      redirect;
  logic [NumThreads-1:0]      checkpointed;
  logic [NumThreads-1:0]      clear;
  logic [NumThreads-1:0]      line_drop;
  logic [NumThreads-1:0]      line_for;
  logic [NumThreads-1:0][1:0] lines_free;
  logic                       dec_take;

  // Every bundle of a redirected thread from R1 to the cycle after D is younger
  // than the branch, so the redirect drops them from the counts a cycle before
  // the partial flush squashes them, and the first correct-path bundle fits in
  // repair cycle 1
  for (genvar t = 0; t < NumThreads; t++) begin : g_port
    assign redirect[t] = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict;
    assign checkpointed[t] = resolve_if.early_res[t].ckpt.valid;
    assign clear[t] = flush_if.valid[t] || redirect[t];
    assign line_drop[t] = redirect[t] || (flush_if.valid[t] && flush_if.all[t]);
    assign line_for[t] = line_if.valid && (line_if.thread == thread_t'(t));

    // Room for a whole group beyond a line arriving from F2
    assign dec_ready[t] = rst_n && !clear[t] && (lines_free[t] > {1'b0, line_for[t]});

    assign line_if.lines_free[t] = lines_free[t];
    assign line_if.block_done[t] = dec_take && (dec_thread == thread_t'(t))
        && ((dec_valid & dec_block_end) != '0);
  end

  assign dec_take   = (dec_valid != '0) && dec_ready[dec_thread];

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic         [NumThreads-1:0]                  cand_valid;
  logic         [NumThreads-1:0]                  cand_trace;
  ctx_t         [NumThreads-1:0]                  cand_ctx;
  logic         [NumThreads-1:0][            2:0] cand_count;
  bundle_lane_t [NumThreads-1:0][BundleWidth-1:0] cand_lane;
  bundle_need_t [NumThreads-1:0]                  cand_need;
  bundle_need_t [NumThreads-1:0][BundleWidth-1:0] cand_lane_need;
  logic         [NumThreads-1:0]                  take;
  logic         [NumThreads-1:0][BundleWidth-1:0] cand_lanes;
  logic         [NumThreads-1:0]                  cand_any;
  logic         [NumThreads-1:0][BundleWidth-1:0] lane_room;

  for (genvar t = 0; t < NumThreads; t++) begin : g_queue
    dsc_tsel_queue u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (line_drop[t]),
        .line_valid       (line_for[t]),
        .line             (line_if.line),
        .line_fetch_id    (line_if.fetch_id),
        .line_ctx         (line_if.ctx),
        .group_valid      (dec_take && (dec_thread == thread_t'(t))),
        .group_lanes      (dec_valid),
        .group_ctx        (dec_ctx),
        .group_uop        (dec_uop),
        .group_fetch_id   (dec_fetch_id),
        .group_block_start(dec_block_start),
        .group_block_end  (dec_block_end),
        .lane_room        (lane_room[t]),
        .take             (take[t]),
        .cand_valid       (cand_valid[t]),
        .cand_trace       (cand_trace[t]),
        .cand_ctx         (cand_ctx[t]),
        .cand_count       (cand_count[t]),
        .cand_lane        (cand_lane[t]),
        .cand_need        (cand_need[t]),
        .cand_lane_need   (cand_lane_need[t]),
        .cand_any         (cand_any[t]),
        .lines_free       (lines_free[t])
    );

    for (genvar k = 0; k < BundleWidth; k++) begin : g_lane
      assign cand_lanes[t][k] = cand_lane[t][k].valid;
    end
  end

  // ===========================================================================
  // Resources
  // ===========================================================================

  logic                                         select_valid;
  thread_t                                      pick;
  logic      [ NumThreads-1:0]                  fits;
  logic      [ NumThreads-1:0][BundleWidth-1:0] lanes_fit;
  logic      [ NumThreads-1:0][            7:0] occupancy;
  ckpt_id_t  [ NumThreads-1:0]                  redirect_ckpt;
  logic      [ NumThreads-1:0][            1:0] redirect_exit;
  ckpt_ref_t [BundleWidth-1:0]                  dispatch_ckpt;

  for (genvar t = 0; t < NumThreads; t++) begin : g_redirect
    assign redirect_ckpt[t] = resolve_if.early_res[t].ckpt.id;
    assign redirect_exit[t] = resolve_if.early_res[t].ckpt.exit;
  end

  for (genvar k = 0; k < BundleWidth; k++) begin : g_dispatch
    assign dispatch_ckpt[k] = rename_if.lane[k].ckpt;
  end

  dsc_tsel_reserve u_reserve (
      .clk            (clk),
      .rst_n          (rst_n),
      .cand_need      (cand_need),
      .cand_lane_need (cand_lane_need),
      .cand_lanes     (cand_lanes),
      .select_valid   (select_valid),
      .select_thread  (pick),
      .tail_drop      (flush_if.valid),
      .squash         (flush_if.valid | rename_hold | redirect),
      .repair         (redirect & checkpointed),
      .repair_ckpt    (redirect_ckpt),
      .repair_exit    (redirect_exit),
      .dispatch_valid (rename_if.valid),
      .dispatch_thread(rename_if.thread),
      .dispatch_lanes (rename_if.lane_valid),
      .dispatch_ckpt  (dispatch_ckpt),
      .avail_if       (avail_if),
      .ctrl_if        (ctrl_if),
      .fits           (fits),
      .lanes_fit      (lanes_fit),
      .occupancy      (occupancy)
  );

  // ===========================================================================
  // Thread choice
  // ===========================================================================

  logic    [NumThreads-1:0]      eligible;
  logic    [NumThreads-1:0]      favored;
  logic    [NumThreads-1:0][1:0] priority_window;
  thread_t                       last_pick;

  // A repairing thread takes the part of its trace candidate that fits in its
  // two priority cycles. Its wrong-path uops hold bank entries until the squash
  // of repair cycle 1, and waiting for room for the whole candidate would put
  // its first bundle in R1 a cycle late.
  for (genvar t = 0; t < NumThreads; t++) begin : g_room
    assign lane_room[t] = (priority_window[t] != '0) ? lanes_fit[t] : '1;
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_eligible
    // The partial flush of a repair's cycle 1 finds the queue empty and squashes
    // only R1 to R3, so the first correct-path bundle can be picked for R1 in cycle 2
    assign eligible[t] = rst_n && ctrl_if.thread_en[t] && cand_valid[t] && fits[t]
        && !rename_hold[t] && !line_drop[t];
    assign favored[t] = eligible[t] && (priority_window[t] != '0);
    assign take[t] = select_valid && (pick == thread_t'(t));
  end

  // A repairing thread wins in the two cycles after its resolution, then the
  // policy decides; ties alternate
  always_comb begin
    select_valid = eligible != '0;
    pick         = !last_pick;
    if (favored != '0) begin
      if (favored != '1) begin
        pick = favored[1];
      end
    end else if (eligible != '1) begin
      pick = eligible[1];
    end else if (!ctrl_if.policy_rr && (occupancy[0] != occupancy[1])) begin
      pick = occupancy[1] < occupancy[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick       <= 1'b1;
      priority_window <= '0;
    end else begin
      if (select_valid) begin
        last_pick <= pick;
      end
      for (int t = 0; t < NumThreads; t++) begin
        if ((flush_if.valid[t] && flush_if.all[t]) || take[t]) begin
          priority_window[t] <= '0;
        end else begin
          priority_window[t] <= {priority_window[t][0], redirect[t]};
        end
      end
    end
  end

  // ===========================================================================
  // Bundle register (R1)
  // ===========================================================================

  logic                                           bundle_valid;
  logic                                           bundle_valid_q;
  thread_t                                        bundle_thread;
  logic         [NumThreads-1:0]                  held_trace;
  ctx_t         [NumThreads-1:0]                  held_ctx;
  bundle_lane_t [NumThreads-1:0][BundleWidth-1:0] held_lane;
  logic         [NumThreads-1:0][            2:0] held_count;
  logic         [NumThreads-1:0][            2:0] held_int_dsts;
  logic         [NumThreads-1:0][            2:0] held_fp_dsts;
  logic                                           bundle_trace;
  ctx_t                                           bundle_ctx;
  bundle_lane_t [     BundleWidth-1:0]            bundle_lane;
  logic         [                 2:0]            bundle_count;
  logic         [                 2:0]            bundle_int_dsts;
  logic         [                 2:0]            bundle_fp_dsts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bundle_valid_q <= 1'b0;
      bundle_thread  <= '0;
    end else begin
      bundle_valid_q <= select_valid;
      bundle_thread  <= pick;
    end
  end

  // Held low through rst_n, also before the first clock edge of a reset
  assign bundle_valid = rst_n && bundle_valid_q;

  // Each thread's candidate is registered whenever the thread holds uops, and
  // R1 shows the one picked. The pick then drives one register bit instead of
  // the select of the whole bundle, which it reaches too late in the cycle.
  for (genvar t = 0; t < NumThreads; t++) begin : g_held
    logic held_clk;

    dsc_clock_gate u_held_gate (
        .clk        (clk),
        .enable     (cand_any[t]),
        .test_enable(1'b0),
        .gated_clk  (held_clk)
    );

    logic                           trace;
    ctx_t                           ctx;
    bundle_lane_t [BundleWidth-1:0] lane;
    logic         [            2:0] count;
    logic         [            2:0] int_dsts;
    logic         [            2:0] fp_dsts;

    always_ff @(posedge held_clk) begin
      trace    <= cand_trace[t];
      ctx      <= cand_ctx[t];
      lane     <= cand_lane[t];
      count    <= cand_count[t];
      int_dsts <= cand_need[t].int_dsts;
      fp_dsts  <= cand_need[t].fp_dsts;
    end

    assign held_trace[t]    = trace;
    assign held_ctx[t]      = ctx;
    assign held_lane[t]     = lane;
    assign held_count[t]    = count;
    assign held_int_dsts[t] = int_dsts;
    assign held_fp_dsts[t]  = fp_dsts;
  end

  assign bundle_trace    = held_trace[bundle_thread];
  assign bundle_ctx      = held_ctx[bundle_thread];
  assign bundle_lane     = held_lane[bundle_thread];
  assign bundle_count    = held_count[bundle_thread];
  assign bundle_int_dsts = held_int_dsts[bundle_thread];
  assign bundle_fp_dsts  = held_fp_dsts[bundle_thread];

  assign bundle_if.valid    = bundle_valid;
  assign bundle_if.thread   = bundle_thread;
  assign bundle_if.trace    = bundle_trace;
  assign bundle_if.ctx      = bundle_ctx;
  assign bundle_if.lane     = bundle_lane;
  assign bundle_if.int_dsts = bundle_int_dsts;
  assign bundle_if.fp_dsts  = bundle_fp_dsts;

  // ===========================================================================
  // Events
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_event
    logic mine;
    assign mine                      = bundle_valid && (bundle_thread == thread_t'(t));
    assign event_if.renamed[t]       = mine ? bundle_count : 3'd0;
    assign event_if.trace_renamed[t] = (mine && bundle_trace) ? bundle_count : 3'd0;
  end

endmodule
