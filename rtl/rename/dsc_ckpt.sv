// =============================================================================
// dsc_ckpt.sv : rename checkpoints, repair and walk
// =============================================================================

module dsc_ckpt
  import dsc_pkg::*;
  import dsc_ckpt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          dsc_bundle_if.rename  bundle,
          dsc_ckpt_if.ckpt      ckpt,
          dsc_head_if.ckpt      heads,
          dsc_resolve_if.repair resolve,
          dsc_flush_if.unit     flush,
          dsc_walk_if.ckpt      walk,
          dsc_event_if.ckpt     events
);

  // Current trace checkpoint of one line parity
  typedef struct packed {
    logic     valid;
    ckpt_id_t id;
  } line_ckpt_t;

  // Slot of a trace line as it passes R1
  typedef struct packed {
    map_write_t            dst;
    logic [TraceExits-1:0] last_writer;
  } slot_entry_t;

  // Heads of one exit, on their way into the entry
  typedef struct packed {
    logic       write;
    ckpt_id_t   id;
    logic [1:0] exit;
    heads_t     heads;
  } exit_write_t;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [NumThreads-1:0][CkptsPerThread-1:0] used_q;
  logic [NumThreads-1:0][CkptsPerThread-1:0] open_q;
  logic [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] pending_q;
  line_ckpt_t [NumThreads-1:0][1:0] line_q;

  // Allocation order: bit d of row c is set when entry c was taken before d
  logic [NumThreads-1:0][CkptsPerThread-1:0][CkptsPerThread-1:0] older_q;

  map_t [NumThreads-1:0][CkptsPerThread-1:0] map_q;
  heads_t [NumThreads-1:0][CkptsPerThread-1:0] heads_q;
  logic [NumThreads-1:0][CkptsPerThread-1:0] trace_q;
  slot_store_t [NumThreads-1:0][CkptsPerThread-1:0][TraceSlots-1:0] slot_q;

  // The heads of each exit's repair, and the heads and exits of the line so
  // far, are formed as the records are written, which keeps the slot count
  // and the exit positions off the cycle-1 repair
  heads_t [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] exit_heads_q;
  heads_t [NumThreads-1:0][CkptsPerThread-1:0] run_heads_q;
  logic [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] seen_q;

  // Two slots of the registered repair merged into one register, for the
  // checker
  logic [NumThreads-1:0] merge_overlap;

  // Repair and walk requests of cycle 1, per thread
  logic [NumThreads-1:0] repair_start;
  logic [NumThreads-1:0] hold;
  logic [NumThreads-1:0] rename_hold;
  logic [NumThreads-1:0] walk_request;

  // Kills of the walk port, and the port
  logic [NumThreads-1:0] full_flush;
  logic [NumThreads-1:0] recovery_kill;
  logic [NumThreads-1:0] start_kill;
  logic [NumThreads-1:0] walk_wait;
  logic walk_active;
  thread_t walk_thread;
  heads_t walk_head_next;
  logic walk_end;
  logic [CkptsPerThread-1:0] walk_keep;

  // ===========================================================================
  // R1 requests
  // ===========================================================================

  logic r1_go;
  thread_t r1_thread;

  // rst_n clears first every register that marks a checkpoint taken, so the
  // reset stays out of the allocation
  assign r1_go     = bundle.valid && !flush.valid[bundle.thread] && !hold[bundle.thread];
  assign r1_thread = bundle.thread;

  // Conditional branches and indirect jumps are the covered control transfers
  logic [BundleWidth-1:0] covered;
  logic [1:0] start_want;
  logic [1:0] want;
  logic [1:0][BundleWidth-1:0] below;
  logic [1:0] start_line;

  always_comb begin
    logic found;
    for (int l = 0; l < BundleWidth; l++) begin
      covered[l] = bundle.lane[l].valid && (bundle.lane[l].uop.fu inside {FuBr, FuJalr}) &&
          (!bundle.trace || bundle.lane[l].exit_valid);
    end

    start_want = '0;
    below      = '0;
    start_line = '0;
    found      = 1'b0;
    if (bundle.trace) begin
      for (int l = 0; l < BundleWidth; l++) begin
        if (bundle.lane[l].valid && bundle.lane[l].trace_start) begin
          if (!found) begin
            start_want[0] = 1'b1;
            below[0]      = (BundleWidth)'((1 << l) - 1);
            start_line[0] = bundle.lane[l].line;
          end else begin
            start_want[1] = 1'b1;
            below[1]      = (BundleWidth)'((1 << l) - 1);
            start_line[1] = bundle.lane[l].line;
          end
          found = 1'b1;
        end
      end
    end else begin
      start_want[0] = |covered;
      below[0]      = '1;
    end
  end

  assign want = start_want & {2{r1_go}};

  // ===========================================================================
  // R1 allocation
  // ===========================================================================

  // The two lowest free entries of the bundle's thread
  logic [CkptsPerThread-1:0] free_mask;
  logic [1:0] grant;
  logic [1:0] start_grant;
  ckpt_id_t [1:0] grant_id;

  assign free_mask = ~used_q[r1_thread];

  always_comb begin
    logic [1:0] found;
    found    = '0;
    grant_id = '0;
    for (int c = CkptsPerThread - 1; c >= 0; c--) begin
      if (free_mask[c]) begin
        grant_id[1] = grant_id[0];
        found[1]    = found[0];
        grant_id[0] = ckpt_id_t'(c);
        found[0]    = 1'b1;
      end
    end
    start_grant[0] = start_want[0] && found[0];
    start_grant[1] = start_want[1] && found[1];
    grant[0]       = want[0] && found[0];
    grant[1]       = want[1] && found[1];
  end

  // Heads at each capture point
  heads_t [1:0] capture_heads;

  for (genvar i = 0; i < 2; i++) begin : g_capture_heads
    always_comb begin
      logic [2:0] int_step;
      logic [2:0] fp_step;
      int_step = '0;
      fp_step  = '0;
      for (int l = 0; l < BundleWidth; l++) begin
        if (below[i][l] && ckpt.new_tag[l].valid) begin
          if (ckpt.new_tag[l].tag.fp) begin
            fp_step = fp_step + 3'd1;
          end else begin
            int_step = int_step + 3'd1;
          end
        end
      end
      capture_heads[i].int_ptr =
          int_advance(heads.head[r1_thread].int_ptr[IntPtrWidth-1:0], 5'(int_step));
      capture_heads[i].fp_ptr =
          fp_advance(heads.head[r1_thread].fp_ptr[FpPtrWidth-1:0], 5'(fp_step));
    end
  end

  // ===========================================================================
  // R1 lane references
  // ===========================================================================

  // A lane of a line started in this bundle takes that start's grant, a lane
  // of a line started earlier the line's current checkpoint
  line_ckpt_t [BundleWidth-1:0] lane_line;
  line_ckpt_t [BundleWidth-1:0] record_line;

  function automatic line_ckpt_t lane_line_of(int l, logic [1:0] lane_want,
                                              logic [1:0] lane_grant);
    line_ckpt_t line;
    line = line_q[r1_thread][bundle.lane[l].line];
    if (!open_q[r1_thread][line.id]) begin
      line.valid = 1'b0;
    end
    if (lane_want[0] && !below[0][l] && bundle.lane[l].line == start_line[0]) begin
      line = '{valid: lane_grant[0], id: grant_id[0]};
    end
    if (lane_want[1] && !below[1][l] && bundle.lane[l].line == start_line[1]) begin
      line = '{valid: lane_grant[1], id: grant_id[1]};
    end
    if (!bundle.trace) begin
      line = '{valid: lane_grant[0], id: grant_id[0]};
    end
    return line;
  endfunction

  // The records take the lane references without the R1 kill, which they
  // meet one cycle later
  always_comb begin
    for (int l = 0; l < BundleWidth; l++) begin
      lane_line[l]   = lane_line_of(l, want, grant);
      record_line[l] = lane_line_of(l, start_want, start_grant);
    end
  end

  for (genvar l = 0; l < BundleWidth; l++) begin : g_lane_ckpt
    assign ckpt.lane_ckpt[l].valid = covered[l] && lane_line[l].valid;
    assign ckpt.lane_ckpt[l].id    = lane_line[l].id;
    assign ckpt.lane_ckpt[l].exit  = bundle.trace ? bundle.lane[l].exit : 2'd0;
  end

  // ===========================================================================
  // Slot records, exit records and heads, written one cycle after R1
  // ===========================================================================

  // The flush and repair kill of R1 arrives late, so it is registered into a
  // few flops and these writes follow in the next cycle. No repair reads the
  // entries of a bundle renamed in the cycle before, because its uops have not
  // yet reached dispatch.
  typedef struct packed {
    logic        slot_write;
    logic        exit_write;
    ckpt_id_t    id;
    slot_idx_t   slot;
    logic [1:0]  exit;
    slot_entry_t entry;
  } record_write_t;

  logic                            record_go_q;
  thread_t                         record_thread_q;
  record_write_t [BundleWidth-1:0] record_q;
  logic          [            1:0] capture_q;
  ckpt_id_t      [            1:0] capture_id_q;
  heads_t        [            1:0] capture_heads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_go_q <= 1'b0;
      capture_q   <= '0;
    end else begin
      record_go_q <= r1_go && bundle.trace;
      capture_q   <= grant;
    end
  end

  always_ff @(posedge clk) begin
    capture_id_q    <= grant_id;
    capture_heads_q <= capture_heads;
  end

  always_ff @(posedge clk) begin
    record_thread_q <= r1_thread;
    for (int l = 0; l < BundleWidth; l++) begin
      record_q[l].slot_write <= bundle.lane[l].valid && record_line[l].valid;
      record_q[l].exit_write <= bundle.lane[l].valid && record_line[l].valid
          && bundle.lane[l].exit_valid;
      record_q[l].id <= record_line[l].id;
      record_q[l].slot <= bundle.lane[l].slot;
      record_q[l].exit <= bundle.lane[l].exit;
      record_q[l].entry <= '{
          dst: '{
              valid: ckpt.new_tag[l].valid,
              areg: bundle.lane[l].uop.dst.areg,
              tag: ckpt.new_tag[l].tag
          },
          last_writer: bundle.lane[l].last_writer
      };
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    logic r1_here;
    logic record_here;
    logic capture_here;
    logic res_squashed;
    logic res_ok;
    logic res_held;
    logic res_here;
    ckpt_ref_t res_ckpt;
    logic res_mispredict;
    logic [CkptsPerThread-1:0] take_first;
    logic [CkptsPerThread-1:0] take_second;

    assign r1_here = r1_go && r1_thread == thread_t'(t);
    assign record_here = record_go_q && record_thread_q == thread_t'(t);
    assign capture_here = record_thread_q == thread_t'(t);
    assign full_flush[t] = flush.valid[t] && flush.all[t];
    assign res_ckpt = resolve.res[t].ckpt;
    assign res_mispredict = resolve.res[t].mispredict;

    // The registered lane was filtered against older flushes in its own
    // cycle, so only this cycle's full flush can squash it. The partial flush
    // of this cycle is the lane's own.
    assign res_squashed = full_flush[t];
    assign res_ok = resolve.valid[t] && !res_squashed;
    assign res_held = res_ckpt.valid && used_q[t][res_ckpt.id];
    assign res_here = res_ok && res_held;

    assign repair_start[t] = res_here && res_mispredict;
    assign walk_request[t] = res_ok && res_mispredict && !res_held;
    assign recovery_kill[t] = repair_start[t] || walk_request[t] || full_flush[t];
    assign start_kill[t] = repair_start[t] || full_flush[t];

    // The partial flush squashes R1 to R3 in repair cycle 1, so a repair
    // needs no hold and thread select can pick the thread's next bundle
    assign hold[t] = walk.pause[t];

    // A repair or full flush that ends the thread's walk drops the rename
    // hold in its own cycle, while commit stays paused until the next edge.
    // R1 of this unit keeps the plain pause, because that cycle's flush
    // already stops it, which keeps the kill off the lane references.
    assign rename_hold[t] = walk.pause[t] && !start_kill[t];

    // =========================================================================
    // Record stage
    // =========================================================================

    // A checkpoint captured in this cycle starts from its capture heads and
    // from no slots
    logic [CkptsPerThread-1:0] fresh;
    heads_t [CkptsPerThread-1:0] start_heads;

    always_comb begin
      for (int c = 0; c < CkptsPerThread; c++) begin
        fresh[c]       = 1'b0;
        start_heads[c] = heads_q[t][c];
        for (int i = 1; i >= 0; i--) begin
          if (capture_here && capture_q[i] && capture_id_q[i] == ckpt_id_t'(c)) begin
            fresh[c]       = 1'b1;
            start_heads[c] = capture_heads_q[i];
          end
        end
      end
    end

    // Heads after each lane and exits recorded before it, in the lane's own
    // checkpoint
    logic [BundleWidth-1:0][TraceExits-1:0] lane_seen;
    slot_store_t [BundleWidth-1:0] lane_store;
    heads_t [BundleWidth-1:0] lane_heads;

    always_comb begin
      for (int l = 0; l < BundleWidth; l++) begin
        ckpt_id_t id;
        heads_t   base;
        logic [2:0] int_step;
        logic [2:0] fp_step;
        id           = record_q[l].id;
        base         = fresh[id] ? start_heads[id] : run_heads_q[t][id];
        lane_seen[l] = fresh[id] ? '0 : seen_q[t][id];
        int_step     = '0;
        fp_step      = '0;
        for (int j = 0; j <= l; j++) begin
          if (record_q[j].slot_write && record_q[j].id == id) begin
            if (record_q[j].entry.dst.valid && record_q[j].entry.dst.areg.fp) begin
              fp_step = fp_step + 3'd1;
            end
            if (record_q[j].entry.dst.valid && !record_q[j].entry.dst.areg.fp) begin
              int_step = int_step + 3'd1;
            end
            if (j < l && record_q[j].exit_write) begin
              lane_seen[l][record_q[j].exit] = 1'b1;
            end
          end
        end

        lane_store[l].index = map_index(record_q[l].entry.dst.areg);
        lane_store[l].tag   = record_q[l].entry.dst.tag;
        lane_store[l].merge = record_q[l].entry.last_writer & ~lane_seen[l]
            & {TraceExits{record_q[l].entry.dst.valid}};

        lane_heads[l].int_ptr = int_advance(base.int_ptr[IntPtrWidth-1:0], 5'(int_step));
        lane_heads[l].fp_ptr  = fp_advance(base.fp_ptr[FpPtrWidth-1:0], 5'(fp_step));
      end
    end

    // The heads of the exits are stored a cycle later still, which keeps
    // the head adders off the select into every entry. A resolution reaches
    // an exit only after its uop has left R3.
    logic                          exit_go_q;
    exit_write_t [BundleWidth-1:0] exit_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        exit_go_q <= 1'b0;
      end else begin
        exit_go_q <= record_here;
      end
    end

    always_ff @(posedge clk) begin
      for (int l = 0; l < BundleWidth; l++) begin
        exit_q[l].write <= record_q[l].exit_write;
        exit_q[l].id    <= record_q[l].id;
        exit_q[l].exit  <= record_q[l].exit;
        exit_q[l].heads <= lane_heads[l];
      end
    end

    for (genvar c = 0; c < CkptsPerThread; c++) begin : g_entry
      logic [1:0] take;
      logic [TraceExits-1:0] set_pending;
      logic [TraceExits-1:0] clear_pending;
      logic end_seen;
      logic resolve_here;
      logic release_now;
      logic release_younger;
      logic release_walked;

      always_comb begin
        take[0] = r1_here && grant[0] && grant_id[0] == ckpt_id_t'(c);
        take[1] = r1_here && grant[1] && grant_id[1] == ckpt_id_t'(c);

        set_pending = '0;
        end_seen    = 1'b0;
        for (int l = 0; l < BundleWidth; l++) begin
          if (r1_here && lane_line[l].valid && lane_line[l].id == ckpt_id_t'(c)) begin
            if (covered[l]) begin
              set_pending[ckpt.lane_ckpt[l].exit] = 1'b1;
            end
            if (bundle.trace && bundle.lane[l].valid && bundle.lane[l].trace_end) begin
              end_seen = 1'b1;
            end
          end
        end

        // A mispredict at exit k resolves k and drops the exits behind it
        resolve_here  = res_here && res_ckpt.id == ckpt_id_t'(c);
        clear_pending = '0;
        if (resolve_here) begin
          for (int k = 0; k < TraceExits; k++) begin
            if (k == int'(res_ckpt.exit) || (res_mispredict && k > int'(res_ckpt.exit))) begin
              clear_pending[k] = 1'b1;
            end
          end
        end

        release_now = used_q[t][c] && !open_q[t][c] && pending_q[t][c] == '0;

        // Repair frees the checkpoints taken after the repaired one. A walk
        // frees at its end every checkpoint that no unresolved branch up to
        // the mispredicted one names, which are those taken after it.
        release_younger = repair_start[t] && older_q[t][res_ckpt.id][c];
        release_walked = walk_end && walk_thread == thread_t'(t) && !walk_keep[c];
      end

      always_ff @(posedge clk) begin
        if (!rst_n || full_flush[t]) begin
          used_q[t][c]    <= 1'b0;
          open_q[t][c]    <= 1'b0;
          pending_q[t][c] <= '0;
        end else if (|take) begin
          used_q[t][c]    <= 1'b1;
          open_q[t][c]    <= bundle.trace && !end_seen;
          pending_q[t][c] <= set_pending;
        end else if (release_now || release_younger || release_walked) begin
          used_q[t][c]    <= 1'b0;
          open_q[t][c]    <= 1'b0;
          pending_q[t][c] <= '0;
        end else if (used_q[t][c]) begin
          if (open_q[t][c]) begin
            pending_q[t][c] <= (pending_q[t][c] | set_pending) & ~clear_pending;
          end else begin
            pending_q[t][c] <= pending_q[t][c] & ~clear_pending;
          end
          if (end_seen || (resolve_here && res_mispredict)) begin
            open_q[t][c] <= 1'b0;
          end
        end
      end

      // =======================================================================
      // Stored map, heads and slot record
      // =======================================================================

      always_ff @(posedge clk) begin
        if (|take) begin
          trace_q[t][c] <= bundle.trace;
        end
      end

      // The map snapshots arrive from the map table one cycle after R1
      always_ff @(posedge clk) begin
        if (capture_here && capture_q[0] && capture_id_q[0] == ckpt_id_t'(c)) begin
          map_q[t][c]   <= ckpt.snap[0];
          heads_q[t][c] <= capture_heads_q[0];
        end else if (capture_here && capture_q[1] && capture_id_q[1] == ckpt_id_t'(c)) begin
          map_q[t][c]   <= ckpt.snap[1];
          heads_q[t][c] <= capture_heads_q[1];
        end
      end

      assign take_first[c]  = take[0];
      assign take_second[c] = take[1];

      // A new entry is younger than every held one and than the first grant
      // of its own cycle
      for (genvar d = 0; d < CkptsPerThread; d++) begin : g_order
        always_ff @(posedge clk) begin
          if (take_first[c] || take_second[c]) begin
            older_q[t][c][d] <= take_first[c] && take_second[d];
          end else if (take_first[d] || take_second[d]) begin
            older_q[t][c][d] <= used_q[t][c];
          end
        end
      end

      // A new line clears the merge bits left by the entry's last line, which
      // can be longer than this one
      for (genvar k = 0; k < TraceSlots; k++) begin : g_slot
        always_ff @(posedge clk) begin
          if (fresh[c]) begin
            slot_q[t][c][k].merge <= '0;
          end
          for (int l = 0; l < BundleWidth; l++) begin
            if (record_here && record_q[l].slot_write && record_q[l].id == ckpt_id_t'(c)
                && record_q[l].slot == slot_idx_t'(k)) begin
              slot_q[t][c][k] <= lane_store[l];
            end
          end
        end
      end

      for (genvar k = 0; k < TraceExits; k++) begin : g_exit
        always_ff @(posedge clk) begin
          for (int l = 0; l < BundleWidth; l++) begin
            if (exit_go_q && exit_q[l].write && exit_q[l].id == ckpt_id_t'(c)
                && exit_q[l].exit == 2'(k)) begin
              exit_heads_q[t][c][k] <= exit_q[l].heads;
            end
          end
        end
      end

      // The last lane of the checkpoint carries its heads and exits on
      always_ff @(posedge clk) begin
        if (fresh[c]) begin
          run_heads_q[t][c] <= start_heads[c];
          seen_q[t][c]      <= '0;
        end
        for (int l = 0; l < BundleWidth; l++) begin
          if (record_here && record_q[l].slot_write && record_q[l].id == ckpt_id_t'(c)) begin
            run_heads_q[t][c] <= lane_heads[l];
            seen_q[t][c]      <= lane_seen[l]
                | (record_q[l].exit_write ? TraceExits'(1 << record_q[l].exit) : '0);
          end
        end
      end
    end

    // =========================================================================
    // Current checkpoint per line parity
    // =========================================================================

    for (genvar p = 0; p < 2; p++) begin : g_line
      logic [1:0] starts;
      logic ends;
      logic dropped;
      line_ckpt_t next;

      always_comb begin
        starts = '0;
        next   = '0;
        for (int i = 0; i < 2; i++) begin
          if (r1_here && want[i] && start_line[i] == 1'(p)) begin
            starts[i] = 1'b1;
          end
        end
        if (starts[1]) begin
          next = '{valid: grant[1], id: grant_id[1]};
        end else if (starts[0]) begin
          next = '{valid: grant[0], id: grant_id[0]};
        end

        ends = 1'b0;
        for (int l = 0; l < BundleWidth; l++) begin
          if (r1_here && bundle.trace && bundle.lane[l].valid && bundle.lane[l].trace_end &&
              bundle.lane[l].line == 1'(p)) begin
            ends = 1'b1;
          end
        end

        // The line loses its checkpoint once the entry closes or frees
        dropped = line_q[t][p].valid && !open_q[t][line_q[t][p].id];
      end

      always_ff @(posedge clk) begin
        if (!rst_n || full_flush[t] || repair_start[t] || walk_request[t]) begin
          line_q[t][p] <= '0;
        end else if (ends) begin
          line_q[t][p] <= '0;
        end else if (|starts) begin
          line_q[t][p] <= next;
        end else if (dropped) begin
          line_q[t][p] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Repair merge
  // ===========================================================================

  ckpt_ref_t [NumThreads-1:0] early_ckpt;
  map_t      [NumThreads-1:0] repair_map;
  heads_t    [NumThreads-1:0] repair_heads;

  for (genvar t = 0; t < NumThreads; t++) begin : g_early
    assign early_ckpt[t] = resolve.early_res[t].ckpt;
  end

  dsc_ckpt_merge u_merge (
      .clk             (clk),
      .early_ckpt      (early_ckpt),
      .entry_map       (map_q),
      .entry_heads     (heads_q),
      .entry_trace     (trace_q),
      .entry_slot      (slot_q),
      .entry_exit_heads(exit_heads_q),
      .repair_map      (repair_map),
      .repair_heads    (repair_heads),
      .overlap         (merge_overlap)
  );

  // The free lists count their tags after the repair from these heads, for
  // thread select in repair cycle 1
  assign heads.repair_head = repair_heads;

  // ===========================================================================
  // Walk
  // ===========================================================================

  rob_id_t [NumThreads-1:0] resolve_rob_id;

  for (genvar t = 0; t < NumThreads; t++) begin : g_resolve
    assign resolve_rob_id[t] = resolve.res[t].rob_id;
  end

  dsc_ckpt_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .walk_request  (walk_request),
      .repair_start  (repair_start),
      .full_flush    (full_flush),
      .recovery_kill (recovery_kill),
      .start_kill    (start_kill),
      .resolve_rob_id(resolve_rob_id),
      .walk          (walk),
      .walk_write    (ckpt.walk_write),
      .walk_wait     (walk_wait),
      .walk_active   (walk_active),
      .walk_thread   (walk_thread),
      .walk_end      (walk_end),
      .walk_keep     (walk_keep),
      .walk_head_next(walk_head_next)
  );

  assign ckpt.walk        = walk_active;
  assign ckpt.walk_thread = walk_thread;

  // ===========================================================================
  // Restore
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_restore
    // A walk starts from the architectural map and the commit heads
    always_comb begin
      ckpt.restore_map[t] = repair_map[t];
      if (walk_request[t]) begin
        ckpt.restore_map[t] = flush.arch_map[t];
      end
    end

    always_comb begin
      heads.restore_head[t] = repair_heads[t];
      if (walk_request[t]) begin
        heads.restore_head[t] = walk.commit_head[t];
      end else if (!repair_start[t]) begin
        heads.restore_head[t] = walk_head_next;
      end
    end

    assign ckpt.restore[t] = repair_start[t] || walk_request[t];
    assign heads.restore[t] = repair_start[t] || walk_request[t] ||
        (walk_active && walk_thread == thread_t'(t));
    assign events.repair[t] = repair_start[t];
    assign events.walk[t] = walk_request[t];
    assign events.walk_busy[t] = walk.pause[t];
  end

  assign ckpt.hold = rename_hold;

endmodule
