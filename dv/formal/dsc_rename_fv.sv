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

    // Commit group size
    input logic         [                 1:0] commit_group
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

  assign flush.valid        = flush_valid;
  assign flush.all          = flush_all;
  assign flush.age          = flush_age;
  assign flush.branch_id    = '0;
  assign flush.invalidate   = 1'b0;
  assign flush.arch_map     = arch_map_drive;
  assign flush.oldest_valid = '0;
  assign flush.oldest_age   = '0;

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

  assign walk.lane_valid  = walk_lane_valid_drive;
  assign walk.lane        = walk_lane_drive;
  assign walk.done        = walk_done_drive;
  assign walk.keep        = walk_keep_drive;
  assign walk.commit_head = walk_commit_head_drive;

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
  logic r1_take;
  logic full_flush;
  logic mispredict;

  assign r1_take    = rst_n && bundle_valid && !flush_valid[0] && !hold[0];
  assign full_flush = flush_valid[0] && flush_all[0];
  assign mispredict = rst_n && resolve_valid[0] && resolve_res[0].mispredict && !full_flush;

  // Thread 0 only
  always_comb begin
    assume (bundle_thread == 1'b0);
    assume (!resolve_valid[1] && !flush_valid[1]);
  end

  // ---------------------------------------------------------------------------
  // Trace line
  // ---------------------------------------------------------------------------

  logic                       line_active_q;
  fv_slot_t [LineSlots-1:0]   line_slot_q;
  logic     [            2:0] line_length_q;
  logic                       line_indirect_q;
  logic     [            2:0] line_next_q;
  logic                       line_parity_q;

  logic                       starting;
  logic                       in_line;
  fv_slot_t [LineSlots-1:0]   slots;
  logic     [            2:0] length;
  logic                       indirect;
  logic                       parity;
  logic     [            2:0] lanes;
  logic     [            2:0] branch_count;

  assign starting = rst_n && !line_active_q && line_start;
  assign in_line  = line_active_q || starting;
  assign slots    = line_active_q ? line_slot_q : line_slot;
  assign length   = line_active_q ? line_length_q : line_length;
  assign indirect = line_active_q ? line_indirect_q : line_indirect;
  assign parity   = line_active_q ? line_parity_q : !line_parity_q;

  always_comb begin
    lanes = line_pair ? 3'd2 : 3'd1;
    if (3'(line_next_q + lanes) > length) begin
      lanes = length - line_next_q;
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
      k = int'(line_next_q) + l;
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
  always_ff @(posedge clk) begin
    if (!rst_n || mispredict || flush_valid[0]) begin
      line_active_q <= 1'b0;
      line_next_q   <= '0;
    end else if (in_line && r1_take) begin
      line_active_q <= 3'(line_next_q + lanes) != length;
      line_next_q   <= (3'(line_next_q + lanes) != length) ? 3'(line_next_q + lanes) : 3'd0;
    end else if (starting) begin
      line_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_parity_q <= 1'b0;
    end else if (starting) begin
      line_parity_q   <= !line_parity_q;
      line_slot_q     <= line_slot;
      line_length_q   <= line_length;
      line_indirect_q <= line_indirect;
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
  // ---------------------------------------------------------------------------
  // Reorder buffer order, commit and walk
  // ---------------------------------------------------------------------------

  localparam int RobSlots = 4;

  typedef logic [1:0] slot_t;

  typedef struct packed {
    map_write_t dst;
    logic       branch;
    logic       resolved;
    ckpt_ref_t  ckpt;
    age_t       age;
  } fv_entry_t;

  fv_entry_t [RobSlots-1:0] entry_q;
  slot_t head_q;
  logic [2:0] count_q;
  age_t age_next_q;
  logic [1:0][2:0] inflight_q;

  function automatic slot_t slot_at(slot_t head, int offset);
    return slot_t'(int'(head) + offset);
  endfunction

  // Room for every uop between R1 and the buffer
  always_comb begin
    int lanes_in;
    lanes_in = 0;
    for (int l = 0; l < BundleWidth; l++) begin
      lanes_in += int'(lane_drive[l].valid);
    end
    if (bundle_valid) begin
      assume (int'(count_q) + int'(inflight_q[0]) + int'(inflight_q[1]) + lanes_in <= RobSlots);
      assume (int'(bundle_int_dsts) <= int'(avail.int_free[0]));
      assume (int'(bundle_fp_dsts) <= int'(avail.fp_free[0]));
    end
  end

  always_ff @(posedge clk) begin
    int lanes_in;
    lanes_in = 0;
    for (int l = 0; l < BundleWidth; l++) begin
      lanes_in += int'(lane_drive[l].valid);
    end
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q[0] <= r1_take ? 3'(lanes_in) : 3'd0;
      inflight_q[1] <= inflight_q[0];
    end
  end

  // Commit group, oldest first, never past an unresolved branch or in a walk
  logic [2:0] commit_count;
  logic [CommitWidth-1:0] commit_write;
  areg_t [CommitWidth-1:0] commit_dst;
  ptag_t [CommitWidth-1:0] commit_tag;

  assign commit_count = {1'b0, commit_group};

  always_comb begin
    if (rst_n) begin
      assume (commit_count <= count_q && commit_count <= 3'd2);
      if (walk.pause[0]) begin
        assume (commit_count == '0);
      end
    end
    commit_write = '0;
    commit_dst   = '0;
    commit_tag   = '0;
    for (int i = 0; i < 2; i++) begin
      fv_entry_t entry;
      entry = entry_q[slot_at(head_q, i)];
      if (rst_n && i < int'(commit_count)) begin
        assume (!entry.branch || entry.resolved);
        commit_write[i] = entry.dst.valid;
        commit_dst[i]   = entry.dst.areg;
        commit_tag[i]   = entry.dst.tag;
      end
    end
  end

  map_t [NumThreads-1:0] arch_map;
  heads_t [NumThreads-1:0] commit_head;

  dsc_rob_map u_rob_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (commit_write),
      .thread     (1'b0),
      .dst        (commit_dst),
      .tag        (commit_tag),
      .arch_map   (arch_map),
      .commit_head(commit_head),
      .free_list  (releases)
  );

  assign arch_map_drive         = arch_map;
  assign walk_commit_head_drive = commit_head;

  // A resolution names an unresolved branch still in the buffer, which its
  // lane of cycle 0 already named, so the branch entered a cycle before
  slot_t resolved_slot;
  int resolved_offset;
  logic [RobSlots-1:0] entered_q;

  assign resolved_slot   = slot_t'(resolve_res[0].rob_id);
  assign resolved_offset = int'(slot_t'(resolved_slot - head_q));

  always_comb begin
    if (rst_n && resolve_valid[0]) begin
      assume (resolve_res[0].rob_id == rob_id_t'(resolved_slot));
      assume (resolved_offset < int'(count_q));
      assume (!entered_q[resolved_slot]);
      assume (entry_q[resolved_slot].branch && !entry_q[resolved_slot].resolved);
      assume (resolve_res[0].age == entry_q[resolved_slot].age);
      assume (resolve_res[0].ckpt == entry_q[resolved_slot].ckpt);
    end
  end

  // Walk of the entries up to the branch, two a cycle at most. A start is
  // taken in any cycle, that of its own partial flush included, and the
  // read-out goes on while the thread's commit is paused and it is not
  // flushed, as in the ROB.
  logic walking_q;
  logic walk_go;
  logic [2:0] walk_next_q;
  logic [2:0] walk_last_q;

  assign walk_go = walking_q && !walk.start && walk.pause[0] && !flush_valid[0];

  always_comb begin
    walk_lane_valid_drive = '0;
    walk_lane_drive       = '0;
    walk_keep_drive       = '0;
    walk_done_drive       = 1'b0;
    if (walk_go) begin
      for (int i = 0; i < 2; i++) begin
        fv_entry_t entry;
        entry = entry_q[slot_at(head_q, int'(walk_next_q) + i)];
        if (int'(walk_next_q) + i <= int'(walk_last_q) && (i == 0 || walk_lane[0].valid)) begin
          walk_lane_valid_drive[i] = 1'b1;
          walk_lane_drive[i]       = entry.dst;
          if (entry.branch && !entry.resolved && entry.ckpt.valid) begin
            walk_keep_drive[entry.ckpt.id] = 1'b1;
          end
          if (int'(walk_next_q) + i == int'(walk_last_q)) begin
            walk_done_drive = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (walk.start && walk.thread == 1'b0) begin
      walking_q   <= 1'b1;
      walk_next_q <= '0;
      walk_last_q <= 3'(slot_t'(slot_t'(walk.last) - head_q));
    end else if (!walk_go || walk_done_drive) begin
      walking_q <= 1'b0;
    end else begin
      walk_next_q <= walk_next_q + 3'(walk_lane_valid_drive[0]) + 3'(walk_lane_valid_drive[1]);
    end
  end

  // Buffer contents
  always_ff @(posedge clk) begin
    logic [2:0] count;
    slot_t head;
    if (!rst_n) begin
      head_q     <= '0;
      count_q    <= '0;
      age_next_q <= '0;
      entered_q  <= '0;
    end else begin
      head  = slot_at(head_q, int'(commit_count));
      count = count_q - commit_count;
      entered_q <= '0;
      if (resolve_valid[0]) begin
        entry_q[resolved_slot].resolved <= 1'b1;
        if (resolve_res[0].mispredict) begin
          count = 3'(resolved_offset + 1) - commit_count;
        end
      end
      if (full_flush) begin
        count = '0;
      end else if (rename.valid && rename.thread == 1'b0) begin
        for (int l = 0; l < BundleWidth; l++) begin
          if (rename.lane_valid[l]) begin
            entered_q[slot_at(head, int'(count))] <= 1'b1;
            entry_q[slot_at(head, int'(count))] <= '{
                dst: '{
                    valid: rename.lane[l].dst_tag.valid,
                    areg: rename.lane[l].uop.dst.areg,
                    tag: rename.lane[l].dst_tag.tag
                },
                branch: rename.lane[l].uop.fu inside {FuBr, FuJalr},
                resolved: 1'b0,
                ckpt: rename.lane[l].ckpt,
                age: age_next_q + age_t'(l)
            };
            count = count + 3'd1;
          end
        end
        age_next_q <= age_t'(age_next_q + age_t'(BundleWidth));
      end
      head_q  <= head;
      count_q <= count;
    end
  end

  // A walk's first and last map writes reach the map in the cycle after
  // they are sent
  logic walk_written_q;
  logic walk_ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_written_q <= 1'b0;
      walk_ended_q   <= 1'b0;
    end else begin
      walk_written_q <= walk_lane_valid_drive[0];
      walk_ended_q   <= walk_done_drive;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_walk_written : cover (walk_written_q);
      c_walk_ended : cover (walk_ended_q);
    end
  end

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
            if (u_rob_map.map_q[t][r].fp == 1'(c) && int'(u_rob_map.map_q[t][r].idx) == p) begin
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
        if (rst_n && !line_active_q && !mispredict) begin
          assert (speculative_ok[t][c]);
        end
      end
    end
  end
`endif
`endif

endmodule
