// =============================================================================
// dsc_rename_fv.sv : rename block proof wrapper
// =============================================================================

module dsc_rename_fv
  import dsc_pkg::*;
  import dsc_fv_pkg::*;
(
    input logic clk,

    // Neighborhood, free but for the assumptions below
    input logic                                bundle_valid,
    input thread_t                             bundle_thread,
    input logic                                bundle_trace,
    input bundle_lane_t [     BundleWidth-1:0] bundle_lane,
    input logic         [                 2:0] bundle_int_dsts,
    input logic         [                 2:0] bundle_fp_dsts,
    input logic                                release_valid,
    input thread_t                             release_thread,
    input logic         [     CommitWidth-1:0] release_int_valid,
    input ptag_t        [     CommitWidth-1:0] release_int_tag,
    input logic         [     CommitWidth-1:0] release_fp_valid,
    input ptag_t        [     CommitWidth-1:0] release_fp_tag,
    input logic         [                 2:0] release_int_commits,
    input logic         [                 2:0] release_fp_commits,
    input logic         [      NumThreads-1:0] flush_valid,
    input logic         [      NumThreads-1:0] flush_all,
    input age_t         [      NumThreads-1:0] flush_age,
    input map_t         [      NumThreads-1:0] flush_arch_map,
    input logic         [      NumThreads-1:0] resolve_valid,
    input resolve_t     [      NumThreads-1:0] resolve_res,
    input logic         [      NumThreads-1:0] resolve_early_valid,
    input resolve_t     [      NumThreads-1:0] resolve_early_res,
    input logic         [       WalkWidth-1:0] walk_lane_valid,
    input map_write_t   [       WalkWidth-1:0] walk_lane,
    input logic                                walk_done,
    input logic         [  CkptsPerThread-1:0] walk_keep,
    input heads_t       [      NumThreads-1:0] walk_commit_head,

    // Trace line content, taken when a line starts
    input fv_slot_t     [       LineSlots-1:0] line_slot,
    input logic         [                 2:0] line_length,
    input logic                                line_indirect,
    input logic                                line_start,
    input logic                                line_pair,

    // Pool rows taken at dispatch, completions and late wakeups of the ROB's
    // uops and the poison masks
    input logic         [                 1:0][RobRowWidth-1:0] rob_new_row,
    input logic         [    NumCompLanes-1:0] comp_pick,
    input rob_id_t      [    NumCompLanes-1:0] comp_id,
    input logic         [    NumCompLanes-1:0] comp_exception,
    input poison_t      [    NumCompLanes-1:0] comp_poison,
    input logic         [    NumLateLanes-1:0] wake_pick,
    input rob_id_t      [    NumLateLanes-1:0] wake_id,
    input poison_t                             poison_clear,
    input poison_t                             poison_cancel
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  // ===========================================================================
  // Links
  // ===========================================================================

  dsc_bundle_if bundle ();
  dsc_rename_if rename ();
  dsc_release_if releases ();
  dsc_flush_if flush ();
  dsc_resolve_if resolve ();
  dsc_walk_if walk ();
  dsc_avail_if avail ();
  dsc_event_if map_events ();
  dsc_event_if ckpt_events ();
  logic [NumThreads-1:0] hold;

  bundle_lane_t [BundleWidth-1:0] lane_drive;
  logic trace_drive;
  map_t [NumThreads-1:0] arch_map_drive;
  logic [WalkWidth-1:0] walk_lane_valid_drive;
  map_write_t [WalkWidth-1:0] walk_lane_drive;
  logic walk_done_drive;
  logic [CkptsPerThread-1:0] walk_keep_drive;
  heads_t [NumThreads-1:0] walk_commit_head_drive;

  assign bundle.valid    = bundle_valid;
  assign bundle.thread   = bundle_thread;
  assign bundle.trace    = trace_drive;
  assign bundle.ctx      = '0;
  assign bundle.lane     = lane_drive;
  assign bundle.int_dsts = bundle_int_dsts;
  assign bundle.fp_dsts  = bundle_fp_dsts;

`ifndef DSC_PROOF_PARTITION
  assign releases.valid       = release_valid;
  assign releases.thread      = release_thread;
  assign releases.int_valid   = release_int_valid;
  assign releases.int_tag     = release_int_tag;
  assign releases.fp_valid    = release_fp_valid;
  assign releases.fp_tag      = release_fp_tag;
  assign releases.int_commits = release_int_commits;
  assign releases.fp_commits  = release_fp_commits;
`endif

`ifndef DSC_PROOF_PARTITION
  assign flush.valid        = flush_valid;
  assign flush.squash       = flush_valid;
  assign flush.all          = flush_all;
  assign flush.age          = flush_age;
  assign flush.branch_id    = '0;
  assign flush.invalidate   = 1'b0;
  assign flush.arch_map     = arch_map_drive;
  assign flush.oldest_valid = '0;
  assign flush.oldest_age   = '0;
`endif

  assign resolve.valid       = resolve_valid;
  assign resolve.res         = resolve_res;
  assign resolve.early_valid = resolve_early_valid;
  assign resolve.early_res   = resolve_early_res;

  // The lane of each cycle is the lane of cycle 0 before it, registered
  logic     [NumThreads-1:0] early_valid_q;
  resolve_t [NumThreads-1:0] early_res_q;

  always_ff @(posedge clk) begin
    early_valid_q <= resolve_early_valid;
    early_res_q   <= resolve_early_res;
  end

  always_comb begin
    if (rst_n) begin
      assume (resolve_valid == early_valid_q && resolve_res == early_res_q);
    end
  end

`ifndef DSC_PROOF_PARTITION
  assign walk.lane_valid  = walk_lane_valid_drive;
  assign walk.lane        = walk_lane_drive;
  assign walk.done        = walk_done_drive;
  assign walk.keep        = walk_keep_drive;
  assign walk.commit_head = walk_commit_head_drive;
`endif

  // ===========================================================================
  // Rename block
  // ===========================================================================

  dsc_rename u_rename (
      .clk        (clk),
      .rst_n      (rst_n),
      .bundle     (bundle),
      .rename     (rename),
      .releases   (releases),
      .flush      (flush),
      .resolve    (resolve),
      .walk       (walk),
      .avail      (avail),
      .map_events (map_events),
      .ckpt_events(ckpt_events),
      .hold       (hold)
  );

  // ===========================================================================
  // Neighborhood rules
  // ===========================================================================

`ifdef DSC_PROOF_ISOLATION
  assign trace_drive            = bundle_trace;
  assign lane_drive             = bundle_lane;
  assign arch_map_drive         = flush_arch_map;
  assign walk_lane_valid_drive  = walk_lane_valid;
  assign walk_lane_drive        = walk_lane;
  assign walk_done_drive        = walk_done;
  assign walk_keep_drive        = walk_keep;
  assign walk_commit_head_drive = walk_commit_head;
`else
  logic                  r1_take;
  logic [NumThreads-1:0] full_flushes;
  logic [NumThreads-1:0] mispredicts;
  logic                  full_flush;
  logic                  mispredict;

  assign r1_take = rst_n && bundle_valid && !flush.valid[bundle_thread] && !hold[bundle_thread];

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_events
    assign full_flushes[t] = flush.valid[t] && flush.all[t];
    assign mispredicts[t]  = rst_n && resolve_valid[t] && resolve_res[t].mispredict && !full_flushes[t];
  end

  assign full_flush = full_flushes[0];
  assign mispredict = mispredicts[0];

`ifndef DSC_PROOF_THREADS
  // Thread 0 only
  always_comb begin
    assume (bundle_thread == 1'b0);
    assume (!resolve_valid[1]);
`ifdef DSC_PROOF_PARTITION
    assume (!resolve_early_valid[1]);
`else
    assume (!flush_valid[1]);
`endif
  end
`endif

  // ---------------------------------------------------------------------------
  // Trace line
  // ---------------------------------------------------------------------------

  // Each thread has its own line, and the bundle's thread picks one
  logic     [NumThreads-1:0]                line_active_q;
  fv_slot_t [NumThreads-1:0][LineSlots-1:0] line_slot_q;
  logic     [NumThreads-1:0][          2:0] line_length_q;
  logic     [NumThreads-1:0]                line_indirect_q;
  logic     [NumThreads-1:0][          2:0] line_next_q;
  logic     [NumThreads-1:0]                line_parity_q;

  logic                       active;
  logic     [            2:0] next;

  logic                       starting;
  logic                       in_line;
  fv_slot_t [LineSlots-1:0]   slots;
  logic     [            2:0] length;
  logic                       indirect;
  logic                       parity;
  logic     [            2:0] lanes;
  logic     [            2:0] branch_count;

  assign active   = line_active_q[bundle_thread];
  assign next     = line_next_q[bundle_thread];
  assign starting = rst_n && !active && line_start;
  assign in_line  = active || starting;
  assign slots    = active ? line_slot_q[bundle_thread] : line_slot;
  assign length   = active ? line_length_q[bundle_thread] : line_length;
  assign indirect = active ? line_indirect_q[bundle_thread] : line_indirect;
  assign parity   = active ? line_parity_q[bundle_thread] : !line_parity_q[bundle_thread];

  always_comb begin
    lanes = line_pair ? 3'd2 : 3'd1;
    if (3'(next + lanes) > length) begin
      lanes = length - next;
    end
    branch_count = '0;
    for (int k = 0; k < LineSlots; k++) begin
      if (k < int'(line_length) && line_slot[k].branch) begin
        branch_count++;
      end
    end
  end

  // A new line fits the slot count, holds at most three branches and ends in
  // a jump only where its last slot is not a branch
  always_comb begin
    if (starting) begin
      assume (line_length != '0 && int'(line_length) <= LineSlots);
      assume (int'(branch_count) <= TraceMaxBranches);
      assume (!line_indirect || !line_slot[line_length-1].branch);
      for (int k = 0; k < LineSlots; k++) begin
        assume (areg_in_range(line_slot[k].dst));
      end
    end
  end

  // Exit positions and last-writer bits, found here from the whole line
  logic [TraceExits-1:0] exit_present;
  logic [TraceExits-1:0][2:0] exit_slot;
  logic [LineSlots-1:0][1:0] slot_exit;
  logic [LineSlots-1:0][TraceExits-1:0] last_writer;

  function automatic logic writes(fv_slot_t slot);
    return !slot.branch && is_renamed(slot.dst);
  endfunction

  always_comb begin
    int exit_count;
    exit_present = '0;
    exit_slot    = '0;
    slot_exit    = '0;
    exit_count   = 0;
    for (int k = 0; k < LineSlots; k++) begin
      if (k < int'(length) && slots[k].branch) begin
        exit_present[exit_count] = 1'b1;
        exit_slot[exit_count]    = 3'(k);
        slot_exit[k]             = 2'(exit_count);
        exit_count++;
      end
    end
    exit_present[TraceExits-1] = 1'b1;
    exit_slot[TraceExits-1]    = length - 3'd1;
    if (indirect) begin
      slot_exit[length-1] = 2'(TraceExits - 1);
    end

    last_writer = '0;
    for (int s = 0; s < LineSlots; s++) begin
      for (int e = 0; e < TraceExits; e++) begin
        if (s < int'(length) && writes(slots[s]) && exit_present[e] && s <= int'(exit_slot[e])) begin
          last_writer[s][e] = 1'b1;
          for (int u = 0; u < LineSlots; u++) begin
            if (u > s && u <= int'(exit_slot[e]) && writes(slots[u]) &&
                slots[u].dst.areg == slots[s].dst.areg) begin
              last_writer[s][e] = 1'b0;
            end
          end
        end
      end
    end
  end

  bundle_lane_t [BundleWidth-1:0] trace_lane;

  always_comb begin
    trace_lane = '0;
    for (int l = 0; l < 2; l++) begin
      int k;
      k = int'(next) + l;
      if (l < int'(lanes) && k < LineSlots) begin
        trace_lane[l].valid       = 1'b1;
        trace_lane[l].uop.fu      = slots[k].branch ? FuBr
            : (indirect && k == int'(length) - 1) ? FuJalr : FuAlu;
        trace_lane[l].uop.dst     = slots[k].branch ? '0 : slots[k].dst;
        trace_lane[l].slot        = slot_idx_t'(k);
        trace_lane[l].line        = parity;
        trace_lane[l].trace_start = k == 0;
        trace_lane[l].trace_end   = k == int'(length) - 1;
        trace_lane[l].last_writer = last_writer[k];
        trace_lane[l].exit_valid  = slots[k].branch || (indirect && k == int'(length) - 1);
        trace_lane[l].exit        = slot_exit[k];
      end
    end
  end

  // A repair or flush of the thread ends the line, the rest being wrong path
  for (genvar t = 0; t < NumThreads; t++) begin : g_line
    logic own;

    assign own = bundle_thread == thread_t'(t);

    always_ff @(posedge clk) begin
      if (!rst_n || mispredicts[t] || flush.valid[t]) begin
        line_active_q[t] <= 1'b0;
        line_next_q[t]   <= '0;
      end else if (own && in_line && r1_take) begin
        line_active_q[t] <= 3'(next + lanes) != length;
        line_next_q[t]   <= (3'(next + lanes) != length) ? 3'(next + lanes) : 3'd0;
      end else if (own && starting) begin
        line_active_q[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_parity_q[t] <= 1'b0;
      end else if (own && starting) begin
        line_parity_q[t]   <= !line_parity_q[t];
        line_slot_q[t]     <= line_slot;
        line_length_q[t]   <= line_length;
        line_indirect_q[t] <= line_indirect;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decode groups
  // ---------------------------------------------------------------------------

  // Lanes 0 and 1 only, a covered transfer ends its group
  always_comb begin
    if (!in_line) begin
      for (int l = 0; l < BundleWidth; l++) begin
        assume (areg_in_range(bundle_lane[l].uop.dst));
      end
      assume (!bundle_lane[1].valid || bundle_lane[0].valid);
      assume (!(bundle_lane[0].valid && bundle_lane[1].valid &&
                bundle_lane[0].uop.fu inside {FuBr, FuJalr}));
    end
  end

  // Decode lanes carry only what rename acts on
  bundle_lane_t [BundleWidth-1:0] decode_lane;

  always_comb begin
    decode_lane = '0;
    for (int l = 0; l < 2; l++) begin
      decode_lane[l].valid   = bundle_lane[l].valid;
      decode_lane[l].uop.fu  = bundle_lane[l].uop.fu;
      decode_lane[l].uop.dst = bundle_lane[l].uop.dst;
    end
  end

  assign trace_drive = in_line;
  assign lane_drive  = in_line ? trace_lane : decode_lane;

  // Pop counts match the destinations
  always_comb begin
    int int_count;
    int fp_count;
    int_count = 0;
    fp_count  = 0;
    for (int l = 0; l < BundleWidth; l++) begin
      if (lane_drive[l].valid && is_renamed(lane_drive[l].uop.dst)) begin
        if (lane_drive[l].uop.dst.areg.fp) begin
          fp_count++;
        end else begin
          int_count++;
        end
      end
    end
    assume (int'(bundle_int_dsts) == int_count);
    assume (int'(bundle_fp_dsts) == fp_count);
  end

`ifndef DSC_PROOF_PARTITION
  // The registered lane brings its partial flush in the same cycle, and any
  // other flush is a full one
  always_comb begin
    if (rst_n) begin
      if (mispredict) begin
        assume (flush_valid[0]);
      end
      if (flush_valid[0] && !flush_all[0]) begin
        assume (mispredict && flush_age[0] == age_t'(resolve_res[0].age + 1'b1));
      end
    end
  end
