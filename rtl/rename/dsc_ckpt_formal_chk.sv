// =============================================================================
// dsc_ckpt_formal_chk.sv : checkpoint isolation and serial rename checks
// =============================================================================

module dsc_ckpt_formal_chk
  import dsc_pkg::*;
#(
    parameter int EntryBits = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     bundle_valid,
    input map_t         [            1:0]           snap,
    input thread_t                                  bundle_thread,
    input logic                                     bundle_trace,
    input bundle_lane_t [BundleWidth-1:0]           bundle_lane,
    input ptag_ref_t    [BundleWidth-1:0]           new_tag,
    input ckpt_ref_t    [BundleWidth-1:0]           lane_ckpt,
    input logic         [ NumThreads-1:0]           hold,
    input logic         [ NumThreads-1:0]           restore,
    input map_t         [ NumThreads-1:0]           restore_map,
    input heads_t       [ NumThreads-1:0]           head,
    input logic         [ NumThreads-1:0]           head_restore,
    input heads_t       [ NumThreads-1:0]           restore_head,
    input logic         [ NumThreads-1:0]           resolve_valid,
    input resolve_t     [ NumThreads-1:0]           resolve_res,
    input logic         [ NumThreads-1:0]           flush_valid,
    input logic                                     walk,
    input thread_t                                  walk_thread,
    input logic         [ NumThreads-1:0]           walk_pause,
    input logic         [ NumThreads-1:0]           repair,
    input logic         [ NumThreads-1:0][EntryBits-1:0] entry_state
);

  function automatic logic [7:0] advance(logic [7:0] ptr, logic [8:0] depth);
    return ({1'b0, ptr} + 9'd1 >= depth) ? 8'd0 : ptr + 8'd1;
  endfunction

  logic r1_go;

  assign r1_go = rst_n && bundle_valid && !flush_valid[bundle_thread] && !hold[bundle_thread];

  // ===========================================================================
  // Thread activity
  // ===========================================================================

  // Records act up to two cycles after their request, so a thread is quiet
  // only when neither this cycle nor the two before carried its traffic
  logic [NumThreads-1:0] active;
  logic [NumThreads-1:0] active_q;
  logic [NumThreads-1:0] active_q2;
  logic [NumThreads-1:0] quiet;
  logic [NumThreads-1:0] touched;

  for (genvar t = 0; t < NumThreads; t++) begin : g_active
    assign active[t] = (bundle_valid && bundle_thread == thread_t'(t)) || resolve_valid[t] ||
        flush_valid[t] || walk_pause[t];
    assign quiet[t] = !active[t] && !active_q[t] && !active_q2[t];
    assign touched[t] = restore[t] || head_restore[t] || (walk && walk_thread == thread_t'(t));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= '1;
      active_q2 <= '1;
    end else begin
      active_q  <= active;
      active_q2 <= active_q;
    end
  end

  // ===========================================================================
  // Bundle one cycle after R1
  // ===========================================================================

  // The design stores a checkpoint's map one cycle after R1, so the serial
  // model takes each bundle in that cycle, beside the snapshot it stores
  logic late_go;
  thread_t late_thread;
  logic late_trace;
  bundle_lane_t [BundleWidth-1:0] late_lane;
  ptag_ref_t [BundleWidth-1:0] late_new_tag;
  ckpt_ref_t [BundleWidth-1:0] late_ckpt;
  heads_t late_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_go <= 1'b0;
    end else begin
      late_go <= r1_go;
    end
  end

  always_ff @(posedge clk) begin
    late_thread  <= bundle_thread;
    late_trace   <= bundle_trace;
    late_lane    <= bundle_lane;
    late_new_tag <= new_tag;
    late_ckpt    <= lane_ckpt;
    late_head    <= head[bundle_thread];
  end

  // ===========================================================================
  // Serial rename
  // ===========================================================================

  // Each line is renamed one uop at a time from the map and heads at its start
  map_t [NumThreads-1:0][1:0] line_map_q;
  heads_t [NumThreads-1:0][1:0] line_heads_q;
  map_t [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] exit_map_q;
  heads_t [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] exit_heads_q;
  ckpt_ref_t [NumThreads-1:0] repair_ref;

  map_t [1:0] line_map;
  heads_t [1:0] line_heads;
  map_t [BundleWidth-1:0] lane_map;
  heads_t [BundleWidth-1:0] lane_heads;
  heads_t group_heads;

  always_comb begin
    logic   second;
    logic   line;
    heads_t bundle_heads;
    line_map     = line_map_q[late_thread];
    line_heads   = line_heads_q[late_thread];
    bundle_heads = late_head;
    second       = 1'b0;
    for (int l = 0; l < BundleWidth; l++) begin
      line = late_lane[l].line;
      if (late_lane[l].valid && late_lane[l].trace_start) begin
        line_map[line]   = snap[second];
        line_heads[line] = bundle_heads;
        second           = 1'b1;
      end
      if (late_lane[l].valid && is_renamed(late_lane[l].uop.dst)) begin
        line_map[line][map_index(late_lane[l].uop.dst.areg)] = late_new_tag[l].tag;
        if (late_lane[l].uop.dst.areg.fp) begin
          line_heads[line].fp_ptr = advance(line_heads[line].fp_ptr, 9'(FpPregsPerThr));
          bundle_heads.fp_ptr     = advance(bundle_heads.fp_ptr, 9'(FpPregsPerThr));
        end else begin
          line_heads[line].int_ptr = advance(line_heads[line].int_ptr, 9'(IntPregsPerThr));
          bundle_heads.int_ptr     = advance(bundle_heads.int_ptr, 9'(IntPregsPerThr));
        end
      end
      lane_map[l]   = line_map[line];
      lane_heads[l] = line_heads[line];
    end
    group_heads = bundle_heads;
  end

  always_ff @(posedge clk) begin
    if (late_go && late_trace) begin
      line_map_q[late_thread]   <= line_map;
      line_heads_q[late_thread] <= line_heads;
    end
  end

  // The registered resolution lane repairs in its own cycle
  for (genvar t = 0; t < NumThreads; t++) begin : g_serial
    assign repair_ref[t] = resolve_res[t].ckpt;
  end

  // A decode group checkpoint holds the map and heads after the whole group
  always_ff @(posedge clk) begin
    for (int l = 0; l < BundleWidth; l++) begin
      if (late_go && late_ckpt[l].valid) begin
        exit_map_q[late_thread][late_ckpt[l].id][late_ckpt[l].exit] <=
            late_trace ? lane_map[l] : snap[0];
        exit_heads_q[late_thread][late_ckpt[l].id][late_ckpt[l].exit] <=
            late_trace ? lane_heads[l] : group_heads;
      end
    end
  end

  logic [NumThreads-1:0] map_equal;
  logic [NumThreads-1:0] heads_equal;

  for (genvar t = 0; t < NumThreads; t++) begin : g_equal
    assign map_equal[t] = restore_map[t] == exit_map_q[t][repair_ref[t].id][repair_ref[t].exit];
    assign heads_equal[t] =
        restore_head[t] == exit_heads_q[t][repair_ref[t].id][repair_ref[t].exit];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  dsc_rename_formal_chk #(
      .StateBits(EntryBits)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .quiet(quiet),
      .state(entry_state)
  );

`ifdef DSC_FORMAL
  for (genvar t = 0; t < NumThreads; t++) begin : g_formal
`ifdef DSC_PROOF_ISOLATION
    always_comb begin
      if (rst_n) begin
        assert (!(touched[t] && quiet[t]));
      end
    end
`endif
`ifdef DSC_PROOF_SERIAL
    always_comb begin
      if (rst_n && repair[t]) begin
        assert (map_equal[t]);
        assert (heads_equal[t]);
      end
    end
`endif
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    // Restore and walk outputs of a thread follow its own traffic
    a_touch_own_thread :
    assert property (touched[t] |-> !quiet[t]);

    // Restore plus re-application against serial rename
    a_restore_map_serial :
    assert property (repair[t] |-> map_equal[t]);

    a_restore_heads_serial :
    assert property (repair[t] |-> heads_equal[t]);
  end
`endif

endmodule

bind dsc_ckpt dsc_ckpt_formal_chk #(
    .EntryBits($bits(
        {used_q[0], open_q[0], pending_q[0], line_q[0], older_q[0], map_q[0], heads_q[0],
         trace_q[0], slot_q[0], exit_heads_q[0], run_heads_q[0], seen_q[0]}
    ))
) u_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bundle_valid   (bundle.valid),
    .snap           (ckpt.snap),
    .bundle_thread  (bundle.thread),
    .bundle_trace   (bundle.trace),
    .bundle_lane    (bundle.lane),
    .new_tag        (ckpt.new_tag),
    .lane_ckpt      (ckpt.lane_ckpt),
    .hold           (ckpt.hold),
    .restore        (ckpt.restore),
    .restore_map    (ckpt.restore_map),
    .head           (heads.head),
    .head_restore   (heads.restore),
    .restore_head   (heads.restore_head),
    .resolve_valid  (resolve.valid),
    .resolve_res    (resolve.res),
    .flush_valid    (flush.valid),
    .walk           (ckpt.walk),
    .walk_thread    (ckpt.walk_thread),
    .walk_pause     (walk.pause),
    .repair         (events.repair),
    .entry_state    ({
        {used_q[1], open_q[1], pending_q[1], line_q[1], older_q[1], map_q[1], heads_q[1],
         trace_q[1], slot_q[1], exit_heads_q[1], run_heads_q[1], seen_q[1]},
        {used_q[0], open_q[0], pending_q[0], line_q[0], older_q[0], map_q[0], heads_q[0],
         trace_q[0], slot_q[0], exit_heads_q[0], run_heads_q[0], seen_q[0]}
    })
);
