// =============================================================================
// tb_dsc_rat.sv : rename against a serial-rename reference model
// =============================================================================

module tb_dsc_rat;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and the block
  // ===========================================================================

  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  dsc_bundle_if bundle ();
  dsc_rename_if rename ();
  dsc_release_if releases ();
  dsc_flush_if flush ();

  assign flush.squash = flush.valid;
  dsc_resolve_if resolve ();
  dsc_resolve_if resolve_lane ();
  dsc_walk_if walk ();
  dsc_avail_if avail ();
  dsc_event_if events ();

  dsc_rename dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .bundle     (bundle),
      .rename     (rename),
      .releases   (releases),
      .flush      (flush),
      .resolve    (resolve),
      .walk       (walk),
      .avail      (avail),
      .map_events (events),
      .ckpt_events(events)
  );

  // Captured lane
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      resolve.early_valid[t] = rst_n && lane_kept(resolve_lane.valid[t], flush.valid[t],
          flush.all[t], flush.age[t], resolve_lane.res[t].age);
    end
  end

  assign resolve.early_res = resolve_lane.res;

  always_ff @(posedge clk) begin
    resolve.valid <= resolve.early_valid;
    resolve.res   <= resolve.early_res;
  end

  assign walk.lane_valid = '0;
  assign walk.lane       = '0;
  assign walk.done       = 1'b0;

  // ===========================================================================
  // Random numbers
  // ===========================================================================


  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  string test_name = "dsc_rat";
  int errors = 0;

  function automatic void fail(string reason);
    if (errors == 0) begin
      $display("FAIL %s: %s", test_name, reason);
    end
    errors++;
  endfunction

  // ===========================================================================
  // Work items: trace lines and decode groups as the thread select sees them
  // ===========================================================================

  typedef struct packed {
    bundle_lane_t lane;
    areg_ref_t [NumSrcs-1:0] true_src;
    logic [31:0] uid;
  } tb_lane_t;

  class work_item;
    bit is_trace;
    int count;
    int position;
    tb_lane_t lanes[TraceSlots];
  endclass

  work_item work[NumThreads][$];
  bit line_parity[NumThreads];
  int reused_livein_bundles = 0;
  int fetch_counter;

  // Register pools small enough to make chains and reuse common
  int int_pool = 8;
  int fp_pool = 4;
  int x0_percent = 5;
  int fp_percent = 20;
  int src_count_max = 3;

  function automatic areg_ref_t random_areg(bit fp);
    areg_ref_t r;
    r.valid   = 1'b1;
    r.areg.fp = fp;
    if (fp) begin
      r.areg.num = 5'(rnd_range(0, fp_pool - 1) + (chance(10) ? 20 : 0));
    end else if (chance(x0_percent)) begin
      r.areg.num = 5'd0;
    end else begin
      r.areg.num = 5'(rnd_range(1, int_pool) + (chance(10) ? 20 : 0));
    end
    return r;
  endfunction

  // One uop with its true sources; control kinds only where the caller allows
  function automatic uop_t random_uop(bit allow_branch, bit allow_indirect);
    uop_t u;
    int   pick;
    int   srcs;
    bit   fp;
    u            = '0;
    u.pc         = pc_t'(rnd());
    u.rvc        = 1'(rnd());
    u.imm        = uimm_t'(rnd());
    u.op         = op_t'(rnd());
    u.pred_taken = 1'(rnd());
    pick         = rnd_range(0, 99);
    fp           = 1'b0;
    srcs         = rnd_range(0, src_count_max > 2 ? 2 : src_count_max);
    if (allow_indirect && pick < 8) begin
      u.fu  = FuJalr;
      u.dst = random_areg(1'b0);
      srcs  = 1;
    end else if (allow_branch && pick < 25) begin
      u.fu  = FuBr;
      u.dst = '0;
      srcs  = 2;
    end else if (pick < 35) begin
      u.fu  = FuStore;
      u.dst = '0;
      srcs  = 2;
    end else if (pick < 35 + fp_percent) begin
      u.fu  = FuFpu;
      fp    = 1'b1;
      u.dst = random_areg(1'b1);
      srcs  = rnd_range(1, src_count_max);
    end else if (pick < 90) begin
      u.fu  = FuAlu;
      u.dst = random_areg(1'b0);
    end else begin
      u.fu  = FuLoad;
      u.dst = random_areg(1'b0);
      srcs  = 1;
    end
    for (int s = 0; s < NumSrcs; s++) begin
      u.src[s] = (s < srcs) ? random_areg(fp && !chance(10)) : '0;
    end
    return u;
  endfunction

  // Encode a line: sources as first-use live-ins, later live-ins or slot
  // indices of producers; last-writer masks for every exit
  function automatic void encode_line(work_item item);
    int writer[NumArchRegs];
    bit seen[NumArchRegs];
    int exit_position[TraceExits];
    int branches;
    for (int r = 0; r < NumArchRegs; r++) begin
      writer[r] = -1;
      seen[r]   = 1'b0;
    end
    branches = 0;
    for (int i = 0; i < item.count; i++) begin
      tb_lane_t tl;
      tl = item.lanes[i];
      for (int s = 0; s < NumSrcs; s++) begin
        areg_ref_t r;
        int index;
        r = tl.true_src[s];
        if (!is_renamed(r)) begin
          tl.lane.tsrc[s] = '{kind: SrcNone, value: 6'd0};
        end else begin
          index = int'(map_index(r.areg));
          if (writer[index] >= 0) begin
            tl.lane.tsrc[s] = '{kind: SrcLocal, value: 6'(writer[index])};
          end else if (!seen[index]) begin
            tl.lane.tsrc[s] = '{kind: SrcLiveFirst, value: 6'(r.areg)};
            seen[index] = 1'b1;
          end else begin
            tl.lane.tsrc[s] = '{kind: SrcLiveIn, value: 6'(r.areg)};
          end
        end
      end
      if (is_renamed(tl.lane.uop.dst)) begin
        writer[int'(map_index(tl.lane.uop.dst.areg))] = i;
      end
      tl.lane.exit_valid = 1'b0;
      tl.lane.exit       = 2'd0;
      if (tl.lane.uop.fu == FuBr) begin
        tl.lane.exit_valid      = 1'b1;
        tl.lane.exit            = 2'(branches);
        exit_position[branches] = i;
        branches++;
      end else if (i == item.count - 1) begin
        tl.lane.exit_valid = 1'b1;
        tl.lane.exit       = 2'd3;
      end
      item.lanes[i] = tl;
    end
    for (int k = branches; k < TraceExits; k++) begin
      exit_position[k] = (k == TraceExits - 1) ? item.count - 1 : -1;
    end

    // Last writer at or before each exit
    for (int i = 0; i < item.count; i++) begin
      item.lanes[i].lane.last_writer = '0;
    end
    for (int k = 0; k < TraceExits; k++) begin
      if (exit_position[k] >= 0) begin
        for (int i = 0; i <= exit_position[k]; i++) begin
          bit last;
          last = is_renamed(item.lanes[i].lane.uop.dst);
          for (int j = i + 1; j <= exit_position[k]; j++) begin
            if (is_renamed(
                    item.lanes[j].lane.uop.dst
                ) && item.lanes[j].lane.uop.dst.areg == item.lanes[i].lane.uop.dst.areg) begin
              last = 1'b0;
            end
          end
          if (last) begin
            item.lanes[i].lane.last_writer[k] = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic tb_lane_t make_lane(uop_t u);
    tb_lane_t tl;
    tl               = '0;
    tl.lane.valid    = 1'b1;
    tl.lane.uop      = u;
    tl.lane.fetch_id = fetch_id_t'(fetch_counter);
    tl.uid           = 32'(fetch_counter);
    fetch_counter++;
    tl.true_src         = u.src;
    tl.lane.block_start = 1'(rnd());
    tl.lane.block_end   = 1'(rnd());
    return tl;
  endfunction

  function automatic work_item new_trace(int thread, int count);
    work_item item;
    int branches;
    item          = new();
    item.is_trace = 1'b1;
    item.count    = count;
    item.position = 0;
    branches      = 0;
    for (int i = 0; i < count; i++) begin
      uop_t u;
      u = random_uop(branch_enable && branches < TraceMaxBranches, branch_enable && i == count - 1);
      if (u.fu == FuBr) begin
        branches++;
      end
      item.lanes[i]                  = make_lane(u);
      item.lanes[i].lane.slot        = slot_idx_t'(i);
      item.lanes[i].lane.line        = line_parity[thread];
      item.lanes[i].lane.trace_start = (i == 0);
      item.lanes[i].lane.trace_end   = (i == count - 1);
    end
    line_parity[thread] = !line_parity[thread];
    encode_line(item);

    // Trace lanes carry no source registers beyond their encoding
    for (int i = 0; i < count; i++) begin
      item.lanes[i].lane.uop.src = {NumSrcs{areg_ref_t'(rnd())}};
    end
    return item;
  endfunction

  function automatic work_item new_group(int count);
    work_item item;
    item          = new();
    item.is_trace = 1'b0;
    item.count    = count;
    item.position = 0;
    for (int i = 0; i < count; i++) begin
      uop_t u;
      u = random_uop(branch_enable && i == count - 1, branch_enable && i == count - 1);
      if (i == count - 1 && chance(10)) begin
        u.fu  = FuJal;
        u.dst = random_areg(1'b0);
        u.src = '0;
      end
      item.lanes[i] = make_lane(u);
    end
    return item;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Tags per thread and class
  ptag_t spec_map[NumThreads][NumArchRegs];
  ptag_t arch_map[NumThreads][NumArchRegs];
  ptag_t free_fifo[NumThreads][2][$];
  ptag_t allocated[NumThreads][2][$];

  typedef struct packed {
    logic        dst_valid;
    areg_t       dst_areg;
    ptag_t       dst_tag;
    logic [31:0] uid;
  } rob_entry_t;

  // Every renamed uop with the mapping it replaced, for the undo of a repair
  typedef struct packed {
    logic [31:0] uid;
    logic        has_dst;
    logic        fp;
    logic [5:0]  index;
    ptag_t       tag;
    ptag_t       previous;
  } undo_entry_t;

  undo_entry_t undo_log[NumThreads][$];

  // Branch resolutions waiting to be sent
  typedef struct packed {
    ckpt_ref_t   ckpt;
    logic [31:0] uid;
  } pending_res_t;

  pending_res_t res_queue[NumThreads][$];

  // Repair of a thread: the resolution at the port, then the captured lane
  // with its partial flush
  bit repair_now[NumThreads];
  bit repair_second[NumThreads];
  logic [31:0] repair_uid[NumThreads];
  logic [31:0] repair_uid_q[NumThreads];
  age_t repair_age[NumThreads];
  age_t repair_age_q[NumThreads];
  int mispredict_percent = 0;
  bit branch_enable = 1'b1;
  longint repairs = 0;

  // Branches not yet resolved never commit
  bit unresolved[int];

  rob_entry_t rob[NumThreads][$];

  typedef struct packed {
    thread_t                      thread;
    logic                         trace;
    logic [BundleWidth-1:0]       lane_valid;
    ren_uop_t [BundleWidth-1:0]   lane;
    logic [BundleWidth-1:0]       block_start;
    logic [BundleWidth-1:0]       block_end;
    logic [BundleWidth-1:0]       covered;
    logic [BundleWidth-1:0][31:0] uid;
  } expect_t;

  expect_t expected[NumThreads][$];

  function automatic ptag_t reset_tag(int thread, int r);
    if (r < 31) begin
      return '{fp: 1'b0, idx: preg_idx_t'(thread * IntPregsPerThr + r)};
    end
    return '{fp: 1'b1, idx: preg_idx_t'(thread * FpPregsPerThr + r - 31)};
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < NumArchRegs; r++) begin
        spec_map[t][r] = reset_tag(t, r);
        arch_map[t][r] = reset_tag(t, r);
      end
      for (int c = 0; c < 2; c++) begin
        free_fifo[t][c].delete();
        allocated[t][c].delete();
      end
      for (int i = 31; i < IntPregsPerThr; i++) begin
        free_fifo[t][0].push_back('{fp: 1'b0, idx: preg_idx_t'(t * IntPregsPerThr + i)});
      end
      for (int i = 32; i < FpPregsPerThr; i++) begin
        free_fifo[t][1].push_back('{fp: 1'b1, idx: preg_idx_t'(t * FpPregsPerThr + i)});
      end
      rob[t].delete();
      expected[t].delete();
      work[t].delete();
      undo_log[t].delete();
    end
  endfunction

  // Full flush: speculative map from the architectural one, uncommitted
  // allocations back to the list head in allocation order
  function automatic void model_flush(int t);
    for (int r = 0; r < NumArchRegs; r++) begin
      spec_map[t][r] = arch_map[t][r];
    end
    for (int c = 0; c < 2; c++) begin
      while (allocated[t][c].size() > 0) begin
        free_fifo[t][c].push_front(allocated[t][c].pop_back());
      end
    end
    rob[t].delete();
    expected[t].delete();
    work[t].delete();
    undo_log[t].delete();
    repair_second[t] = 1'b0;
  endfunction

  // Repair: every uop after the branch is undone, newest first, so the map
  // and the free lists stand as the serial rename left them after the branch
  function automatic void model_repair(int t, logic [31:0] branch);
    while (undo_log[t].size() > 0 && undo_log[t][$].uid != branch) begin
      undo_entry_t u;
      u = undo_log[t].pop_back();
      if (u.has_dst) begin
        spec_map[t][u.index] = u.previous;
        free_fifo[t][u.fp].push_front(u.tag);
        if (allocated[t][u.fp].pop_back() != u.tag) begin
          fail("model undo out of allocation order");
        end
      end
    end
    if (undo_log[t].size() == 0) begin
      fail($sformatf("repaired branch %0d not in flight", branch));
    end
    while (rob[t].size() > 0 && rob[t][$].uid > branch) begin
      void'(rob[t].pop_back());
    end
    for (int i = res_queue[t].size() - 1; i >= 0; i--) begin
      if (res_queue[t][i].uid > branch) begin
        res_queue[t].delete(i);
      end
    end
    expected[t].delete();
    work[t].delete();
  endfunction

  // Serial rename of one bundle
  function automatic expect_t model_rename(int t, bit trace, tb_lane_t lanes[BundleWidth],
                                           int count, output int first_uses);
    expect_t e;
    e          = '0;
    e.thread   = thread_t'(t);
    e.trace    = trace;
    first_uses = 0;
    for (int l = 0; l < count; l++) begin
      bundle_lane_t bl;
      ren_uop_t ru;
      bl          = lanes[l].lane;
      ru          = '0;
      ru.uop      = bl.uop;
      ru.fetch_id = bl.fetch_id;
      ru.trace    = trace;
      for (int s = 0; s < NumSrcs; s++) begin
        areg_ref_t r;
        r = lanes[l].true_src[s];
        if (is_renamed(r)) begin
          ru.src_tag[s] = '{valid: 1'b1, tag: spec_map[t][map_index(r.areg)]};
        end
        if (trace && bl.tsrc[s].kind == SrcLiveFirst) begin
          first_uses++;
        end
      end
      if (is_renamed(bl.uop.dst)) begin
        int c;
        int index;
        c          = bl.uop.dst.areg.fp ? 1 : 0;
        index      = int'(map_index(bl.uop.dst.areg));
        ru.dst_tag = '{valid: 1'b1, tag: free_fifo[t][c].pop_front()};
        allocated[t][c].push_back(ru.dst_tag.tag);
        ru.prev_tag = trace ? '0 : spec_map[t][index];
        undo_log[t].push_back('{uid: lanes[l].uid, has_dst: 1'b1, fp: 1'(c), index: 6'(index),
                              tag: ru.dst_tag.tag, previous: spec_map[t][index]});
        spec_map[t][index] = ru.dst_tag.tag;
      end else begin
        undo_log[t].push_back('{uid: lanes[l].uid, has_dst: 1'b0, fp: 1'b0, index: 6'd0,
                              tag: '0, previous: '0});
      end
      e.uid[l]         = lanes[l].uid;
      e.lane_valid[l]  = 1'b1;
      e.lane[l]        = ru;
      e.block_start[l] = bl.block_start;
      e.block_end[l]   = bl.block_end;
      e.covered[l]     = (bl.uop.fu inside {FuBr, FuJalr}) && (!trace || bl.exit_valid);
    end
    return e;
  endfunction

  // Every tag of a thread's share is free, or held by the architectural map
  // or an uncommitted allocation, never two of these; the speculative map
  // names only held tags
  function automatic void check_partition();
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < 2; c++) begin
        int  share;
        int  base;
        byte state [int];
        share = c ? FpPregsPerThr : IntPregsPerThr;
        base  = t * share;
        for (int i = 0; i < free_fifo[t][c].size(); i++) begin
          state[int'(free_fifo[t][c][i].idx)] += 8'd1;
        end
        for (int i = 0; i < allocated[t][c].size(); i++) begin
          state[int'(allocated[t][c][i].idx)] += 8'd1;
        end
        for (int r = 0; r < NumArchRegs; r++) begin
          if ((r >= 31) == (c == 1)) begin
            state[int'(arch_map[t][r].idx)] += 8'd1;
          end
        end
        for (int i = base; i < base + share; i++) begin
          if (!state.exists(i) || state[i] != 8'd1) begin
            fail($sformatf("model partition broken: thread %0d class %0d tag %0d", t, c, i));
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Bundle formation
  // ===========================================================================

  // Lanes of the next bundle of a thread; returns the lane count, zero when
  // the thread has nothing ready or too few free tags
  function automatic int form_bundle(int t, output bit trace, output tb_lane_t lanes[BundleWidth],
                                     input int cut);
    int count;
    int first_uses;
    bit crossed;
    int need[2];
    work_item item;
    count = 0;
    trace = 1'b0;
    for (int l = 0; l < BundleWidth; l++) begin
      lanes[l] = '0;
    end
    if (work[t].size() == 0) begin
      return 0;
    end
    item  = work[t][0];
    trace = item.is_trace;
    need  = '{0, 0};
    if (!trace) begin
      for (int i = 0; i < item.count; i++) begin
        lanes[i] = item.lanes[i];
        if (is_renamed(item.lanes[i].lane.uop.dst)) begin
          need[item.lanes[i].lane.uop.dst.areg.fp]++;
        end
      end
      count = item.count;
    end else begin
      int index;
      int position;
      first_uses = 0;
      crossed    = 1'b0;
      index      = 0;
      position   = item.position;
      while (count < cut && index < work[t].size() && work[t][index].is_trace) begin
        tb_lane_t tl;
        int uses;
        tl   = work[t][index].lanes[position];
        uses = 0;
        for (int s = 0; s < NumSrcs; s++) begin
          if (tl.lane.tsrc[s].kind == SrcLiveFirst) begin
            uses++;
          end
        end
        if (first_uses + uses > BundleMaxLiveIns) begin
          break;
        end
        first_uses += uses;
        lanes[count] = tl;
        if (is_renamed(tl.lane.uop.dst)) begin
          need[tl.lane.uop.dst.areg.fp]++;
        end
        count++;
        position++;
        if (position == work[t][index].count) begin
          if (crossed) begin
            break;
          end
          crossed = 1'b1;
          index++;
          position = 0;
        end
      end
    end
    if (need[0] > free_fifo[t][0].size() || need[1] > free_fifo[t][1].size()) begin
      return 0;
    end
    return count;
  endfunction

  // Take the lanes of a formed bundle off the thread's work
  function automatic void consume(int t, int count);
    if (!work[t][0].is_trace) begin
      void'(work[t].pop_front());
      return;
    end
    while (count > 0) begin
      int left;
      left = work[t][0].count - work[t][0].position;
      if (count >= left) begin
        count -= left;
        void'(work[t].pop_front());
      end else begin
        work[t][0].position += count;
        count = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Traffic settings
  // ===========================================================================

  int trace_percent = 60;
  int idle_percent = 10;
  int commit_percent = 70;
  int flush_per_mille = 3;
  int full_cut_percent = 80;
  int resolve_percent = 50;
  bit thread_enable[NumThreads] = '{1'b1, 1'b1};
  int max_trace_length = TraceSlots;
  bit commit_full = 1'b0;
  int fixed_trace_length = 0;
  bit debug_throughput = 1'b0;

  // Branch resolutions waiting to be sent

  // ===========================================================================
  // One cycle
  // ===========================================================================

  int cycle = 0;
  longint renamed_uops = 0;
  longint output_uops = 0;
  longint checked_bundles = 0;

  function automatic void drive_idle();
    bundle.valid         = 1'b0;
    bundle.thread        = '0;
    bundle.trace         = 1'b0;
    bundle.ctx           = '0;
    bundle.lane          = '0;
    bundle.int_dsts      = '0;
    bundle.fp_dsts       = '0;
    releases.valid       = 1'b0;
    releases.thread      = '0;
    releases.int_valid   = '0;
    releases.int_tag     = '0;
    releases.fp_valid    = '0;
    releases.fp_tag      = '0;
    releases.int_commits = '0;
    releases.fp_commits  = '0;
    flush.valid          = '0;
    flush.all            = '0;
    flush.age            = '0;
    flush.invalidate     = 1'b0;
    resolve_lane.valid   = '0;
    resolve_lane.res     = '0;
  endfunction

  // Inputs of the cycle ending at the next rising edge
  int bundle_thread;
  bit flush_thread[NumThreads];
  bit bundle_trace;
  tb_lane_t lanes[BundleWidth];
  int count;
  bit in_reset;

  function automatic void cycle_inputs();
    bit trace;
    drive_idle();
    for (int t = 0; t < NumThreads; t++) begin
      flush_thread[t] = 1'b0;
      while (thread_enable[t] && work[t].size() < 3) begin
        if (chance(trace_percent)) begin
          work[t].push_back(
              new_trace(
              t, fixed_trace_length > 0 ? fixed_trace_length : rnd_range(1, max_trace_length)));
        end else begin
          work[t].push_back(new_group(rnd_range(1, DecodeWidth)));
        end
      end
    end

    // Flush of one thread from the architectural map
    if (!in_reset && int'(rnd() % 1000) < flush_per_mille) begin
      int t;
      t = rnd_range(0, NumThreads - 1);
      flush_thread[t] = 1'b1;
      flush.valid[t]  = 1'b1;
      flush.all[t]    = 1'b1;
      for (int r = 0; r < NumArchRegs; r++) begin
        flush.arch_map[t][r] = arch_map[t][r];
      end
    end

    // Partial flush beside the captured mispredict; a full flush takes its place
    for (int t = 0; t < NumThreads; t++) begin
      if (repair_second[t] && !flush_thread[t]) begin
        flush.valid[t] = 1'b1;
        flush.age[t]   = repair_age_q[t];
      end
    end

    // Bundle: a random ready thread, sometimes a bubble
    count         = 0;
    bundle_thread = rnd_range(0, NumThreads - 1);
    if (!thread_enable[bundle_thread]) begin
      bundle_thread = 1 - bundle_thread;
    end
    if (!chance(idle_percent)) begin
      count = form_bundle(
          bundle_thread,
          trace,
          lanes,
          chance(
              full_cut_percent
          ) ? BundleWidth : rnd_range(
              1, BundleWidth)
      );
      if (count == 0) begin
        bundle_thread = 1 - bundle_thread;
        if (thread_enable[bundle_thread]) begin
          count = form_bundle(bundle_thread, trace, lanes, BundleWidth);
        end
      end
    end
    if (debug_throughput) begin
      $display("cycle %0d count %0d work %0d free %0d/%0d rob %0d", cycle, count, work[0].size(),
               free_fifo[0][0].size(), free_fifo[0][1].size(), rob[0].size());
    end
    if (count > 0) begin
      int need[2];
      need = '{0, 0};
      bundle.valid  = 1'b1;
      bundle.thread = thread_t'(bundle_thread);
      bundle.trace  = trace;
      bundle.ctx    = ctx_t'(rnd());
      for (int l = 0; l < count; l++) begin
        bundle.lane[l] = lanes[l].lane;
        if (is_renamed(lanes[l].lane.uop.dst)) begin
          need[lanes[l].lane.uop.dst.areg.fp]++;
        end
      end
      bundle.int_dsts = 3'(need[0]);
      bundle.fp_dsts  = 3'(need[1]);
    end

    // Resolutions in random order; a mispredict repairs from the checkpoint
    for (int t = 0; t < NumThreads; t++) begin
      repair_now[t] = 1'b0;
      if (!in_reset && !flush_thread[t] && !repair_second[t] && res_queue[t].size() > 0 && chance(
              resolve_percent
          )) begin
        int pick;
        pick                      = rnd_range(0, res_queue[t].size() - 1);
        resolve_lane.valid[t]          = 1'b1;
        resolve_lane.res[t].ckpt       = res_queue[t][pick].ckpt;
        resolve_lane.res[t].rob_id     = rob_id_t'(rnd());
        resolve_lane.res[t].age        = age_t'(rnd());
        resolve_lane.res[t].mispredict = chance(mispredict_percent);
        unresolved.delete(int'(res_queue[t][pick].uid));
        if (resolve_lane.res[t].mispredict) begin
          repair_now[t] = 1'b1;
          repair_uid[t] = res_queue[t][pick].uid;
          repair_age[t] = resolve_lane.res[t].age;
        end
        res_queue[t].delete(pick);
      end
    end

    // Commit of one thread, not the flushed or repairing one
    if (!in_reset && chance(commit_percent)) begin
      int t;
      int n;
      t = rnd_range(0, NumThreads - 1);
      if (rob[t].size() == 0 || flush_thread[t] || repair_now[t] || repair_second[t]) begin
        t = 1 - t;
      end
      n = commit_full ? CommitWidth : rnd_range(1, CommitWidth);
      if (!flush_thread[t] && !repair_now[t] && !repair_second[t] && rob[t].size() > 0) begin
        int ints;
        int fps;
        ints = 0;
        fps = 0;
        releases.valid = 1'b1;
        releases.thread = thread_t'(t);
        for (int i = 0; i < n && rob[t].size() > 0; i++) begin
          rob_entry_t re;
          if (unresolved.exists(int'(rob[t][0].uid))) begin
            break;
          end
          re = rob[t].pop_front();
          if (undo_log[t].pop_front().uid != re.uid) begin
            fail("model commit out of order");
          end
          if (re.dst_valid) begin
            int index;
            ptag_t previous;
            index    = int'(map_index(re.dst_areg));
            previous = arch_map[t][index];
            arch_map[t][index] = re.dst_tag;
            if (re.dst_tag.fp) begin
              releases.fp_valid[i] = 1'b1;
              releases.fp_tag[i]   = previous;
              fps++;
              if (allocated[t][1].pop_front() != re.dst_tag) begin
                fail("model commit out of allocation order");
              end
            end else begin
              releases.int_valid[i] = 1'b1;
              releases.int_tag[i]   = previous;
              ints++;
              if (allocated[t][0].pop_front() != re.dst_tag) begin
                fail("model commit out of allocation order");
              end
            end
          end
        end
        releases.int_commits = 3'(ints);
        releases.fp_commits  = 3'(fps);
      end
    end

    bundle_trace = trace;
  endfunction

  // Outputs of this cycle against the model, then the model's own step
  function automatic void cycle_model();
    int first_uses;
    bit trace;
    expect_t e;
    trace = bundle_trace;

    // Outputs seen in this cycle; the partial flush squashes the thread's bundles
    for (int t = 0; t < NumThreads; t++) begin
      if (repair_second[t] && rename.valid && rename.thread == thread_t'(t)) begin
        fail($sformatf("cycle %0d thread %0d: bundle left rename during its repair", cycle, t));
      end
    end
    if (!in_reset) begin
      check_outputs();
    end else if (rename.valid) begin
      fail("rename valid during reset");
    end

    // Model: rename in R1, then flush, then releases landing at the edge
    if (!in_reset && count > 0 && !flush.valid[bundle_thread]) begin
      e = model_rename(bundle_thread, trace, lanes, count, first_uses);
      expected[bundle_thread].push_back(e);
      consume(bundle_thread, count);
      renamed_uops += count;
      if (events.map_reads[bundle_thread] != 4'(trace ? first_uses : 0)) begin
        fail($sformatf(
             "map_reads %0d, model %0d", events.map_reads[bundle_thread], trace ? first_uses : 0));
      end

      // Later bundles of a trace that use its live-ins without a map read
      if (trace && first_uses == 0 && events.map_reads[bundle_thread] == 4'd0) begin
        bit reused;
        reused = 1'b0;
        for (int l = 0; l < count; l++) begin
          for (int s = 0; s < NumSrcs; s++) begin
            reused = reused || lanes[l].lane.tsrc[s].kind == SrcLiveIn;
          end
        end
        if (reused) begin
          reused_livein_bundles++;
        end
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (repair_second[t] && !flush_thread[t]) begin
        model_repair(t, repair_uid_q[t]);
        repairs++;
      end
      repair_second[t] = repair_now[t] && !flush_thread[t];
      repair_uid_q[t]  = repair_uid[t];
      repair_age_q[t]  = repair_age[t];
      if (flush_thread[t]) begin
        model_flush(t);
        res_queue[t].delete();
      end
    end
    if (releases.valid) begin
      for (int i = 0; i < CommitWidth; i++) begin
        if (releases.int_valid[i]) begin
          free_fifo[releases.thread][0].push_back(releases.int_tag[i]);
        end
        if (releases.fp_valid[i]) begin
          free_fifo[releases.thread][1].push_back(releases.fp_tag[i]);
        end
      end
    end
    check_partition();
  endfunction

  // Renamed bundle and free counts against the model
  function automatic void check_outputs();
    for (int t = 0; t < NumThreads; t++) begin
      if (avail.int_free[t] != 8'(free_fifo[t][0].size()) ||
          avail.fp_free[t] != 8'(free_fifo[t][1].size())) begin
        fail($sformatf(
             "cycle %0d thread %0d free counts %0d/%0d, model %0d/%0d",
             cycle,
             t,
             avail.int_free[t],
             avail.fp_free[t],
             free_fifo[t][0].size(),
             free_fifo[t][1].size()
             ));
      end
    end
    if (rename.valid) begin
      int t;
      expect_t e;
      t = int'(rename.thread);
      if (expected[t].size() == 0) begin
        fail($sformatf("cycle %0d unexpected bundle of thread %0d", cycle, t));
        return;
      end
      e = expected[t].pop_front();
      checked_bundles++;
      if (rename.trace != e.trace || rename.lane_valid != e.lane_valid ||
          rename.block_start != e.block_start || rename.block_end != e.block_end) begin
        fail($sformatf("cycle %0d bundle header differs", cycle));
      end
      for (int l = 0; l < BundleWidth; l++) begin
        if (e.lane_valid[l]) begin
          ren_uop_t seen;
          ren_uop_t want;
          seen = rename.lane[l];
          want = e.lane[l];
          output_uops++;
          if (seen.uop != want.uop || seen.fetch_id != want.fetch_id || seen.trace != want.trace) begin
            fail($sformatf("cycle %0d lane %0d payload differs", cycle, l));
          end
          for (int s = 0; s < NumSrcs; s++) begin
            if (seen.src_tag[s].valid != want.src_tag[s].valid ||
                (want.src_tag[s].valid && seen.src_tag[s].tag != want.src_tag[s].tag)) begin
              fail($sformatf(
                   "cycle %0d thread %0d %s lane %0d src %0d tag %0d:%0h, model %0d:%0h",
                   cycle,
                   t,
                   e.trace ? "trace" : "decode",
                   l,
                   s,
                   seen.src_tag[s].valid,
                   seen.src_tag[s].tag,
                   want.src_tag[s].valid,
                   want.src_tag[s].tag
                   ));
            end
          end
          if (seen.dst_tag != want.dst_tag) begin
            fail($sformatf(
                 "cycle %0d lane %0d dst tag %0h, model %0h", cycle, l, seen.dst_tag, want.dst_tag
                 ));
          end
          if (want.dst_tag.valid && seen.prev_tag != want.prev_tag) begin
            fail(
                $sformatf(
                "cycle %0d lane %0d prev tag %0h, model %0h", cycle, l, seen.prev_tag, want.prev_tag
                ));
          end
          if (seen.ckpt.valid && !e.covered[l]) begin
            fail($sformatf("cycle %0d lane %0d checkpoint on an uncovered uop", cycle, l));
          end
          if (seen.ckpt.valid) begin
            res_queue[t].push_back('{ckpt: seen.ckpt, uid: e.uid[l]});
            unresolved[int'(e.uid[l])] = 1'b1;
          end
          rob[t].push_back('{dst_valid: want.dst_tag.valid, dst_areg: want.uop.dst.areg,
                           dst_tag: want.dst_tag.tag, uid: e.uid[l]});
        end
      end
    end
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  // The cycle itself runs here; the phases below set knobs and wait
  bit running = 1'b0;
  int reset_left = 0;
  bit flush_in_reset = 1'b0;
  bit after_reset = 1'b0;

  always @(negedge clk) begin
    if (running) begin
      in_reset = reset_left > 0;
      if (in_reset) begin
        reset_left--;
        after_reset = 1'b1;
      end else if (after_reset) begin
        model_reset();
        for (int t = 0; t < NumThreads; t++) begin
          res_queue[t].delete();
          line_parity[t] = 1'b0;
        end
      end
      rst_n = !in_reset;
      cycle_inputs();
      if (in_reset && flush_in_reset) begin
        flush.valid = '1;
        flush.all   = '1;
      end
      if (!in_reset && after_reset) begin
        after_reset = 1'b0;
        if (!bundle.valid) begin
          fail($sformatf("cycle %0d: no bundle offered in the first cycle after reset", cycle));
        end
      end
      #1;
      cycle_model();
      cycle++;
    end
  end

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Reset held for some cycles with traffic offered; the first cycle after
  // it carries a bundle
  task automatic apply_reset(int length, bit with_flush);
    int saved_idle;
    saved_idle     = idle_percent;
    flush_in_reset = with_flush;
    reset_left     = length;
    idle_percent   = 0;
    do begin
      @(posedge clk);
    end while (reset_left != 0 || after_reset);
    idle_percent = saved_idle;
  endtask

  // No new work until the queued lines and groups have left rename
  task automatic settle();
    int guard;
    thread_enable = '{1'b0, 1'b0};
    guard = 0;
    while ((work[0].size() + work[1].size() + expected[0].size() + expected[1].size()) != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) begin
        fail("work never drained");
        return;
      end
    end
  endtask

  // Drain: commit everything, then every allocation has committed
  task automatic drain();
    int saved_commit;
    int saved_flush;
    saved_commit = commit_percent;
    saved_flush = flush_per_mille;
    flush_per_mille = 0;
    settle();
    commit_percent = 100;
    run_cycles(300);
    for (int t = 0; t < NumThreads; t++) begin
      if (rob[t].size() != 0 || allocated[t][0].size() != 0 || allocated[t][1].size() != 0) begin
        fail($sformatf("thread %0d did not drain", t));
      end
    end
    commit_percent  = saved_commit;
    flush_per_mille = saved_flush;
  endtask

  // ===========================================================================
  // Directed bundles
  // ===========================================================================

  function automatic uop_t alu(int dst, int src0, int src1);
    uop_t u;
    u = '0;
    u.fu = FuAlu;
    u.dst = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(dst)}};
    u.src[0] = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(src0)}};
    u.src[1] = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(src1)}};
    return u;
  endfunction

  // Decode groups whose uops read and overwrite each other's results
  task automatic directed_chains();
    work_item item;
    settle();
    item = new();
    item.is_trace = 1'b0;
    item.count = 4;
    item.lanes[0] = make_lane(alu(1, 2, 3));
    item.lanes[1] = make_lane(alu(4, 1, 1));
    item.lanes[2] = make_lane(alu(1, 4, 1));
    item.lanes[3] = make_lane(alu(7, 1, 4));
    work[0].push_back(item);
    item = new();
    item.is_trace = 1'b0;
    item.count = 4;
    item.lanes[0] = make_lane(alu(5, 5, 5));
    item.lanes[1] = make_lane(alu(5, 5, 5));
    item.lanes[2] = make_lane(alu(5, 5, 0));
    item.lanes[3] = make_lane(alu(0, 5, 5));
    work[0].push_back(item);
    run_cycles(8);
  endtask

  // Two lines in one bundle: the second reads the first's live-outs
  task automatic directed_line_boundary();
    work_item first;
    work_item second;
    settle();
    first = new();
    first.is_trace = 1'b1;
    first.count = 3;
    first.lanes[0] = make_lane(alu(5, 1, 2));
    first.lanes[1] = make_lane(alu(6, 5, 3));
    first.lanes[2] = make_lane(alu(5, 6, 5));
    second = new();
    second.is_trace = 1'b1;
    second.count = 5;
    second.lanes[0] = make_lane(alu(7, 5, 6));
    second.lanes[1] = make_lane(alu(5, 7, 5));
    second.lanes[2] = make_lane(alu(8, 6, 1));
    second.lanes[3] = make_lane(alu(6, 5, 8));
    second.lanes[4] = make_lane(alu(9, 6, 2));
    for (int i = 0; i < first.count; i++) begin
      first.lanes[i].lane.slot = slot_idx_t'(i);
      first.lanes[i].lane.line = line_parity[1];
      first.lanes[i].lane.trace_start = (i == 0);
      first.lanes[i].lane.trace_end = (i == first.count - 1);
    end
    for (int i = 0; i < second.count; i++) begin
      second.lanes[i].lane.slot = slot_idx_t'(i);
      second.lanes[i].lane.line = !line_parity[1];
      second.lanes[i].lane.trace_start = (i == 0);
      second.lanes[i].lane.trace_end = (i == second.count - 1);
    end
    encode_line(first);
    encode_line(second);
    work[1].push_back(first);
    work[1].push_back(second);
    run_cycles(8);
  endtask

  // One 16-uop line whose every uop reads the same two live-ins: only the
  // first bundle reads the map, the later ones take the trace record
  task automatic directed_livein_reuse();
    work_item item;
    int earlier;
    settle();
    earlier = reused_livein_bundles;
    item = new();
    item.is_trace = 1'b1;
    item.count = TraceSlots;
    for (int i = 0; i < item.count; i++) begin
      item.lanes[i] = make_lane(alu(10 + i % 4, 1, 2));
      item.lanes[i].lane.slot = slot_idx_t'(i);
      item.lanes[i].lane.line = line_parity[1];
      item.lanes[i].lane.trace_start = (i == 0);
      item.lanes[i].lane.trace_end = (i == item.count - 1);
    end
    line_parity[1] = !line_parity[1];
    encode_line(item);
    work[1].push_back(item);
    run_cycles(24);
    if (reused_livein_bundles - earlier < 2) begin
      fail($sformatf(
           "%0d later bundles without map reads, expected 2", reused_livein_bundles - earlier));
    end
  endtask

  // Six uops a cycle from one thread while its queue holds them
  task automatic throughput();
    int cycles;
    longint start_uops;
    idle_percent   = 0;
    full_cut_percent = 100;
    trace_percent  = 100;
    flush_per_mille = 0;
    commit_percent = 100;
    commit_full    = 1'b1;
    src_count_max  = 2;
    fixed_trace_length = 2 * BundleWidth;
    branch_enable  = 1'b0;
    drain();
    commit_percent = 100;
    thread_enable  = '{1'b1, 1'b0};
    run_cycles(20);
    start_uops = output_uops;
    cycles = 300;
    debug_throughput = $test$plusargs("debug");
    run_cycles(cycles);
    debug_throughput = 1'b0;
    if (output_uops - start_uops != longint'(cycles) * BundleWidth) begin
      fail($sformatf("throughput %0d uops in %0d cycles", output_uops - start_uops, cycles));
    end
    $display("throughput: %0.2f uops per cycle from one thread",
             real'(output_uops - start_uops) / real'(cycles));
    idle_percent   = 10;
    full_cut_percent = 80;
    trace_percent  = 60;
    flush_per_mille = 3;
    commit_percent = 70;
    commit_full    = 1'b0;
    branch_enable  = 1'b1;
    src_count_max  = 3;
    fixed_trace_length = 0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(32'h9e3779b9 ^ 32'(seed));
    for (int t = 0; t < NumThreads; t++) begin
      line_parity[t] = 1'b0;
    end
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    running = 1'b1;
    apply_reset(3, 1'b1);

    directed_chains();
    directed_line_boundary();
    directed_livein_reuse();
    thread_enable = '{1'b1, 1'b1};

    run_cycles(3000);
    apply_reset(2, 1'b0);
    run_cycles(2000);

    // Long traces with many live-ins, little commit
    int_pool = 20;
    commit_percent = 40;
    run_cycles(2000);
    int_pool = 8;
    commit_percent = 70;

    // Full flushes every few cycles
    flush_per_mille = 60;
    run_cycles(2000);
    flush_per_mille = 3;

    // Mispredicts repaired from their checkpoints, resolved out of order
    mispredict_percent = 15;
    run_cycles(4000);
    mispredict_percent = 0;
    if (repairs < 100) begin
      fail($sformatf("only %0d repairs", repairs));
    end

    // Reset in mid-traffic
    apply_reset(1, 1'b1);
    run_cycles(1500);

    throughput();

    drain();
    for (int t = 0; t < NumThreads; t++) begin
      if (expected[t].size() != 0) begin
        fail($sformatf("thread %0d: %0d bundles never left rename", t, expected[t].size()));
      end
    end

    if (checked_bundles < 1000) begin
      fail($sformatf("only %0d bundles checked", checked_bundles));
    end
    if (errors == 0) begin
      $display("PASS %s (seed %0d, %0d bundles, %0d uops, %0d repairs)", test_name, seed,
               checked_bundles, output_uops, repairs);
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
