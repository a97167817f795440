// =============================================================================
// dsc_rat.sv : speculative maps and rename stages R1 to R3
// =============================================================================

module dsc_rat
  import dsc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          dsc_bundle_if.rename bundle,
          dsc_rename_if.rat    rename,
          dsc_alloc_if.rat     alloc,
          dsc_ckpt_if.rat      ckpt,
          dsc_flush_if.unit    flush,
          dsc_event_if.rat     events
);

  localparam int NumLaneSrcs = BundleWidth * NumSrcs;
  localparam int PosWidth = $clog2(NumLaneSrcs);

  typedef logic [ArchIndexWidth-1:0] map_idx_t;

  // Per-line record of a trace: live-in tags by map index, new tags by slot
  typedef ptag_t [NumArchRegs-1:0] livein_record_t;
  typedef ptag_t [TraceSlots-1:0] slot_record_t;

  // ===========================================================================
  // State
  // ===========================================================================

  map_t [NumThreads-1:0] map_q;
  livein_record_t [NumThreads-1:0][1:0] livein_q;
  slot_record_t [NumThreads-1:0][1:0] slot_q;

  // ===========================================================================
  // R1 lane decode
  // ===========================================================================

  logic r1_go;
  map_t r1_map;

  // A flush or a repair of the thread squashes its bundles in R1 to R3
  assign r1_go  = rst_n && bundle.valid && !flush.valid[bundle.thread] && !ckpt.hold[bundle.thread];
  assign r1_map = map_q[bundle.thread];

  logic [BundleWidth-1:0] dst_valid;
  logic [BundleWidth-1:0] map_write;
  areg_t [BundleWidth-1:0] dst_areg;

  logic [BundleWidth-1:0][NumSrcs-1:0] src_read;
  logic [BundleWidth-1:0][NumSrcs-1:0] src_local;
  logic [BundleWidth-1:0][NumSrcs-1:0] src_livein;
  areg_t [BundleWidth-1:0][NumSrcs-1:0] src_areg;

  for (genvar l = 0; l < BundleWidth; l++) begin : g_lane_decode
    assign dst_valid[l] = bundle.lane[l].valid && is_renamed(bundle.lane[l].uop.dst);
    assign dst_areg[l] = bundle.lane[l].uop.dst.areg;

    // Trace lanes write the map only for live-outs
    assign map_write[l] = dst_valid[l] && (!bundle.trace || bundle.lane[l].last_writer[TraceExits-1]);

    for (genvar s = 0; s < NumSrcs; s++) begin : g_src
      tsrc_t     tsrc;
      areg_ref_t trace_ref;

      assign tsrc      = bundle.lane[l].tsrc[s];
      assign trace_ref = '{valid: 1'b1, areg: areg_t'(tsrc.value)};

      always_comb begin
        src_read[l][s]   = 1'b0;
        src_local[l][s]  = 1'b0;
        src_livein[l][s] = 1'b0;
        src_areg[l][s]   = bundle.lane[l].uop.src[s].areg;
        if (bundle.lane[l].valid) begin
          if (bundle.trace) begin
            src_areg[l][s] = trace_ref.areg;
            unique case (tsrc.kind)
              SrcLiveFirst: src_read[l][s] = is_renamed(trace_ref);
              SrcLiveIn:    src_livein[l][s] = is_renamed(trace_ref);
              SrcLocal:     src_local[l][s] = 1'b1;
              default:      ;
            endcase
          end else begin
            src_read[l][s] = is_renamed(bundle.lane[l].uop.src[s]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // R1 tag allocation
  // ===========================================================================

  ptag_t [BundleWidth-1:0] new_tag;
  ptag_t [BundleWidth-1:0] int_lane_tag;
  ptag_t [BundleWidth-1:0] fp_lane_tag;

  // Each class keeps its rank one-hot, shifted by every lane that takes a
  // tag of the class, so the tag choice is a select rather than a carry chain.
  // The map writes take the tag of the entry's own class, ungated, because
  // only a lane of that class writes the entry.
  always_comb begin
    logic [BundleWidth-1:0] int_rank;
    logic [BundleWidth-1:0] fp_rank;
    int_rank     = BundleWidth'(1);
    fp_rank      = BundleWidth'(1);
    new_tag      = '0;
    int_lane_tag = '0;
    fp_lane_tag  = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      for (int k = 0; k < BundleWidth; k++) begin
        if (fp_rank[k]) begin
          fp_lane_tag[l] = fp_lane_tag[l] | alloc.fp_tag[bundle.thread][k];
        end
        if (int_rank[k]) begin
          int_lane_tag[l] = int_lane_tag[l] | alloc.int_tag[bundle.thread][k];
        end
      end
      if (dst_valid[l]) begin
        new_tag[l] = dst_areg[l].fp ? fp_lane_tag[l] : int_lane_tag[l];
      end
      if (dst_valid[l] && dst_areg[l].fp) begin
        fp_rank = fp_rank << 1;
      end
      if (dst_valid[l] && !dst_areg[l].fp) begin
        int_rank = int_rank << 1;
      end
    end
  end

  assign alloc.pop       = r1_go;
  assign alloc.thread    = bundle.thread;
  assign alloc.int_count = bundle.int_dsts;
  assign alloc.fp_count  = bundle.fp_dsts;

  // ===========================================================================
  // R1 map read ports
  // ===========================================================================

  // Every source has its own read mux, and at most RatReadPorts of them are
  // enabled in a cycle. A mux per source, rather than twelve shared ports,
  // keeps a rank count over the eighteen sources out of R1. The index of a
  // source that reads nothing is held at zero, and bundle.trace chooses
  // between the paths last, because it fans out to every source.
  logic [BundleWidth-1:0][NumSrcs-1:0] trace_read;
  logic [BundleWidth-1:0][NumSrcs-1:0] decode_read;
  map_idx_t [BundleWidth-1:0][NumSrcs-1:0] src_index;
  ptag_t [BundleWidth-1:0][NumSrcs-1:0] src_data;

  for (genvar l = 0; l < BundleWidth; l++) begin : g_read
    for (genvar s = 0; s < NumSrcs; s++) begin : g_src
      areg_ref_t trace_ref;
      logic      trace_first;
      map_idx_t  trace_index;
      map_idx_t  decode_index;

      assign trace_ref = '{valid: 1'b1, areg: areg_t'(bundle.lane[l].tsrc[s].value)};
      assign trace_first = bundle.lane[l].valid && bundle.lane[l].tsrc[s].kind == SrcLiveFirst;
      assign trace_read[l][s] = trace_first && is_renamed(trace_ref);
      assign decode_read[l][s] = bundle.lane[l].valid && is_renamed(bundle.lane[l].uop.src[s]);

      assign trace_index = trace_read[l][s] ? map_index(trace_ref.areg) : '0;
      assign decode_index = decode_read[l][s] ? map_index(bundle.lane[l].uop.src[s].areg) : '0;
      assign src_index[l][s] = bundle.trace ? trace_index : decode_index;
      assign src_data[l][s] = r1_map[src_index[l][s]];
    end
  end

  // Previous mapping of decode-path destinations, through the write ports
  ptag_t [DecodeWidth-1:0] old_data;

  for (genvar l = 0; l < DecodeWidth; l++) begin : g_old
    assign old_data[l] = r1_map[map_index(dst_areg[l])];
  end

  // ===========================================================================
  // R1 intra-bundle compare
  // ===========================================================================

  // Producer of each map-read source: the newest older lane writing the same
  // register; on the trace path only live-outs of the bundle's other line
  logic [BundleWidth-1:0][NumSrcs-1:0][BundleWidth-1:0] src_bypass;
  logic [BundleWidth-1:0][NumSrcs-1:0] livein_hit;
  logic [BundleWidth-1:0][NumSrcs-1:0][PosWidth-1:0] livein_pos;
  logic [BundleWidth-1:0][BundleWidth-1:0] prev_bypass;

  always_comb begin
    src_bypass  = '0;
    livein_hit  = '0;
    livein_pos  = '0;
    prev_bypass = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        for (int j = 0; j < l; j++) begin
          if (src_read[l][s] && map_write[j] && dst_areg[j] == src_areg[l][s] &&
              (!bundle.trace || bundle.lane[j].line != bundle.lane[l].line)) begin
            src_bypass[l][s]    = '0;
            src_bypass[l][s][j] = 1'b1;
          end
        end

        // A later use of a live-in takes the first use in the same bundle
        for (int j = BundleWidth - 1; j >= 0; j--) begin
          for (int u = NumSrcs - 1; u >= 0; u--) begin
            if (j <= l && src_livein[l][s] && src_read[j][u] &&
                src_areg[j][u] == src_areg[l][s] &&
                bundle.lane[j].line == bundle.lane[l].line) begin
              livein_hit[l][s] = 1'b1;
              livein_pos[l][s] = PosWidth'(j * NumSrcs + u);
            end
          end
        end
      end

      for (int j = 0; j < l; j++) begin
        if (!bundle.trace && dst_valid[l] && map_write[j] && dst_areg[j] == dst_areg[l]) begin
          prev_bypass[l]    = '0;
          prev_bypass[l][j] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // R1 map writes and checkpoint snapshots
  // ===========================================================================

  // Map as left by the lanes below a limit: trace starts take the map before
  // their own line's writes, a decode group the map after all of them
  function automatic map_t merge_map(map_t base, logic [BundleWidth-1:0] lane_write,
                                     map_idx_t [BundleWidth-1:0] index,
                                     ptag_t [BundleWidth-1:0] tag);
    map_t merged;
    merged = base;
    for (int l = 0; l < BundleWidth; l++) begin
      if (lane_write[l]) begin
        merged[index[l]] = tag[l];
      end
    end
    return merged;
  endfunction

  logic [BundleWidth-1:0] start_lane;
  logic [1:0][BundleWidth-1:0] snap_mask;
  map_t r1_map_next;

  always_comb begin
    logic found;
    for (int l = 0; l < BundleWidth; l++) begin
      start_lane[l] = bundle.lane[l].valid && bundle.lane[l].trace_start;
    end

    snap_mask = '0;
    found     = 1'b0;
    for (int l = 0; l < BundleWidth; l++) begin
      if (start_lane[l]) begin
        if (!found) begin
          snap_mask[0] = (BundleWidth)'((1 << l) - 1);
        end else begin
          snap_mask[1] = (BundleWidth)'((1 << l) - 1);
        end
        found = 1'b1;
      end
    end
    if (!bundle.trace) begin
      snap_mask[0] = '1;
    end
  end

  // Each map entry compares the lanes' destinations with its own register,
  // which keeps the index arithmetic and the x0 test off the map write
  logic [BundleWidth-1:0] map_lane;
  logic [NumArchRegs-1:0] r1_write;

  for (genvar l = 0; l < BundleWidth; l++) begin : g_map_lane
    assign map_lane[l] = bundle.lane[l].valid && bundle.lane[l].uop.dst.valid
        && (!bundle.trace || bundle.lane[l].last_writer[TraceExits-1]);
  end

  always_comb begin
    r1_write    = '0;
    r1_map_next = '0;
    for (int r = 0; r < NumArchRegs; r++) begin
      areg_t entry_areg;
      entry_areg = (r < NumIntArchRegs) ? '{fp: 1'b0, num: 5'(r + 1)}
                                        : '{fp: 1'b1, num: 5'(r - NumIntArchRegs)};
      for (int l = 0; l < BundleWidth; l++) begin
        if (map_lane[l] && dst_areg[l] == entry_areg) begin
          r1_write[r]    = 1'b1;
          r1_map_next[r] = (r < NumIntArchRegs) ? int_lane_tag[l] : fp_lane_tag[l];
        end
      end
    end
  end

  for (genvar l = 0; l < BundleWidth; l++) begin : g_ckpt_tag
    assign ckpt.new_tag[l] = '{valid: dst_valid[l], tag: new_tag[l]};
  end

  // ===========================================================================
  // Map and slot records
  // ===========================================================================

  // Slot record writes of the bundle. The slots of one line in a bundle are
  // distinct, so the lane tags are merged without priority.
  logic  [1:0][TraceSlots-1:0] slot_write;
  ptag_t [1:0][TraceSlots-1:0] slot_tag;

  always_comb begin
    slot_write = '0;
    slot_tag   = '0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < TraceSlots; k++) begin
        for (int l = 0; l < BundleWidth; l++) begin
          if (bundle.trace && dst_valid[l] && bundle.lane[l].line == 1'(p) &&
              bundle.lane[l].slot == slot_idx_t'(k)) begin
            slot_write[p][k] = 1'b1;
            slot_tag[p][k]   = slot_tag[p][k] | new_tag[l];
          end
        end
      end
    end
  end

  // The trace records take no repair hold, which arrives late from the
  // resolution lane. A held bundle is younger than the repairing branch, and
  // every record entry is written by its own line before any use reads it,
  // so a record written in reset is harmless and the reset is left out.
  logic r1_record;

  assign r1_record = bundle.valid && !flush.valid[bundle.thread];

  for (genvar t = 0; t < NumThreads; t++) begin : g_map
    logic r1_record_here;

    assign r1_record_here = r1_record && bundle.thread == thread_t'(t);

    // Full flush over repair restore over walk over rename. Each entry is
    // written on its own, and the repair hold comes last, because it arrives
    // late from the resolution lane.
    logic full_flush;
    logic walk_here;

    assign full_flush = flush.valid[t] && flush.all[t];
    assign walk_here  = ckpt.walk && ckpt.walk_thread == thread_t'(t);

    for (genvar r = 0; r < NumArchRegs; r++) begin : g_entry
      localparam ptag_t IntResetTag = '{fp: 1'b0, idx: preg_idx_t'(t * IntPregsPerThr + r)};
      localparam ptag_t FpResetTag = '{
          fp: 1'b1,
          idx: preg_idx_t'(t * FpPregsPerThr + r - NumIntArchRegs)
      };
      localparam ptag_t ResetTag = (r < NumIntArchRegs) ? IntResetTag : FpResetTag;

      logic  walk_hit;
      ptag_t walk_tag;
      logic  r1_take;

      always_comb begin
        walk_hit = 1'b0;
        walk_tag = '0;
        for (int w = 0; w < WalkWidth; w++) begin
          if (ckpt.walk_write[w].valid && map_index(ckpt.walk_write[w].areg) == map_idx_t'(r)) begin
            walk_hit = 1'b1;
            walk_tag = ckpt.walk_write[w].tag;
          end
        end
      end

      // The rename write is taken first, since its tag comes last through
      // the rank chain, and its enable carries the higher priorities
      assign r1_take = rst_n && r1_record_here && r1_write[r] && !ckpt.hold[t] && !full_flush
          && !ckpt.restore[t] && !walk_here;

      always_ff @(posedge clk) begin
        if (r1_take) begin
          map_q[t][r] <= r1_map_next[r];
        end else if (!rst_n) begin
          map_q[t][r] <= ResetTag;
        end else if (full_flush) begin
          map_q[t][r] <= flush.arch_map[t][r];
        end else if (ckpt.restore[t]) begin
          map_q[t][r] <= ckpt.restore_map[t][r];
        end else if (walk_here && walk_hit) begin
          map_q[t][r] <= walk_tag;
        end
      end
    end

    // New tags by slot, written in R1 and read by local sources from R2 on
    for (genvar p = 0; p < 2; p++) begin : g_line
      for (genvar k = 0; k < TraceSlots; k++) begin : g_slot
        always_ff @(posedge clk) begin
          if (r1_record_here && slot_write[p][k]) begin
            slot_q[t][p][k] <= slot_tag[p][k];
          end
        end
      end
    end
  end

  // ===========================================================================
  // R1 to R2
  // ===========================================================================

  logic r2_valid;
  thread_t r2_thread;
  logic r2_trace;
  ctx_t r2_ctx;
  bundle_lane_t [BundleWidth-1:0] r2_lane;
  ptag_t [BundleWidth-1:0] r2_new_tag;
  logic [BundleWidth-1:0] r2_dst_valid;
  ptag_t [BundleWidth-1:0][NumSrcs-1:0] r2_src_data;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_read;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_local;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_livein;
  areg_t [BundleWidth-1:0][NumSrcs-1:0] r2_src_areg;
  logic [BundleWidth-1:0][NumSrcs-1:0][BundleWidth-1:0] r2_src_bypass;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_livein_hit;
  logic [BundleWidth-1:0][NumSrcs-1:0][PosWidth-1:0] r2_livein_pos;
  logic [BundleWidth-1:0][BundleWidth-1:0] r2_prev_bypass;
  ptag_t [DecodeWidth-1:0] r2_old_data;
  ckpt_ref_t [BundleWidth-1:0] r2_ckpt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_go;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_go) begin
      r2_thread      <= bundle.thread;
      r2_trace       <= bundle.trace;
      r2_ctx         <= bundle.ctx;
      r2_lane        <= bundle.lane;
      r2_new_tag     <= new_tag;
      r2_dst_valid   <= dst_valid;
      r2_src_read    <= src_read;
      r2_src_local   <= src_local;
      r2_src_livein  <= src_livein;
      r2_src_areg    <= src_areg;
      r2_src_bypass  <= src_bypass;
      r2_livein_hit  <= livein_hit;
      r2_livein_pos  <= livein_pos;
      r2_prev_bypass <= prev_bypass;
      r2_old_data    <= old_data;
      r2_ckpt        <= ckpt.lane_ckpt;
    end
  end

  // Map reads are clocked only on enabled sources, held or not
  for (genvar l = 0; l < BundleWidth; l++) begin : g_src_q
    for (genvar s = 0; s < NumSrcs; s++) begin : g_src
      always_ff @(posedge clk) begin
        if (bundle.valid && src_read[l][s]) begin
          r2_src_data[l][s] <= src_data[l][s];
        end
      end
    end
  end

  // ===========================================================================
  // Bundle ahead of dispatch
  // ===========================================================================

  // Dispatch steers a bundle to the banks in its R3 cycle, so the lanes' steering classes are
  // decoded here and registered beside R2, with the same squash as R1 and R2
  logic                   ahead_valid_q;
  thread_t                ahead_thread_q;
  steer_t                 ahead_steer_q;
  logic [BundleWidth-1:0] ahead_lane;
  fu_e  [BundleWidth-1:0] ahead_fu;

  always_comb begin
    for (int l = 0; l < BundleWidth; l++) begin
      ahead_lane[l] = bundle.lane[l].valid;
      ahead_fu[l]   = bundle.lane[l].uop.fu;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
    end else begin
      ahead_valid_q <= r1_go;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_go) begin
      ahead_thread_q <= bundle.thread;
    end
  end

  // The counts stay one-hot in every cycle, because the banks pick their places by them
  // whether or not a bundle is announced, so reset leaves an empty bundle's steering
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_steer_q <= steer_of('0, '{default: FuAlu});
    end else if (r1_go) begin
      ahead_steer_q <= steer_of(ahead_lane, ahead_fu);
    end
  end

  // The announcement only steers the banks' places and rooms, whose registers reset
  // clears, so it takes the flush without the reset's to keep rst_n off the steering path
  assign rename.next_valid  = ahead_valid_q && !flush.squash[ahead_thread_q]
      && !ckpt.hold[ahead_thread_q];
  assign rename.next_thread = ahead_thread_q;
  assign rename.next_steer  = ahead_steer_q;

  // ===========================================================================
  // R2 checkpoint snapshots
  // ===========================================================================

  // The snapshots are merged in R2 from the map as R1 read it and the R1 lane
  // writes, which keeps the map merge off the bundle path. The checkpoint
  // unit stores them one cycle after its R1 capture, before any repair can
  // name the new entry. The registers load on any bundle, held or not,
  // because only a bundle that took a checkpoint is read back.
  map_t                                        snap_base_q;
  logic     [            1:0][BundleWidth-1:0] snap_write_q;
  map_idx_t [BundleWidth-1:0]                  r2_dst_index;

  always_ff @(posedge clk) begin
    if (bundle.valid) begin
      snap_base_q     <= r1_map;
      snap_write_q[0] <= map_write & snap_mask[0];
      snap_write_q[1] <= map_write & snap_mask[1];
    end
  end

  for (genvar l = 0; l < BundleWidth; l++) begin : g_dst_index
    assign r2_dst_index[l] = map_index(r2_lane[l].uop.dst.areg);
  end

  assign ckpt.snap[0] = merge_map(snap_base_q, snap_write_q[0], r2_dst_index, r2_new_tag);
  assign ckpt.snap[1] = merge_map(snap_base_q, snap_write_q[1], r2_dst_index, r2_new_tag);

  // ===========================================================================
  // R2 source select
  // ===========================================================================

  map_idx_t [BundleWidth-1:0][NumSrcs-1:0] r2_src_index;

  for (genvar l = 0; l < BundleWidth; l++) begin : g_src_index
    for (genvar s = 0; s < NumSrcs; s++) begin : g_src
      assign r2_src_index[l][s] = map_index(r2_src_areg[l][s]);
    end
  end

  logic r2_go;
  ptag_t [NumLaneSrcs-1:0] first_tag;
  ptag_ref_t [BundleWidth-1:0][NumSrcs-1:0] r2_src_tag;
  ptag_t [BundleWidth-1:0] r2_prev_tag;

  assign r2_go = rst_n && r2_valid && !flush.valid[r2_thread] && !ckpt.hold[r2_thread];

  // Live-in records also take no hold, as in R1
  logic r2_record;

  assign r2_record = r2_valid && !flush.valid[r2_thread];

  always_comb begin
    for (int l = 0; l < BundleWidth; l++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        first_tag[l*NumSrcs+s] = r2_src_data[l][s];
        for (int j = 0; j < BundleWidth; j++) begin
          if (r2_src_bypass[l][s][j]) begin
            first_tag[l*NumSrcs+s] = r2_new_tag[j];
          end
        end
      end
    end
  end

  always_comb begin
    r2_src_tag  = '0;
    r2_prev_tag = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        r2_src_tag[l][s].valid = r2_src_read[l][s] || r2_src_local[l][s] || r2_src_livein[l][s];
        if (r2_src_read[l][s]) begin
          r2_src_tag[l][s].tag = first_tag[l*NumSrcs+s];
        end else if (r2_src_local[l][s]) begin
          r2_src_tag[l][s].tag =
              slot_q[r2_thread][r2_lane[l].line][slot_idx_t'(r2_lane[l].tsrc[s].value)];
        end else if (r2_src_livein[l][s]) begin
          if (r2_livein_hit[l][s]) begin
            r2_src_tag[l][s].tag = first_tag[r2_livein_pos[l][s]];
          end else begin
            r2_src_tag[l][s].tag = livein_q[r2_thread][r2_lane[l].line][r2_src_index[l][s]];
          end
        end
      end

      if (l < DecodeWidth) begin
        r2_prev_tag[l] = r2_old_data[l];
      end
      for (int j = 0; j < BundleWidth; j++) begin
        if (r2_prev_bypass[l][j]) begin
          r2_prev_tag[l] = r2_new_tag[j];
        end
      end
    end
  end

  // First-use live-in tags, written in R2 and read by later uses from R2 on
  for (genvar t = 0; t < NumThreads; t++) begin : g_livein
    for (genvar p = 0; p < 2; p++) begin : g_line
      for (genvar r = 0; r < NumArchRegs; r++) begin : g_reg
        always_ff @(posedge clk) begin
          for (int l = 0; l < BundleWidth; l++) begin
            for (int s = 0; s < NumSrcs; s++) begin
              if (r2_record && r2_trace && r2_thread == thread_t'(t) && r2_src_read[l][s] &&
                  r2_lane[l].line == 1'(p) && r2_src_index[l][s] == map_idx_t'(r)) begin
                livein_q[t][p][r] <= first_tag[l*NumSrcs+s];
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // R2 to R3
  // ===========================================================================

  logic r3_valid;
  thread_t r3_thread;
  logic r3_trace;
  ctx_t r3_ctx;
  logic [BundleWidth-1:0] r3_lane_valid;
  ren_uop_t [BundleWidth-1:0] r3_lane;
  logic [BundleWidth-1:0] r3_block_start;
  logic [BundleWidth-1:0] r3_block_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_go;
    end
  end

  // R3 takes the payload of every bundle in R2, because the hold is late
  always_ff @(posedge clk) begin
    if (r2_valid) begin
      r3_thread <= r2_thread;
      r3_trace  <= r2_trace;
      r3_ctx    <= r2_ctx;
      for (int l = 0; l < BundleWidth; l++) begin
        r3_lane_valid[l]    <= r2_lane[l].valid;
        r3_block_start[l]   <= r2_lane[l].block_start;
        r3_block_end[l]     <= r2_lane[l].block_end;
        r3_lane[l].uop      <= r2_lane[l].uop;
        r3_lane[l].fetch_id <= r2_lane[l].fetch_id;
        r3_lane[l].trace    <= r2_trace;
        r3_lane[l].src_tag  <= r2_src_tag[l];
        r3_lane[l].dst_tag  <= '{valid: r2_dst_valid[l], tag: r2_new_tag[l]};
        r3_lane[l].prev_tag <= r2_trace ? '0 : r2_prev_tag[l];
        r3_lane[l].ckpt     <= r2_ckpt[l];
      end
    end
  end

  // ===========================================================================
  // R3 to dispatch
  // ===========================================================================

  // The ready table marks every valid dst_tag busy at the end of this cycle,
  // before dispatch reads it for this bundle and the ones behind it
  assign rename.valid       = rst_n && r3_valid && !flush.valid[r3_thread] && !ckpt.hold[r3_thread];
  assign rename.thread      = r3_thread;
  assign rename.trace       = r3_trace;
  assign rename.ctx         = r3_ctx;
  assign rename.lane_valid  = r3_lane_valid;
  assign rename.lane        = r3_lane;
  assign rename.block_start = r3_block_start;
  assign rename.block_end   = r3_block_end;

  // Dispatch reads the ready table for these sources in the cycle before D
  assign rename.next_src_tag = r2_src_tag;

  // ===========================================================================
  // Events
  // ===========================================================================

  logic [PosWidth-1:0] trace_reads;
  logic [3:0] read_count;

  assign trace_reads = PosWidth'($countones(trace_read));
  assign read_count  = (trace_reads > PosWidth'(RatReadPorts)) ? 4'(RatReadPorts) : 4'(trace_reads);

  for (genvar t = 0; t < NumThreads; t++) begin : g_event
    assign events.map_reads[t] =
        (r1_go && bundle.trace && bundle.thread == thread_t'(t)) ? read_count : 4'd0;
  end

endmodule