`endif

`ifdef DSC_PROOF_SERIAL
  // ---------------------------------------------------------------------------
  // Branches in flight, with no releases and no walk
  // ---------------------------------------------------------------------------

  always_comb begin
    assume (!release_valid);
  end

  assign arch_map_drive         = flush_arch_map;
  assign walk_lane_valid_drive  = '0;
  assign walk_lane_drive        = '0;
  assign walk_done_drive        = walk_done;
  assign walk_keep_drive        = walk_keep;
  assign walk_commit_head_drive = walk_commit_head;

  localparam int NumRefs = CkptsPerThread * TraceExits;

  logic [NumRefs-1:0] live_q;
  age_t [NumRefs-1:0] ref_age_q;
  logic [NumRefs-1:0][NumRefs-1:0] younger_q;
  age_t age_next_q;

  function automatic int ref_key(ckpt_ref_t ckpt_ref);
    return int'(ckpt_ref.id) * TraceExits + int'(ckpt_ref.exit);
  endfunction

  logic [NumRefs-1:0] added;
  age_t [NumRefs-1:0] added_age;
  logic [NumRefs-1:0][NumRefs-1:0] added_after;
  logic resolving;
  int resolved_key;

  always_comb begin
    logic [NumRefs-1:0] seen;
    added       = '0;
    added_age   = '0;
    added_after = '0;
    seen        = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      if (rename.valid && rename.lane_valid[l] && rename.lane[l].ckpt.valid) begin
        added[ref_key(rename.lane[l].ckpt)]       = 1'b1;
        added_age[ref_key(rename.lane[l].ckpt)]   = age_t'(age_next_q + age_t'(l));
        added_after[ref_key(rename.lane[l].ckpt)] = seen;
        seen[ref_key(rename.lane[l].ckpt)]        = 1'b1;
      end
    end
    resolving    = rst_n && resolve_valid[0];
    resolved_key = ref_key(resolve_res[0].ckpt);
  end

  // A resolution names a branch in flight, with its age. Its lane of cycle 0
  // already named it, so the branch had left R3 a cycle before.
  logic [NumRefs-1:0] live_before_q;

  always_ff @(posedge clk) begin
    live_before_q <= rst_n ? live_q : '0;
  end

  always_comb begin
    if (resolving) begin
      assume (resolve_res[0].ckpt.valid && live_q[resolved_key] && live_before_q[resolved_key]);
      assume (resolve_res[0].age == ref_age_q[resolved_key]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q     <= '0;
      age_next_q <= '0;
    end else begin
      if (rename.valid) begin
        age_next_q <= age_t'(age_next_q + age_t'(BundleWidth));
      end
      for (int k = 0; k < NumRefs; k++) begin
        if (full_flush) begin
          live_q[k] <= 1'b0;
        end else if (resolving && (k == resolved_key ||
                     (resolve_res[0].mispredict && younger_q[k][resolved_key]))) begin
          live_q[k] <= 1'b0;
        end else if (added[k]) begin
          live_q[k]       <= 1'b1;
          ref_age_q[k]    <= added_age[k];
          younger_q[k]    <= live_q | added_after[k];
        end
        for (int j = 0; j < NumRefs; j++) begin
          if (added[j] && !added[k]) begin
            younger_q[k][j] <= 1'b0;
          end
        end
      end
    end
  end

