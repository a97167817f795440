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
  localparam int PortWidth = $clog2(RatReadPorts);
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
  map_idx_t [BundleWidth-1:0] dst_index;

  logic [BundleWidth-1:0][NumSrcs-1:0] src_read;
  logic [BundleWidth-1:0][NumSrcs-1:0] src_local;
  logic [BundleWidth-1:0][NumSrcs-1:0] src_livein;
  areg_t [BundleWidth-1:0][NumSrcs-1:0] src_areg;

  for (genvar l = 0; l < BundleWidth; l++) begin : g_lane_decode
    assign dst_valid[l] = bundle.lane[l].valid && is_renamed(bundle.lane[l].uop.dst);
    assign dst_areg[l] = bundle.lane[l].uop.dst.areg;
    assign dst_index[l] = map_index(dst_areg[l]);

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

  always_comb begin
    logic [2:0] int_rank;
    logic [2:0] fp_rank;
    int_rank = '0;
    fp_rank  = '0;
    new_tag  = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      if (dst_valid[l]) begin
        if (dst_areg[l].fp) begin
          new_tag[l] = alloc.fp_tag[bundle.thread][fp_rank];
          fp_rank    = fp_rank + 3'd1;
        end else begin
          new_tag[l] = alloc.int_tag[bundle.thread][int_rank];
          int_rank   = int_rank + 3'd1;
        end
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

  // Enabled reads take the ports in lane order, so a trace bundle with at
  // most twelve first-use live-ins fits any spread over the eighteen sources
  logic [BundleWidth-1:0][NumSrcs-1:0][PortWidth-1:0] src_port;
  logic [RatReadPorts-1:0] port_enable;
  map_idx_t [RatReadPorts-1:0] port_index;
  ptag_t [RatReadPorts-1:0] port_data;

  always_comb begin
    logic [PosWidth-1:0] rank;
    rank        = '0;
    src_port    = '0;
    port_enable = '0;
    port_index  = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        if (src_read[l][s] && r1_go) begin
          src_port[l][s] = PortWidth'(rank);
          if (rank < PosWidth'(RatReadPorts)) begin
            port_enable[rank[PortWidth-1:0]] = 1'b1;
            port_index[rank[PortWidth-1:0]]  = map_index(src_areg[l][s]);
          end
          rank = rank + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < RatReadPorts; p++) begin : g_port
    assign port_data[p] = r1_map[port_index[p]];
  end

  // Previous mapping of decode-path destinations, through the write ports
  ptag_t [DecodeWidth-1:0] old_data;

  for (genvar l = 0; l < DecodeWidth; l++) begin : g_old
    assign old_data[l] = r1_map[dst_index[l]];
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

  assign r1_map_next  = merge_map(r1_map, map_write, dst_index, new_tag);
  assign ckpt.snap[0] = merge_map(r1_map, map_write & snap_mask[0], dst_index, new_tag);
  assign ckpt.snap[1] = merge_map(r1_map, map_write & snap_mask[1], dst_index, new_tag);

  for (genvar l = 0; l < BundleWidth; l++) begin : g_ckpt_tag
    assign ckpt.new_tag[l] = '{valid: dst_valid[l], tag: new_tag[l]};
  end

  // ===========================================================================
  // Map and slot records
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_map
    logic r1_here;

    assign r1_here = r1_go && bundle.thread == thread_t'(t);

    // Full flush over repair restore over walk over rename
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int r = 0; r < NumArchRegs; r++) begin
          if (r < 31) begin
            map_q[t][r] <= '{fp: 1'b0, idx: preg_idx_t'(t * IntPregsPerThr + r)};
          end else begin
            map_q[t][r] <= '{fp: 1'b1, idx: preg_idx_t'(t * FpPregsPerThr + r - 31)};
          end
        end
      end else if (flush.valid[t] && flush.all[t]) begin
        map_q[t] <= flush.arch_map[t];
      end else if (ckpt.restore[t]) begin
        map_q[t] <= ckpt.restore_map[t];
      end else if (ckpt.walk && ckpt.walk_thread == thread_t'(t)) begin
        for (int w = 0; w < WalkWidth; w++) begin
          if (ckpt.walk_write[w].valid) begin
            map_q[t][map_index(ckpt.walk_write[w].areg)] <= ckpt.walk_write[w].tag;
          end
        end
      end else if (r1_here) begin
        map_q[t] <= r1_map_next;
      end
    end

    // New tags by slot, written in R1 and read by local sources from R2 on
    for (genvar p = 0; p < 2; p++) begin : g_line
      for (genvar k = 0; k < TraceSlots; k++) begin : g_slot
        always_ff @(posedge clk) begin
          for (int l = 0; l < BundleWidth; l++) begin
            if (r1_here && bundle.trace && dst_valid[l] && bundle.lane[l].line == 1'(p) &&
                bundle.lane[l].slot == slot_idx_t'(k)) begin
              slot_q[t][p][k] <= new_tag[l];
            end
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
  ptag_t [RatReadPorts-1:0] r2_port_data;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_read;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_local;
  logic [BundleWidth-1:0][NumSrcs-1:0] r2_src_livein;
  areg_t [BundleWidth-1:0][NumSrcs-1:0] r2_src_areg;
  logic [BundleWidth-1:0][NumSrcs-1:0][PortWidth-1:0] r2_src_port;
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
      r2_src_port    <= src_port;
      r2_src_bypass  <= src_bypass;
      r2_livein_hit  <= livein_hit;
      r2_livein_pos  <= livein_pos;
      r2_prev_bypass <= prev_bypass;
      r2_old_data    <= old_data;
      r2_ckpt        <= ckpt.lane_ckpt;
    end
  end

  // Map reads are clocked only on enabled ports
  for (genvar p = 0; p < RatReadPorts; p++) begin : g_port_q
    always_ff @(posedge clk) begin
      if (port_enable[p]) begin
        r2_port_data[p] <= port_data[p];
      end
    end
  end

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

  always_comb begin
    for (int l = 0; l < BundleWidth; l++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        first_tag[l*NumSrcs+s] = r2_port_data[r2_src_port[l][s]];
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
              if (r2_go && r2_trace && r2_thread == thread_t'(t) && r2_src_read[l][s] &&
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

  always_ff @(posedge clk) begin
    if (r2_go) begin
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

  // ===========================================================================
  // Events
  // ===========================================================================

  logic [3:0] read_count;

  assign read_count = 4'($countones(port_enable));

  for (genvar t = 0; t < NumThreads; t++) begin : g_event
    assign events.map_reads[t] =
        (r1_go && bundle.trace && bundle.thread == thread_t'(t)) ? read_count : 4'd0;
  end

endmodule