`endif
`ifdef DSC_PROOF_PARTITION
  map_t [NumThreads-1:0] arch_map_q;

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------

  typedef logic [RobRowWidth-1:0] row_t;
  typedef logic [RobColWidth-1:0] col_t;

  dsc_rob_if rob_link ();
  dsc_commit_if commit_link ();
  dsc_poison_if poison_link ();
  dsc_event_if rob_events ();

  logic       [NumCompLanes-1:0] comp_valid;
  complete_t  [NumCompLanes-1:0] comp;
  logic       [NumLateLanes-1:0] late_valid;
  late_wake_t [NumLateLanes-1:0] late;

  // A bit is cleared or cancelled, never both
  assign poison_link.clear  = poison_clear;
  assign poison_link.cancel = poison_cancel;

  always_comb begin
    assume ((poison_clear & poison_cancel) == '0);
  end

  dsc_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .dispatch     (rob_link),
      .free_list    (releases),
      .flush        (flush),
      .walk         (walk),
      .retire       (commit_link),
      .resolve      (resolve),
      .poison       (poison_link),
      .events       (rob_events),
      .comp_valid   (comp_valid),
      .comp         (comp),
      .late_valid   (late_valid),
      .late         (late),
      .commit_valid (),
      .commit_thread(),
      .commit       (),
      .trap_valid   (),
      .trap         (),
      .flush_valid  (),
      .flush_all    (),
      .flush_age    (),
      .flush_pc     ()
  );

  assign arch_map_q = u_rob.u_map.map_q;

  // Dispatch writes a renamed bundle outside its thread's flush cycle, into
  // the tail row first and then a new row of the pool, with consecutive ages
  // that a partial flush hands out again
  logic                                disp_fire;
  logic [NumThreads-1:0]               tail_open_q;
  row_t [NumThreads-1:0]               tail_row_q;
  logic [NumThreads-1:0][         2:0] tail_col_q;
  age_t [NumThreads-1:0]               disp_age_q;
  logic [   RobRows-1:0]               row_busy_q;
  logic [         2:0]                 disp_lanes;
  logic [         2:0]                 tail_free;
  logic [         2:0]                 spill;
  logic [         1:0]                 rows_needed;
  thread_t                             disp_thread;

  assign disp_thread = rename.thread;
  assign disp_fire   = rst_n && rename.valid && !flush.valid[disp_thread];

  always_comb begin
    disp_lanes = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      disp_lanes = disp_lanes + 3'(rename.lane_valid[l]);
    end
    tail_free   = tail_open_q[disp_thread] ? 3'd4 - tail_col_q[disp_thread] : 3'd0;
    spill       = (disp_lanes > tail_free) ? disp_lanes - tail_free : 3'd0;
    rows_needed = (spill == 3'd0) ? 2'd0 : (spill > 3'd4) ? 2'd2 : 2'd1;
  end

  always_comb begin
    logic [2:0] rank;
    rank = '0;
    rob_link.valid         = disp_fire;
    rob_link.thread        = rename.thread;
    rob_link.new_row_valid = {disp_fire && rows_needed == 2'd2, disp_fire && rows_needed != 2'd0};
    rob_link.new_row       = rob_new_row;
    for (int l = 0; l < BundleWidth; l++) begin
      logic [2:0] over;
      over                       = rank - tail_free;
      rob_link.lane_valid[l]     = disp_fire && rename.lane_valid[l];
      rob_link.entry[l]          = '0;
      rob_link.entry[l].rob_id   = (rank < tail_free)
          ? {tail_row_q[disp_thread], col_t'(tail_col_q[disp_thread] + rank)}
          : {rob_new_row[over[2]], col_t'(over[1:0])};
      rob_link.entry[l].age      = disp_age_q[disp_thread] + age_t'(rank);
      rob_link.entry[l].pc       = rename.lane[l].uop.pc;
      rob_link.entry[l].rvc      = rename.lane[l].uop.rvc;
      rob_link.entry[l].fu       = rename.lane[l].uop.fu;
      rob_link.entry[l].op       = rename.lane[l].uop.op;
      rob_link.entry[l].dst      = rename.lane[l].uop.dst;
      rob_link.entry[l].dst_tag  = rename.lane[l].dst_tag;
      rob_link.entry[l].prev_tag = rename.lane[l].prev_tag;
      rob_link.entry[l].ckpt     = rename.lane[l].ckpt;
      rob_link.entry[l].trace    = rename.lane[l].trace;
      rank                       = rank + 3'(rename.lane_valid[l]);
    end
  end

  // A thread holds at most 3 rows, so that its 2-bit row count never wraps,
  // and takes rows that the pool holds free
  always_comb begin
    if (disp_fire) begin
      assume (3'(rob_link.rows_held[disp_thread]) + 3'(rows_needed) <= 3'(RobRows - 1));
      for (int k = 0; k < 2; k++) begin
        if (rob_link.new_row_valid[k]) begin
          assume (!row_busy_q[rob_new_row[k]]);
        end
      end
      if (rob_link.new_row_valid[1]) begin
        assume (rob_new_row[1] != rob_new_row[0]);
      end
    end
    if (bundle_valid) begin
      assume (int'(bundle_int_dsts) <= int'(avail.int_free[bundle_thread]));
      assume (int'(bundle_fp_dsts) <= int'(avail.fp_free[bundle_thread]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_busy_q <= '0;
    end else begin
      row_busy_q <= row_busy_q & ~rob_link.row_release;
      if (disp_fire) begin
        for (int k = 0; k < 2; k++) begin
          if (rob_link.new_row_valid[k]) begin
            row_busy_q[rob_new_row[k]] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_dispatch
    logic own;

    assign own = disp_fire && disp_thread == thread_t'(t);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tail_open_q[t] <= 1'b0;
        disp_age_q[t]  <= '0;
      end else begin
        if (flush.valid[t] || (tail_open_q[t] && rob_link.row_release[tail_row_q[t]])) begin
          tail_open_q[t] <= 1'b0;
        end
        if (flush.valid[t] && !flush.all[t]) begin
          disp_age_q[t] <= flush.age[t];
        end else if (own) begin
          disp_age_q[t] <= disp_age_q[t] + age_t'(disp_lanes);
        end
        if (own) begin
          if (rows_needed == 2'd0) begin
            tail_col_q[t] <= tail_col_q[t] + disp_lanes;
          end else begin
            tail_open_q[t] <= 1'b1;
            tail_row_q[t]  <= rob_new_row[rows_needed-1];
            tail_col_q[t]  <= (rows_needed == 2'd2) ? spill - 3'd4 : spill;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Uops held, as the ports show them
  // ---------------------------------------------------------------------------

  // A uop is held from its dispatch until it leaves on a commit lane or a
  // flush of its thread squashes it
  logic      [RobEntries-1:0] sent_held_q;
  thread_t   [RobEntries-1:0] sent_thread_q;
  age_t      [RobEntries-1:0] sent_age_q;
  ckpt_ref_t [RobEntries-1:0] sent_ckpt_q;
  logic      [RobEntries-1:0] sent_branch_q;
  ptag_ref_t [RobEntries-1:0] sent_dst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_held_q <= '0;
    end else begin
      for (int e = 0; e < RobEntries; e++) begin
        thread_t t;
        t = sent_thread_q[e];
        if (flush.valid[t] && (flush.all[t] ||
            age_t'(sent_age_q[e] - flush.age[t]) < age_t'(disp_age_q[t] - flush.age[t]))) begin
          sent_held_q[e] <= 1'b0;
        end
        for (int k = 0; k < CommitWidth; k++) begin
          if (commit_link.valid[k] && commit_link.lane[k].rob_id == rob_id_t'(e)) begin
            sent_held_q[e] <= 1'b0;
          end
        end
      end
      for (int l = 0; l < BundleWidth; l++) begin
        if (rob_link.lane_valid[l]) begin
          sent_held_q[rob_link.entry[l].rob_id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < BundleWidth; l++) begin
      if (rob_link.lane_valid[l]) begin
        sent_thread_q[rob_link.entry[l].rob_id] <= rob_link.thread;
        sent_age_q[rob_link.entry[l].rob_id]    <= rob_link.entry[l].age;
        sent_ckpt_q[rob_link.entry[l].rob_id]   <= rob_link.entry[l].ckpt;
        sent_branch_q[rob_link.entry[l].rob_id] <= rob_link.entry[l].fu inside {FuBr, FuJalr};
        sent_dst_q[rob_link.entry[l].rob_id]    <= rob_link.entry[l].dst_tag;
      end
    end
  end

  // Completions come on every lane, each for a held uop of its thread that
  // has not completed since its write, and two lanes never name one uop
  logic [RobEntries-1:0] done_q;
  logic [NumCompLanes-1:0] comp_kept;

  always_comb begin
    comp_valid = '0;
    comp       = '0;
    for (int l = 0; l < NumCompLanes; l++) begin
      comp_valid[l]     = comp_pick[l];
      comp[l].thread    = sent_thread_q[comp_id[l]];
      comp[l].rob_id    = comp_id[l];
      comp[l].exception = comp_exception[l];
      comp[l].poison    = comp_poison[l];
      comp_kept[l]      = comp_pick[l] && ((comp[l].poison & poison_link.cancel) == '0);
    end
  end

  // A dropped completion leaves its uop to complete again
  always_comb begin
    if (rst_n) begin
      for (int l = 0; l < NumCompLanes; l++) begin
        if (comp_pick[l]) begin
          assume (sent_held_q[comp_id[l]]);
          assume (!done_q[comp_id[l]]);
        end
        for (int k = 0; k < l; k++) begin
          assume (!(comp_pick[k] && comp_pick[l] && comp_id[k] == comp_id[l]));
        end
      end
    end
  end

  // A late wakeup names a held register writer of its thread that has had
  // none since its write, in either order with its completion, and two lanes
  // never name one uop
  logic [RobEntries-1:0] woken_q;

  always_comb begin
    for (int k = 0; k < NumLateLanes; k++) begin
      late_valid[k] = wake_pick[k];
      late[k]       = '{thread: sent_thread_q[wake_id[k]], tag: sent_dst_q[wake_id[k]].tag,
                        age: sent_age_q[wake_id[k]]};
      if (rst_n && wake_pick[k]) begin
        assume (sent_held_q[wake_id[k]] && sent_dst_q[wake_id[k]].valid && !woken_q[wake_id[k]]);
      end
      for (int j = 0; j < k; j++) begin
        assume (!(wake_pick[j] && wake_pick[k] && wake_id[j] == wake_id[k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      woken_q <= '0;
    end else begin
      for (int k = 0; k < NumLateLanes; k++) begin
        if (wake_pick[k]) begin
          woken_q[wake_id[k]] <= 1'b1;
        end
      end
      for (int l = 0; l < BundleWidth; l++) begin
        if (rob_link.lane_valid[l]) begin
          woken_q[rob_link.entry[l].rob_id] <= 1'b0;
        end
      end
    end
  end

  // A resolution of cycle 0 names a held branch of its lane's thread that has
  // had none, with the age and checkpoint it was dispatched with, and that
  // branch is still held when the registered lane acts
  logic [RobEntries-1:0] resolved_q;

  for (genvar t = 0; t < NumThreads; t++) begin : g_resolve
    rob_id_t early_id;

    assign early_id = resolve_early_res[t].rob_id;

    always_comb begin
      if (rst_n && resolve_early_valid[t]) begin
        assume (sent_held_q[early_id] && sent_thread_q[early_id] == thread_t'(t));
        assume (sent_branch_q[early_id] && !resolved_q[early_id]);
        assume (resolve_early_res[t].age == sent_age_q[early_id]);
        assume (resolve_early_res[t].ckpt == sent_ckpt_q[early_id]);
        assume (resolve_early_res[t].poison == '0);
      end
      if (rst_n && resolve_valid[t]) begin
        assume (sent_held_q[resolve_res[t].rob_id]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q     <= '0;
      resolved_q <= '0;
    end else begin
      for (int l = 0; l < NumCompLanes; l++) begin
        if (comp_kept[l]) begin
          done_q[comp_id[l]] <= 1'b1;
        end
      end
      for (int t = 0; t < NumThreads; t++) begin
        if (resolve_early_valid[t]) begin
          resolved_q[resolve_early_res[t].rob_id] <= 1'b1;
        end
      end
      for (int l = 0; l < BundleWidth; l++) begin
        if (rob_link.lane_valid[l]) begin
          done_q[rob_link.entry[l].rob_id]     <= 1'b0;
          resolved_q[rob_link.entry[l].rob_id] <= 1'b0;
        end
      end
    end
  end

  // A walk's first and last map writes reach the map in the cycle after
  // they are sent
  logic walk_written_q;
  logic walk_ended_q;
  logic walk_long_q;
  logic walk_long_ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_written_q    <= 1'b0;
      walk_ended_q      <= 1'b0;
      walk_long_q       <= 1'b0;
      walk_long_ended_q <= 1'b0;
    end else begin
      walk_written_q    <= walk.lane_valid[0];
      walk_ended_q      <= walk.done;
      walk_long_ended_q <= walk.done && walk_long_q;

      // A walk read in two cycles or more
      if (u_rob.u_walk.start) begin
        walk_long_q <= 1'b0;
      end else if (u_rob.u_walk.go && !u_rob.u_walk.last_group) begin
        walk_long_q <= 1'b1;
      end
    end
  end

`ifndef DSC_PROOF_THREADS
  always_comb begin
    if (rst_n) begin
      c_walk_written : cover (walk_written_q);
      c_walk_ended : cover (walk_ended_q);
`ifdef DSC_PROOF_WALK_LONG
      c_walk_long_ended : cover (walk_long_ended_q);
`endif
    end
  end
`endif

`ifdef DSC_PROOF_THREADS
  // Thread 1 commits or repairs after thread 0 has committed
  logic [NumThreads-1:0] committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else if (commit_link.valid != '0) begin
      committed_q[commit_link.thread] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_threads_committed : cover (commit_link.valid != '0 && commit_link.thread == 1'b1 &&
                                   committed_q[0]);
      c_threads_partial : cover (flush.valid[1] && !flush.all[1] && committed_q[0]);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Partition of each thread's tags
  // ---------------------------------------------------------------------------

  // Every tag of a share is held exactly once, in the free list between the
  // commit head and the tail (free or awaiting release) or in the
  // architectural map, and no speculative mapping names a free tag
  function automatic int distance(int from, int to, int depth);
    return (to >= from) ? to - from : to + depth - from;
  endfunction

  logic [NumThreads-1:0][1:0] partition_ok;
  logic [NumThreads-1:0][1:0] speculative_ok;

  for (genvar t = 0; t < NumThreads; t++) begin : g_partition
    for (genvar c = 0; c < 2; c++) begin : g_class
      localparam int Depth = (c == 0) ? IntPregsPerThr : FpPregsPerThr;
      localparam int Base = t * Depth;

      preg_idx_t [Depth-1:0] list_entry;
      int list_commit;
      int list_alloc;
      int list_tail;

      if (c == 0) begin : g_int
        assign list_entry  = u_rename.u_free.g_thread[t].u_int.entry_q;
        assign list_commit = int'(u_rename.u_free.g_thread[t].u_int.commit_q);
        assign list_alloc  = int'(u_rename.u_free.g_thread[t].u_int.alloc_q);
        assign list_tail   = int'(u_rename.u_free.g_thread[t].u_int.tail_q);
      end else begin : g_fp
        assign list_entry  = u_rename.u_free.g_thread[t].u_fp.entry_q;
        assign list_commit = int'(u_rename.u_free.g_thread[t].u_fp.commit_q);
        assign list_alloc  = int'(u_rename.u_free.g_thread[t].u_fp.alloc_q);
        assign list_tail   = int'(u_rename.u_free.g_thread[t].u_fp.tail_q);
      end

      always_comb begin
        partition_ok[t][c]   = 1'b1;
        speculative_ok[t][c] = 1'b1;
        for (int p = Base; p < Base + Depth; p++) begin
          int held;
          held = 0;
          for (int i = 0; i < Depth; i++) begin
            if (distance(list_commit, i, Depth) < distance(list_commit, list_tail, Depth) &&
                int'(list_entry[i]) == p) begin
              held++;
            end
          end
          for (int r = 0; r < NumArchRegs; r++) begin
            if (arch_map_q[t][r].fp == 1'(c) && int'(arch_map_q[t][r].idx) == p) begin
              held++;
            end
          end
          if (held != 1) begin
            partition_ok[t][c] = 1'b0;
          end
        end
        for (int r = 0; r < NumArchRegs; r++) begin
          for (int i = 0; i < Depth; i++) begin
            if (distance(list_alloc, i, Depth) < distance(list_alloc, list_tail, Depth) &&
                u_rename.u_rat.map_q[t][r].fp == 1'(c) &&
                u_rename.u_rat.map_q[t][r].idx == list_entry[i]) begin
              speculative_ok[t][c] = 1'b0;
            end
          end
        end
      end

      // A trace writes only its live-outs, at the slot where each is last
      // written, so the map can name a committed and released tag until the
      // line has passed R1 or the repair has restored the map in cycle 1
      always_comb begin
        if (rst_n) begin
          assert (partition_ok[t][c]);
        end
        if (rst_n && !line_active_q[t] && !mispredicts[t]) begin
          assert (speculative_ok[t][c]);
        end
      end
    end
  end
`endif
`endif

endmodule
