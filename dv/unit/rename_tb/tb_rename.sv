// =============================================================================
// tb_rename.sv : rename block against the serial rename model
// =============================================================================

`timescale 1ns / 1ps

module tb_rename;
  import dsc_pkg::*;
  import rename_model_pkg::*;

  // ===========================================================================
  // Clock, reset and the block
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dsc_bundle_if bundle ();
  dsc_rename_if renamed ();
  dsc_release_if releases ();
  dsc_flush_if flush ();

  assign flush.squash = flush.valid;
  dsc_resolve_if resolve ();
  dsc_resolve_if resolve_lane ();
  dsc_walk_if walk ();
  dsc_avail_if avail ();
  dsc_event_if map_events ();
  dsc_event_if ckpt_events ();
  logic [NumThreads-1:0] hold;

  dsc_rename dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .bundle     (bundle),
      .rename     (renamed),
      .releases   (releases),
      .flush      (flush),
      .resolve    (resolve),
      .walk       (walk),
      .avail      (avail),
      .map_events (map_events),
      .ckpt_events(ckpt_events),
      .hold       (hold)
  );

  // Captured lane
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      resolve.early_valid[t] = rst_n && dsc_tb_pkg::lane_kept(
          resolve_lane.valid[t], flush.valid[t], flush.all[t], flush.age[t], resolve_lane.res[t].age);
    end
  end

  assign resolve.early_res = resolve_lane.res;

  always_ff @(posedge clk) begin
    resolve.valid <= resolve.early_valid;
    resolve.res   <= resolve.early_res;
  end

  // ===========================================================================
  // Stream of one thread, as thread select would hand it over
  // ===========================================================================

  typedef struct {
    bundle_lane_t lane;
    bit           trace;
    int           line_seq;
    int           line_cover;
    bit           covered;
    bit           group_end;
    int           first_uses;
  } stream_lane_t;

  typedef struct {
    int                     r1_cycle;
    int                     thread;
    int                     drop;
    bit                     trace;
    ctx_t                   ctx;
    int                     lanes;
    expect_lane_t           lane[BundleWidth];
    logic [BundleWidth-1:0] block_start;
    logic [BundleWidth-1:0] block_end;
  } expect_bundle_t;

  localparam int DropNever = 0;
  localparam int DropMust = 1;
  localparam int DropMay = 2;

  rename_model model;
  stream_lane_t stream[NumThreads][$];
  expect_bundle_t expected[$];
  int line_record[NumThreads][int];
  int line_start[NumThreads][int];
  int line_seq[NumThreads];
  age_t next_age[NumThreads];
  int ages[NumThreads][$];
  int next_uid = 0;

  // The renamed bundle is on the rename interface two cycles after R1, in the
  // cycle in which dispatch writes it in D
  int latency = 2;
  int cycle = 0;

  // Knobs of the running phase
  bit run_bundles = 1'b1;
  bit run_resolve = 1'b1;
  bit run_commit = 1'b1;
  int only_thread = -1;
  bit finishing = 1'b0;
  bit full_bundles = 1'b0;
  bit small_pool = 1'b0;
  int bundle_percent = 80;
  int trace_percent = 70;
  int branch_percent = 12;
  int resolve_percent = 40;
  int commit_percent = 60;
  int commit_delay = 20;
  int flush_per_mille = 3;
  int mispredict_percent = 0;

  // Repair in progress per thread: resolution cycle, partial flush due
  int repair_cycle[NumThreads] = '{-100, -100};
  int pf_cycle[NumThreads] = '{-100, -100};
  age_t pf_age[NumThreads];
  int repairs = 0;
  int repair_events = 0;
  int returned[NumThreads][2];

  // A bundle in R1 beside the resolution at the port renames and allocates,
  // because rename sees the mispredict a cycle later
  int squashed_cycle[NumThreads] = '{-100, -100};
  int squashed_dsts[NumThreads][2];
  int repairs_in_flight = 0;

  // Walks: this testbench answers the walk port as the ROB would
  int walk_percent = 0;
  int walk_cycle[NumThreads] = '{-100, -100};
  int walk_end[NumThreads] = '{-100, -100};
  map_write_t walk_list[NumThreads][$];
  logic [CkptsPerThread-1:0] walk_keep[NumThreads];
  int walk_running = -1;
  int walk_started = -1;
  int walks = 0;
  int walk_events = 0;
  int committed_allocs[NumThreads][2];
  int reset_at = -1;
  int reset_length = 0;
  bit reset_flushes = 1'b0;
  bit ckpt_trace = 1'b0;

  // Directed line: length and branch slots fixed, no indirect end
  int forced_count = 0;
  int forced_branches[$];

  // Results
  int errors = 0;
  int error_kind[string];
  int bundles_in = 0;
  int bundles_out = 0;
  int uops_out = 0;
  int ckpts_seen = 0;
  int ckpt_denied = 0;
  int resolutions = 0;
  int released = 0;
  int flushes = 0;
  int resets = 0;
  int spans = 0;
  int span_reads = 0;

  function automatic void fail(string kind, string text);
    errors++;
    if (!error_kind.exists(kind)) error_kind[kind] = 0;
    error_kind[kind]++;
    if (error_kind[kind] <= 8) $display("ERROR %0d [%s] %s", cycle, kind, text);
  endfunction

  // ===========================================================================
  // Uop generation
  // ===========================================================================

  function automatic int chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic areg_ref_t int_reg(bit allow_x0);
    areg_ref_t r;
    int pool = small_pool ? 4 : 8;
    r.valid = 1'b1;
    r.areg.fp = 1'b0;
    r.areg.num = 5'(1 + $urandom % (pool - 1));
    if (allow_x0 && chance(5)) r.areg.num = 5'd0;
    if (!small_pool && chance(4)) r.areg.num = 5'(1 + $urandom % 31);
    return r;
  endfunction

  function automatic areg_ref_t fp_reg();
    areg_ref_t r;
    r.valid = 1'b1;
    r.areg.fp = 1'b1;
    r.areg.num = 5'($urandom % (small_pool ? 2 : 6));
    if (!small_pool && chance(4)) r.areg.num = 5'($urandom % 32);
    return r;
  endfunction

  function automatic uop_t random_uop(fu_e fu, logic [PcWidth-1:0] pc);
    uop_t u;
    u = '0;
    u.pc = pc;
    u.rvc = 1'($urandom);
    u.fu = fu;
    u.op = op_t'($urandom % 32);
    u.imm = imm_t'($urandom);
    case (fu)
      FuAlu, FuMul, FuDiv: begin
        u.dst = int_reg(1'b1);
        u.src[0] = int_reg(1'b1);
        if (chance(60)) u.src[1] = int_reg(1'b1);
      end
      FuLoad: begin
        u.dst = chance(80) ? int_reg(1'b1) : fp_reg();
        u.src[0] = int_reg(1'b0);
      end
      FuStore: begin
        u.src[0] = int_reg(1'b0);
        u.src[1] = chance(75) ? int_reg(1'b1) : fp_reg();
      end
      FuFpu, FuFdiv: begin
        u.dst = chance(85) ? fp_reg() : int_reg(1'b1);
        u.src[0] = chance(90) ? fp_reg() : int_reg(1'b0);
        if (chance(70)) u.src[1] = fp_reg();
        if (chance(25)) u.src[2] = fp_reg();
      end
      FuBr: begin
        u.src[0] = int_reg(1'b1);
        u.src[1] = int_reg(1'b1);
        u.pred_taken = 1'($urandom);
      end
      FuJal: begin
        if (chance(70)) u.dst = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'd1}};
      end
      FuJalr: begin
        u.src[0] = int_reg(1'b0);
        if (chance(50)) u.dst = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'd1}};
      end
      FuCsr: begin
        u.dst = int_reg(1'b1);
        u.src[0] = int_reg(1'b1);
      end
      default: ;
    endcase

    // One read per register and slot keeps first-use flags unambiguous
    for (int s = 1; s < NumSrcs; s++) begin
      for (int o = 0; o < s; o++) begin
        if (u.src[s].valid && u.src[o].valid && u.src[s].areg == u.src[o].areg) u.src[s] = '0;
      end
    end
    return u;
  endfunction

  function automatic fu_e random_fu();
    int pick = $urandom % 100;
    if (pick < 45) return FuAlu;
    if (pick < 58) return FuLoad;
    if (pick < 66) return FuStore;
    if (pick < 71) return FuMul;
    if (pick < 73) return FuDiv;
    if (pick < 88) return FuFpu;
    if (pick < 90) return FuFdiv;
    if (pick < 93) return FuJal;
    return FuAlu;
  endfunction

  function automatic bundle_lane_t junk_lane();
    bundle_lane_t lane;
    lane = $bits(bundle_lane_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    lane.valid = 1'b0;
    return lane;
  endfunction

  // ===========================================================================
  // Trace line: real uops, then the fill unit's encoding
  // ===========================================================================

  task automatic make_line(int t);
    uop_t uops[TraceSlots];
    int count;
    int target = chance(30) ? 1 + $urandom % 5 : 4 + $urandom % 13;
    int branch_limit = full_bundles ? 2 : TraceMaxBranches;
    int branches = 0;
    int exit_slot[TraceExits];
    bit ends_indirect = 1'b0;
    bit seen_first[int];
    int seq = line_seq[t]++;
    logic [PcWidth-1:0] pc = PcWidth'({$urandom, 1'b0});
    fetch_id_t fetch_id = fetch_id_t'($urandom);
    int cover_count;

    if (full_bundles) target = 6 + $urandom % 11;
    if (forced_count > 0) target = forced_count;
    count = 0;
    while (count < target) begin
      fu_e fu = random_fu();
      if (forced_count > 0) begin
        fu = FuAlu;
        foreach (forced_branches[b]) if (forced_branches[b] == count) fu = FuBr;
      end else if (count == target - 1 && chance(15)) begin
        fu = FuJalr;
        ends_indirect = 1'b1;
      end else if (branches < branch_limit && chance(branch_percent)) begin
        fu = FuBr;
      end
      uops[count] = random_uop(fu, pc + PcWidth'(4 * count));
      if (fu == FuBr) exit_slot[branches++] = count;
      count++;
      if (branches == TraceMaxBranches || fu == FuJalr) break;
    end
    exit_slot[3] = count - 1;
    cover_count  = branches + (ends_indirect ? 1 : 0);

    for (int i = 0; i < count; i++) begin
      stream_lane_t s;
      bundle_lane_t lane;
      int first_uses = 0;
      lane = '0;
      lane.valid = 1'b1;
      lane.uop = uops[i];
      lane.fetch_id = fetch_id;
      lane.slot = slot_idx_t'(i);
      lane.line = seq[0];
      lane.trace_start = (i == 0);
      lane.trace_end = (i == count - 1);

      // Sources: newest earlier writer, else a live-in, first use flagged
      for (int src = 0; src < NumSrcs; src++) begin
        areg_ref_t r = uops[i].src[src];
        int producer = -1;
        lane.tsrc[src] = '0;
        if (!r.valid) continue;
        if (is_renamed(r)) begin
          for (int j = 0; j < i; j++) begin
            if (is_renamed(uops[j].dst) && uops[j].dst.areg == r.areg) producer = j;
          end
        end
        if (producer >= 0) begin
          lane.tsrc[src] = '{kind: SrcLocal, value: 6'(producer)};
        end else if (is_renamed(r) && !seen_first.exists(int'(r.areg))) begin
          seen_first[int'(r.areg)] = 1;
          lane.tsrc[src] = '{kind: SrcLiveFirst, value: 6'(r.areg)};
          first_uses++;
        end else begin
          lane.tsrc[src] = '{kind: SrcLiveIn, value: is_renamed(r) ? 6'(r.areg) : 6'd0};
        end
      end

      // Last writer at or before each exit of this trace
      if (is_renamed(uops[i].dst)) begin
        for (int k = 0; k < TraceExits; k++) begin
          bit last = 1'b1;
          if (k < TraceMaxBranches && k >= branches) continue;
          if (i > exit_slot[k]) continue;
          for (int j = i + 1; j <= exit_slot[k]; j++) begin
            if (is_renamed(uops[j].dst) && uops[j].dst.areg == uops[i].dst.areg) last = 1'b0;
          end
          lane.last_writer[k] = last;
        end
      end

      s.covered = 1'b0;
      for (int k = 0; k < branches; k++) begin
        if (exit_slot[k] == i) begin
          lane.exit_valid = 1'b1;
          lane.exit = 2'(k);
          s.covered = 1'b1;
        end
      end
      if (ends_indirect && i == count - 1) begin
        lane.exit_valid = 1'b1;
        lane.exit = 2'd3;
        s.covered = 1'b1;
      end

      s.lane = lane;
      s.trace = 1'b1;
      s.line_seq = seq;
      s.line_cover = cover_count;
      s.group_end = 1'b0;
      s.first_uses = first_uses;
      stream[t].push_back(s);
    end
  endtask

  // ===========================================================================
  // Decode block: groups of one to four, a control transfer only last
  // ===========================================================================

  task automatic make_block(int t);
    int groups = 1 + $urandom % 3;
    logic [PcWidth-1:0] pc = PcWidth'({$urandom, 1'b0});
    bit serial = chance(5);
    if (serial) groups = 1;
    for (int g = 0; g < groups; g++) begin
      int  group_size = serial ? 1 : 1 + $urandom % DecodeWidth;
      bit  has_control = chance(branch_percent * 4);
      fu_e last_fu = FuBr;
      int  pick = $urandom % 100;
      if (pick >= 60) last_fu = pick < 75 ? FuJal : FuJalr;
      for (int i = 0; i < group_size; i++) begin
        stream_lane_t s;
        fu_e fu = random_fu();
        if (fu == FuJal) fu = FuAlu;
        if (serial) fu = FuCsr;
        else if (has_control && i == group_size - 1) fu = last_fu;
        s.lane = '0;
        s.lane.valid = 1'b1;
        s.lane.uop = random_uop(fu, pc);
        s.lane.fetch_id = fetch_id_t'($urandom);
        s.lane.block_start = (g == 0 && i == 0);
        s.lane.block_end = (g == groups - 1 && i == group_size - 1) || (has_control && last_fu == FuJalr &&
                                                                  i == group_size - 1);
        s.trace = 1'b0;
        s.line_seq = -1;
        s.line_cover = 0;
        s.covered = fu inside {FuBr, FuJalr};
        s.group_end = (i == group_size - 1);
        s.first_uses = 0;
        stream[t].push_back(s);
        pc += 4;
      end
      if (has_control && last_fu == FuJalr) break;
    end
  endtask

  task automatic refill(int t);
    while (stream[t].size() < 2 * TraceSlots) begin
      if (chance(trace_percent)) make_line(t);
      else make_block(t);
    end
  endtask

  // ===========================================================================
  // Bundle formation and serial rename at R1
  // ===========================================================================

  // Lanes thread select would take now, or none when resources are short
  function automatic int take_count(int t);
    int n = 0;
    int lines = 0;
    int last_seq = -1;
    int first_uses = 0;
    int want = full_bundles ? BundleWidth : (chance(75) ? BundleWidth : 1 + $urandom % BundleWidth);
    int need[2] = '{0, 0};
    if (stream[t].size() == 0) return 0;
    if (!stream[t][0].trace) begin
      while (n < stream[t].size()) begin
        n++;
        if (stream[t][n-1].group_end) break;
      end
    end else begin
      while (n < want && n < stream[t].size() && stream[t][n].trace) begin
        if (stream[t][n].line_seq != last_seq) begin
          if (lines == 2 || (finishing && lines == 1)) break;
          lines++;
          last_seq = stream[t][n].line_seq;
        end
        if (first_uses + stream[t][n].first_uses > BundleMaxLiveIns) break;
        first_uses += stream[t][n].first_uses;
        n++;
      end
    end
    for (int i = 0; i < n; i++) begin
      if (is_renamed(stream[t][i].lane.uop.dst)) need[stream[t][i].lane.uop.dst.areg.fp]++;
    end
    if (need[0] > model.free_count(t, ClassInt) || need[1] > model.free_count(t, ClassFp)) return 0;
    if (model.window[t].size() + n > InFlightLimit) return 0;
    return n;
  endfunction

  task automatic present_bundle(int t, int n, output int live_firsts);
    expect_bundle_t e;
    int lines = 0;
    int last_seq = -1;
    int first_line_writes[int];
    int close_at_end[$];
    bundle.valid = 1'b1;
    bundle.thread = thread_t'(t);
    bundle.trace = stream[t][0].trace;
    bundle.ctx = ctx_t'($urandom);
    bundle.int_dsts = '0;
    bundle.fp_dsts = '0;
    live_firsts = 0;
    e.r1_cycle = cycle;
    e.thread = t;
    e.drop = DropNever;
    e.trace = bundle.trace;
    e.ctx = bundle.ctx;
    e.lanes = n;
    e.block_start = '0;
    e.block_end = '0;
    for (int i = 0; i < BundleWidth; i++) bundle.lane[i] = junk_lane();

    for (int i = 0; i < n; i++) begin
      stream_lane_t s = stream[t].pop_front();
      ptag_ref_t [NumSrcs-1:0] src;
      ptag_ref_t dst;
      ptag_t prev;
      inflight_uop_t u;
      int record = -1;
      expect_lane_t x;

      bundle.lane[i] = s.lane;
      if (is_renamed(s.lane.uop.dst)) begin
        if (s.lane.uop.dst.areg.fp) bundle.fp_dsts++;
        else bundle.int_dsts++;
      end
      for (int k = 0; k < NumSrcs; k++) if (s.lane.tsrc[k].kind == SrcLiveFirst) live_firsts++;

      // Second line reading the first line's live-outs in one bundle
      if (s.trace && s.line_seq != last_seq) begin
        lines++;
        last_seq = s.line_seq;
      end
      if (s.trace && lines == 1 && s.lane.last_writer[3]) begin
        first_line_writes[int'(s.lane.uop.dst.areg)] = 1;
      end
      if (s.trace && lines == 2) begin
        for (int k = 0; k < NumSrcs; k++) begin
          if (s.lane.tsrc[k].kind == SrcLiveFirst && first_line_writes.exists(
                  int'(s.lane.tsrc[k].value)
              ))
            span_reads++;
        end
      end

      // Checkpoint capture in R1, at every trace start and covered decode branch
      if (s.trace && s.lane.trace_start) begin
        if (model.held_ckpts(t, cycle) < CkptsPerThread) record = model.new_record(t, s.line_cover, next_uid);
        else ckpt_denied++;
        line_record[t][s.line_seq] = record;
      end
      if (s.trace && s.lane.trace_start) line_start[t][s.line_seq] = cycle;
      if (!s.trace && s.covered) begin
        if (model.held_ckpts(t, cycle) < CkptsPerThread) record = model.new_record(t, 1, next_uid);
        else ckpt_denied++;
      end
      if (ckpt_trace && ((s.trace && s.lane.trace_start) || (!s.trace && s.covered)))
        $display(
            "ckpt %0d: thread %0d lane %0d %s capture record %0d, %0d live after",
            cycle,
            t,
            i,
            s.trace ? "trace" : "decode",
            record,
            model.live_ckpts(
                t
            )
        );
      if (s.trace && (s.covered || s.lane.trace_end)) begin
        record = line_record[t].exists(s.line_seq) ? line_record[t][s.line_seq] : -1;
      end
      if ((s.trace && s.lane.trace_end) || (!s.trace && s.covered)) close_at_end.push_back(record);
      if (s.trace && !s.covered) record = -1;

      model.rename_uop(t, s.lane.uop, src, dst, prev);
      x.want = '0;
      x.want.uop = s.lane.uop;
      x.want.fetch_id = s.lane.fetch_id;
      x.want.trace = s.trace;
      x.want.src_tag = src;
      x.want.dst_tag = dst;
      x.want.prev_tag = s.trace ? '0 : prev;
      x.want.ckpt = '{valid: record >= 0, id: '0, exit: s.lane.exit};
      x.check_ckpt = s.covered;
      x.ckpt_record = s.covered ? record : -1;
      x.check_exit = s.trace && s.covered;
      x.uid = next_uid;
      x.line_start = s.trace && line_start[t].exists(s.line_seq) ? line_start[t][s.line_seq] : -1;
      e.lane[i] = x;
      e.block_start[i] = s.lane.block_start;
      e.block_end[i] = s.lane.block_end;

      u.has_dst = dst.valid;
      u.cls = dst.tag.fp ? ClassFp : ClassInt;
      u.index = is_renamed(s.lane.uop.dst) ? int'(map_index(s.lane.uop.dst.areg)) : 0;
      u.tag = dst.tag;
      u.prev = prev;
      u.needs_resolve = s.covered;
      u.resolved = 1'b0;
      u.resolve_cycle = 0;
      u.ckpt_record = s.covered ? record : -1;
      u.uid = next_uid;
      u.seen = 1'b0;
      u.seen_ckpt = '0;
      next_uid++;
      u.ready_cycle = cycle + latency + 3 + (commit_delay > 0 ? $urandom % commit_delay : 0);
      model.window[t].push_back(u);
      ages[t].push_back(int'(next_age[t]));
      next_age[t]++;
    end
    foreach (close_at_end[k]) model.close_record(close_at_end[k], cycle);
    if (lines == 2) spans++;
    if (ckpt_trace) begin
      string text = "";
      for (int i = 0; i < n; i++) begin
        text = {
          text,
          $sformatf(
              " %s%0d%s%s",
              bundle.lane[i].trace_start ? "|" : "",
              int'(bundle.lane[i].slot),
              e.lane[i].check_ckpt ? "b" : "",
              e.lane[i].check_ckpt && e.lane[i].ckpt_record >= 0 ? $sformatf(
                  "r%0d", e.lane[i].ckpt_record
              ) : ""
          )
        };
      end
      $display("ckpt %0d: thread %0d %s bundle:%s", cycle, t, e.trace ? "trace" : "decode", text);
    end
    expected.push_back(e);
    bundles_in++;
  endtask

  // ===========================================================================
  // Output check against the expected queue
  // ===========================================================================

  task automatic compare_bundle(expect_bundle_t e);
    string where;
    if (renamed.thread != thread_t'(e.thread) || renamed.trace != e.trace || renamed.ctx != e.ctx)
      fail("pass", $sformatf(
           "bundle of cycle %0d: thread/trace/ctx %0d/%0d/%0h, expected %0d/%0d/%0h",
           e.r1_cycle,
           renamed.thread,
           renamed.trace,
           renamed.ctx,
           e.thread,
           e.trace,
           e.ctx
           ));
    for (int i = 0; i < BundleWidth; i++) begin
      bit valid = i < e.lanes;
      ren_uop_t seen = renamed.lane[i];
      ren_uop_t want;
      if (renamed.lane_valid[i] != valid) begin
        fail("lanes", $sformatf(
             "bundle of cycle %0d: lane %0d valid %0b, expected %0b",
             e.r1_cycle,
             i,
             renamed.lane_valid[i],
             valid
             ));
      end
      if (!valid) continue;
      want = e.lane[i].want;
      where = $sformatf(
          "thread %0d bundle of cycle %0d lane %0d (%s fu %0d",
          e.thread,
          e.r1_cycle,
          i,
          e.trace ? "trace" : "decode",
          want.uop.fu
      );
      if (e.trace) where = {where, $sformatf(", trace from cycle %0d)", e.lane[i].line_start)};
      else where = {where, ")"};
      if (seen.uop != want.uop || seen.fetch_id != want.fetch_id || seen.trace != want.trace ||
          renamed.block_start[i] != e.block_start[i] || renamed.block_end[i] != e.block_end[i])
        fail("pass", {where, ": uop, fetch id, trace flag or block marks changed"});
      for (int s = 0; s < NumSrcs; s++) begin
        if (seen.src_tag[s].valid != want.src_tag[s].valid ||
            (want.src_tag[s].valid && seen.src_tag[s].tag != want.src_tag[s].tag))
          fail("src", $sformatf(
               "%s src %0d (x%s%0d): tag %0b/%0h, expected %0b/%0h",
               where,
               s,
               want.uop.src[s].areg.fp ? "f" : "",
               want.uop.src[s].areg.num,
               seen.src_tag[s].valid,
               seen.src_tag[s].tag,
               want.src_tag[s].valid,
               want.src_tag[s].tag
               ));
      end
      if (seen.dst_tag.valid != want.dst_tag.valid ||
          (want.dst_tag.valid && seen.dst_tag.tag != want.dst_tag.tag))
        fail("dst", $sformatf(
             "%s dst: tag %0b/%0h, expected %0b/%0h (seen tag is %s)",
             where,
             seen.dst_tag.valid,
             seen.dst_tag.tag,
             want.dst_tag.valid,
             want.dst_tag.tag,
             model.locate(
                 e.thread, seen.dst_tag.tag
             )
             ));
      if ((want.dst_tag.valid || e.trace) && seen.prev_tag != want.prev_tag)
        fail(e.trace ? "prev-trace" : "prev-decode", $sformatf(
             "%s prev tag %0h, expected %0h", where, seen.prev_tag, want.prev_tag));
      for (int w = 0; w < model.window[e.thread].size(); w++) begin
        if (model.window[e.thread][w].uid == e.lane[i].uid) begin
          model.window[e.thread][w].seen = 1'b1;
          model.window[e.thread][w].seen_ckpt = seen.ckpt;
        end
      end
      if (e.lane[i].check_ckpt) begin
        if (seen.ckpt.valid != want.ckpt.valid) begin
          fail(
              !e.trace ? "ckpt-decode" : e.lane[i].line_start == e.r1_cycle ? "ckpt-trace-start" :
               "ckpt-trace-later",
              $sformatf(
              "%s checkpoint valid %0b, expected %0b with %0d live",
              where,
              seen.ckpt.valid,
              want.ckpt.valid,
              model.live_ckpts(
                  e.thread
              )
              ));
        end else if (seen.ckpt.valid) begin
          string text = model.bind_record(e.lane[i].ckpt_record, int'(seen.ckpt.id));
          ckpts_seen++;
          if (text != "") fail("ckpt", {where, ": ", text});
          if (e.lane[i].check_exit && seen.ckpt.exit != want.ckpt.exit)
            fail("ckpt", $sformatf(
                 "%s checkpoint exit %0d, expected %0d", where, seen.ckpt.exit, want.ckpt.exit));
        end
      end
    end
    uops_out += e.lanes;
  endtask

  task automatic check_outputs();
    while (expected.size() > 0 && expected[0].r1_cycle + latency < cycle) begin
      if (expected[0].drop == DropNever)
        fail(
            "missing", $sformatf(
            "thread %0d bundle of cycle %0d never left R3", expected[0].thread, expected[0].r1_cycle
            ));
      void'(expected.pop_front());
    end
    if (renamed.valid === 1'b1) begin
      if (expected.size() > 0 && expected[0].r1_cycle + latency == cycle) begin
        expect_bundle_t e = expected.pop_front();
        if (e.drop == DropMust)
          fail("squash", $sformatf(
               "thread %0d bundle of cycle %0d left R3 after its flush", e.thread, e.r1_cycle));
        compare_bundle(e);
        bundles_out++;
      end else begin
        fail("extra", $sformatf(
             "bundle of thread %0d left R3 with nothing due (next due %0d)",
             renamed.thread,
             expected.size() > 0 ? expected[0].r1_cycle + latency : -1
             ));
      end
    end else if (renamed.valid !== 1'b0) begin
      fail("x", "rename valid is unknown");
    end else if (expected.size() > 0 && expected[0].r1_cycle + latency == cycle) begin
      expect_bundle_t e = expected.pop_front();
      if (e.drop == DropNever)
        fail("missing", $sformatf(
             "thread %0d bundle of cycle %0d did not leave R3 in cycle %0d",
             e.thread,
             e.r1_cycle,
             cycle
             ));
    end
  endtask

  // ===========================================================================
  // One cycle of the neighborhood
  // ===========================================================================

  int commit_turn = 0;
  int reset_left = 0;

  task automatic idle_inputs();
    bundle.valid = 1'b0;
    bundle.thread = thread_t'($urandom);
    bundle.trace = 1'($urandom);
    bundle.ctx = ctx_t'($urandom);
    bundle.int_dsts = 3'($urandom);
    bundle.fp_dsts = 3'($urandom);
    for (int i = 0; i < BundleWidth; i++) bundle.lane[i] = junk_lane();
    releases.valid = 1'b0;
    releases.thread = '0;
    releases.int_valid = '0;
    releases.fp_valid = '0;
    releases.int_tag = '0;
    releases.fp_tag = '0;
    releases.int_commits = '0;
    releases.fp_commits = '0;
    resolve_lane.valid = '0;
    resolve_lane.res = '0;
    flush.valid = '0;
    flush.all = '0;
    flush.age = '0;
    flush.invalidate = 1'b0;
    walk.lane_valid = '0;
    walk.lane = '0;
    walk.done = 1'b0;
    walk.keep = '0;
    walk.commit_head = '0;
    flush.branch_id = '0;
  endtask

  task automatic drive_arch_map();
    for (int t = 0; t < NumThreads; t++) begin
      for (int i = 0; i < NumArchRegs; i++) flush.arch_map[t][i] = model.arch_map[t][i];
      flush.oldest_valid[t] = model.window[t].size() > 0;
      flush.oldest_age[t]   = ages[t].size() > 0 ? age_t'(ages[t][0]) : '0;
    end
  endtask

  // Correct resolution of the uop at a window position
  task automatic resolve_now(int t, int i, bit squashed);
    int record = model.window[t][i].ckpt_record;
    resolve_lane.valid[t] = 1'b1;
    resolve_lane.res[t] = '0;
    resolve_lane.res[t].rob_id = rob_id_t'($urandom);
    resolve_lane.res[t].age = age_t'(ages[t][i]);
    resolve_lane.res[t].mispredict = 1'b0;
    resolve_lane.res[t].taken = 1'($urandom);
    resolve_lane.res[t].target = pc_t'($urandom);
    // The resolution echoes the reference the uop carried out of rename
    if (model.window[t][i].seen) resolve_lane.res[t].ckpt = model.window[t][i].seen_ckpt;
    else if (record >= 0) resolve_lane.res[t].ckpt.valid = 1'b1;
    // The checkpoint unit acts on the captured lane, a cycle after the port
    if (!squashed) begin
      model.resolve(t, i, cycle + 1);
      resolutions++;
    end
    if (ckpt_trace && record >= 0)
      $display(
          "ckpt %0d: thread %0d resolve record %0d id %0d exit %0d, %0d pending, %0d live after%s",
          cycle,
          t,
          record,
          resolve_lane.res[t].ckpt.id,
          resolve_lane.res[t].ckpt.exit,
          model.records[record].pending,
          model.live_ckpts(
              t
          ),
          squashed ? " (squashed)" : ""
      );
  endtask

  task automatic start_over(int t);
    stream[t].delete();
    line_record[t].delete();
    ages[t].delete();
  endtask

  // Mispredict at a window position: serial state at the branch, younger
  // uops and the bundles in R1 to R3 squashed
  task automatic repair_now(int t, int i);
    int keep = i + 1;
    resolve_now(t, i, 1'b0);
    resolve_lane.res[t].mispredict = 1'b1;
    returned[t][0] = model.free_count(t, ClassInt);
    returned[t][1] = model.free_count(t, ClassFp);
    model.squash_after(t, i, cycle);
    returned[t][0] = model.free_count(t, ClassInt) - returned[t][0];
    returned[t][1] = model.free_count(t, ClassFp) - returned[t][1];
    if (ckpt_trace) $display("ckpt %0d: thread %0d mispredict at window %0d, %0d kept", cycle, t, i, keep);
    stream[t].delete();
    line_record[t].delete();
    while (ages[t].size() > keep) void'(ages[t].pop_back());
    next_age[t] = age_t'(ages[t][i] + 1);
    foreach (expected[k]) begin
      if (expected[k].thread == t && expected[k].r1_cycle + latency >= cycle) begin
        expected[k].drop = expected[k].r1_cycle + latency > cycle ? DropMust : DropMay;
        if (expected[k].trace) repairs_in_flight++;
      end
    end
    repair_cycle[t] = cycle;
    pf_cycle[t] = cycle + 1;
    pf_age[t] = age_t'(ages[t][i] + 1);
    repairs++;
  endtask

  // Mispredict of a branch that holds no checkpoint: the entries from the
  // oldest uncommitted one up to the branch are walked
  task automatic walk_now(int t, int i);
    walk_list[t].delete();
    walk_keep[t] = '0;
    for (int k = 0; k <= i; k++) begin
      map_write_t w;
      w = '0;
      if (model.window[t][k].has_dst) begin
        int index = model.window[t][k].index;
        w.valid = 1'b1;
        w.areg = index < 31 ? '{fp: 1'b0, num: 5'(index + 1)} : '{fp: 1'b1, num: 5'(index - 31)};
        w.tag = model.window[t][k].tag;
      end
      walk_list[t].push_back(w);
      if (k < i && model.window[t][k].needs_resolve && !model.window[t][k].resolved &&
          model.window[t][k].seen && model.window[t][k].seen_ckpt.valid)
        walk_keep[t][model.window[t][k].seen_ckpt.id] = 1'b1;
    end
    repair_now(t, i);
    repairs--;
    repair_cycle[t] = -100;
    walk_cycle[t] = cycle;
    walk_end[t] = cycle + 1000;
    walks++;
  endtask

  // ROB side of the walk port: entries from the cycle after the start, six a
  // cycle, done with the last
  task automatic drive_walk();
    for (int t = 0; t < NumThreads; t++) begin
      walk.commit_head[t].int_ptr = 8'(committed_allocs[t][0] % IntPregsPerThr);
      walk.commit_head[t].fp_ptr = 8'(committed_allocs[t][1] % FpPregsPerThr);
    end
    if (walk_running < 0) return;
    begin
      int t = walk_running;
      for (int k = 0; k < WalkWidth && walk_list[t].size() > 0; k++) begin
        walk.lane_valid[k] = 1'b1;
        walk.lane[k] = walk_list[t].pop_front();
      end
      walk.keep = walk_keep[t];
      if (walk_list[t].size() == 0) begin
        walk.done = 1'b1;
        walk_end[t] = cycle;
        walk_running = -1;
      end
    end
  endtask

  task automatic watch_walk_start();
    if (walk.start !== 1'b1) return;
    if (walk_running >= 0 || walk_started >= 0) begin
      fail("walk", "walk started while another runs");
      return;
    end
    walk_started = int'(walk.thread);
    if (walk_cycle[walk_started] < 0 || walk_list[walk_started].size() == 0)
      fail("walk", $sformatf("walk of thread %0d started without a mispredict", walk_started));
    else if (cycle != walk_cycle[walk_started] + 1)
      fail("walk", $sformatf("walk of thread %0d started %0d cycles after its resolution with the port free",
                             walk_started, cycle - walk_cycle[walk_started]));
  endtask

  // A bundle selected before the resolution reaches R1 in cycle 0 and is squashed
  task automatic present_squashed(int t, int n, output int live_firsts);
    expect_bundle_t e;
    bundle.valid = 1'b1;
    bundle.thread = thread_t'(t);
    bundle.trace = stream[t][0].trace;
    bundle.ctx = ctx_t'($urandom);
    bundle.int_dsts = '0;
    bundle.fp_dsts = '0;
    live_firsts = 0;
    for (int i = 0; i < BundleWidth; i++) bundle.lane[i] = junk_lane();
    for (int i = 0; i < n; i++) begin
      bundle.lane[i] = stream[t][i].lane;
      if (is_renamed(stream[t][i].lane.uop.dst)) begin
        if (stream[t][i].lane.uop.dst.areg.fp) bundle.fp_dsts++;
        else bundle.int_dsts++;
      end
      for (int k = 0; k < NumSrcs; k++) if (stream[t][i].lane.tsrc[k].kind == SrcLiveFirst) live_firsts++;
    end
    squashed_cycle[t] = cycle;
    squashed_dsts[t] = '{int'(bundle.int_dsts), int'(bundle.fp_dsts)};
    e.r1_cycle = cycle;
    e.thread = t;
    e.drop = DropMust;
    e.trace = bundle.trace;
    e.ctx = bundle.ctx;
    e.lanes = n;
    expected.push_back(e);
  endtask

  task automatic do_cycle();
    int free_before[NumThreads][2];
    int flush_thread = -1;
    int bundle_thread = -1;
    int commit_thread = -1;
    int reads_expected[NumThreads] = '{0, 0};
    int mispredict_at[NumThreads] = '{-1, -1};
    bit squashed_bundle = 1'b0;

    @(negedge clk);
    cycle++;
    idle_inputs();

    // Reset in mid-traffic
    if (reset_at == cycle) begin
      reset_left = reset_length;
      reset_flushes = 1'($urandom);
      resets++;
      model.reset();
      for (int t = 0; t < NumThreads; t++) begin
        start_over(t);
        repair_cycle[t] = -100;
        pf_cycle[t] = -100;
        walk_cycle[t] = -100;
        walk_end[t] = -100;
        walk_list[t].delete();
        committed_allocs[t] = '{0, 0};
      end
      walk_running = -1;
      walk_started = -1;
      foreach (expected[i])
      expected[i].drop = expected[i].r1_cycle + latency > cycle ? DropMust : DropMay;
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      drive_arch_map();
      if (reset_flushes) begin
        flush.valid = '1;
        flush.all   = '1;
      end
      #1;
      if (cycle > reset_at && renamed.valid !== 1'b0)
        fail("reset", "rename valid while rst_n is low");
      check_outputs();
      return;
    end
    rst_n = 1'b1;
    drive_arch_map();
    if (walk_started >= 0) begin
      walk_running = walk_started;
      walk_started = -1;
    end
    drive_walk();
    for (int t = 0; t < NumThreads; t++) begin
      free_before[t][0] = model.free_count(t, ClassInt);
      free_before[t][1] = model.free_count(t, ClassFp);
    end

    // Full flush of one thread
    if (flush_per_mille > 0 && ($urandom % 1000) < flush_per_mille) begin
      flush_thread = only_thread >= 0 ? only_thread : $urandom % NumThreads;
      if (cycle <= repair_cycle[flush_thread] + 1 || walk_cycle[flush_thread] >= 0) flush_thread = -1;
    end

    // Partial flush of a repair, one cycle after its resolution
    for (int t = 0; t < NumThreads; t++) begin
      if (pf_cycle[t] != cycle) continue;
      flush.valid[t] = 1'b1;
      flush.all[t] = 1'b0;
      flush.age[t] = pf_age[t];
      flush.branch_id[t] = rob_id_t'($urandom);
    end

    // Mispredicts, chosen before the bundle so that a bundle of the thread in
    // R1 in this cycle is squashed
    for (int t = 0; t < NumThreads; t++) begin
      int pick[$];
      if (mispredict_percent == 0 || !run_resolve || t == flush_thread || cycle <= repair_cycle[t] + 1) continue;
      if (!chance(mispredict_percent)) continue;
      if (walk_cycle[t] >= 0) continue;
      for (int i = 0; i < model.window[t].size(); i++) begin
        if (model.window[t][i].needs_resolve && !model.window[t][i].resolved && model.window[t][i].seen &&
            (model.window[t][i].seen_ckpt.valid || walk_percent > 0) && model.window[t][i].ready_cycle - 2 <= cycle)
          pick.push_back(i);
      end
      if (walk_percent > 0) begin
        int bare[$];
        foreach (pick[k]) if (!model.window[t][pick[k]].seen_ckpt.valid) bare.push_back(pick[k]);
        if (bare.size() > 0) pick = bare;
      end
      if (pick.size() > 0) mispredict_at[t] = pick[$urandom%pick.size()];
      if (mispredict_at[t] >= 0 && !model.window[t][mispredict_at[t]].seen_ckpt.valid &&
          (!chance(walk_percent) || walk_cycle[0] >= 0 || walk_cycle[1] >= 0 || (t == 1 && mispredict_at[0] >= 0)))
        mispredict_at[t] = -1;
    end

    // Bundle of one thread
    if (run_bundles && chance(bundle_percent)) begin
      int first = only_thread >= 0 ? only_thread : $urandom % NumThreads;
      for (int k = 0; k < NumThreads && bundle_thread < 0; k++) begin
        int t = (first + k) % NumThreads;
        int n;
        if (t == flush_thread || (only_thread >= 0 && t != only_thread)) continue;
        if (cycle == repair_cycle[t] + 1 || hold[t] === 1'b1 || walk_cycle[t] >= 0) continue;
        if (finishing && (stream[t].size() == 0 || !stream[t][0].trace || stream[t][0].lane.trace_start))
          continue;
        if (!finishing) refill(t);
        n = take_count(t);
        if (n > 0 && mispredict_at[t] >= 0) begin
          if (chance(50)) begin
            present_squashed(t, n, reads_expected[t]);
            if (!bundle.trace) reads_expected[t] = 0;
            squashed_bundle = 1'b1;
            bundle_thread = t;
          end
        end else if (n > 0) begin
          present_bundle(t, n, reads_expected[t]);
          if (!bundle.trace) reads_expected[t] = 0;
          bundle_thread = t;
        end
      end
    end

    // Resolutions, any covered branch that has left R3, in random order
    for (int t = 0; t < NumThreads; t++) begin
      int pick[$];
      if (mispredict_at[t] >= 0) begin
        if (model.window[t][mispredict_at[t]].seen_ckpt.valid) repair_now(t, mispredict_at[t]);
        else walk_now(t, mispredict_at[t]);
        continue;
      end
      if (cycle == repair_cycle[t] + 1 || walk_cycle[t] >= 0) continue;
      if (!run_resolve || !chance(resolve_percent)) continue;
      for (int i = 0; i < model.window[t].size(); i++) begin
        if (model.window[t][i].needs_resolve && !model.window[t][i].resolved &&
            model.window[t][i].ready_cycle - 2 <= cycle)
          pick.push_back(i);
      end
      if (pick.size() == 0) continue;
      resolve_now(t, pick[$urandom%pick.size()], t == flush_thread);
    end

    // In-order commit of one thread, releasing previous tags
    if (run_commit && chance(commit_percent)) begin
      for (int k = 0; k < NumThreads && commit_thread < 0; k++) begin
        int t = (commit_turn + k) % NumThreads;
        int n = 0;
        int limit = 1 + $urandom % CommitWidth;
        if (t == flush_thread || walk_cycle[t] >= 0) continue;
        if (commit_percent == 100) limit = CommitWidth;
        while (n < limit && n < model.window[t].size() && model.window[t][n].ready_cycle <= cycle &&
               (!model.window[t][n].needs_resolve ||
                (model.window[t][n].resolved && model.window[t][n].resolve_cycle < cycle)))
        n++;
        if (n == 0) continue;
        commit_thread = t;
        commit_turn = t + 1;
        releases.valid = 1'b1;
        releases.thread = thread_t'(t);
        for (int i = 0; i < n; i++) begin
          bit has_dst;
          int cls;
          ptag_t prev;
          model.commit_oldest(t, has_dst, cls, prev);
          void'(ages[t].pop_front());
          if (!has_dst) continue;
          committed_allocs[t][cls]++;
          if (cls == ClassFp) begin
            releases.fp_valid[i] = 1'b1;
            releases.fp_tag[i]   = prev;
            releases.fp_commits++;
          end else begin
            releases.int_valid[i] = 1'b1;
            releases.int_tag[i]   = prev;
            releases.int_commits++;
          end
          model.release_tag(t, cls, prev);
          released++;
        end
      end
    end

    // Flush acts after this cycle's rename
    if (flush_thread >= 0) begin
      flush.valid[flush_thread] = 1'b1;
      flush.all[flush_thread]   = 1'b1;
      model.full_flush(flush_thread, cycle);
      if (ckpt_trace) $display("ckpt %0d: thread %0d full flush", cycle, flush_thread);
      start_over(flush_thread);
      foreach (expected[i]) begin
        if (expected[i].thread == flush_thread && expected[i].r1_cycle + latency >= cycle)
          expected[i].drop = expected[i].r1_cycle + latency > cycle ? DropMust : DropMay;
      end
      flushes++;
    end

    // Checks on this cycle's outputs
    #1;
    check_outputs();
    watch_walk_start();
    for (int t = 0; t < NumThreads; t++) begin
      // Heads restored at the end of cycle 1 show their counts from cycle 2,
      // and a walk advances them from the commit heads until its end
      if (cycle == repair_cycle[t] + 1) begin
        free_before[t][0] -= returned[t][0];
        free_before[t][1] -= returned[t][1];
        if (squashed_cycle[t] == repair_cycle[t]) begin
          free_before[t][0] -= squashed_dsts[t][0];
          free_before[t][1] -= squashed_dsts[t][1];
        end
      end
      if (walk_cycle[t] >= 0 && cycle > walk_cycle[t]) begin
        free_before[t][0] = avail.int_free[t];
        free_before[t][1] = avail.fp_free[t];
      end
      if (avail.int_free[t] != 8'(free_before[t][0]) || avail.fp_free[t] != 8'(free_before[t][1]))
        fail("avail", $sformatf(
             "thread %0d free counts %0d/%0d, expected %0d/%0d",
             t,
             avail.int_free[t],
             avail.fp_free[t],
             free_before[t][0],
             free_before[t][1]
             ));
      if (map_events.map_reads[t] != 4'(reads_expected[t]))
        fail("reads", $sformatf(
             "thread %0d map reads %0d, expected %0d", t, map_events.map_reads[t], reads_expected[t]
             ));
      if (ckpt_events.repair[t]) begin
        repair_events++;
        if (cycle > repair_cycle[t] + 1)
          fail("events", $sformatf("thread %0d repair event %0d cycles after its resolution", t,
                                   cycle - repair_cycle[t]));
      end
      if (ckpt_events.walk[t]) walk_events++;
      if (ckpt_events.walk[t] && cycle != walk_cycle[t] + 1)
        fail("events", $sformatf("thread %0d walk event outside cycle 1 of a walk", t));
      if (ckpt_events.walk_busy[t] !== (walk_cycle[t] >= 0 && cycle > walk_cycle[t] && cycle <= walk_end[t]))
        fail("events", $sformatf("thread %0d walk busy %0b in cycle %0d of a walk ending in %0d", t,
                                 ckpt_events.walk_busy[t], cycle - walk_cycle[t], walk_end[t] - walk_cycle[t]));

      // Walk: commit paused and rename held through the last walk cycle
      if (walk_cycle[t] >= 0 && cycle > walk_cycle[t] && cycle <= walk_end[t]) begin
        if (walk.pause[t] !== 1'b1)
          fail("walk", $sformatf("thread %0d commit not paused in cycle %0d of its walk", t, cycle - walk_cycle[t]));
        if (hold[t] !== 1'b1)
          fail("walk", $sformatf("thread %0d rename not held in cycle %0d of its walk", t, cycle - walk_cycle[t]));
      end
      if (walk_cycle[t] >= 0 && cycle == walk_end[t] + 1) begin
        if (hold[t] !== 1'b0)
          fail("walk", $sformatf("thread %0d rename still held in the cycle after its last walk cycle", t));
        walk_cycle[t] = -100;
      end
      if (walk_cycle[t] < 0 && walk.pause[t] === 1'b1 && cycle > 4)
        fail("walk", $sformatf("thread %0d commit paused with no walk", t));

      // No hold in cycle 1 of a repair, whose partial flush squashes R1 to R3, so
      // that thread select can pick the thread for R1 in cycle 2
      if (cycle == repair_cycle[t] + 1 && walk_cycle[t] < 0 && hold[t] !== 1'b0)
        fail("repair", $sformatf("thread %0d rename held in cycle 1 of its repair", t));
      if (cycle == repair_cycle[t] + 2 && hold[t] !== 1'b0)
        fail("repair", $sformatf("thread %0d rename still held in cycle 2 of its repair", t));
      if (cycle > repair_cycle[t] + 2 && cycle > 4 && walk_cycle[t] < 0 && hold[t] !== 1'b0)
        fail("repair", $sformatf("thread %0d rename held %0d cycles after its repair", t, cycle - repair_cycle[t]));
      if (model.check_partition(t) != 0)
        fail("model", $sformatf(
             "thread %0d free, mapped and awaiting release do not cover_count the share", t));
    end
  endtask

  // Decode group of one conditional branch
  task automatic push_branch_group(int t, bit front);
    stream_lane_t s;
    s.lane = '0;
    s.lane.valid = 1'b1;
    s.lane.uop = random_uop(FuBr, pc_t'($urandom));
    s.lane.block_start = 1'b1;
    s.lane.block_end = 1'b1;
    s.trace = 1'b0;
    s.line_seq = -1;
    s.line_cover = 0;
    s.covered = 1'b1;
    s.group_end = 1'b1;
    s.first_uses = 0;
    if (front) stream[t].push_front(s);
    else stream[t].push_back(s);
  endtask

  // One cycle of directed traffic: a bundle of n lanes, a resolution
  task automatic directed_cycle(int t, int n, int resolve_index);
    int reads;
    @(negedge clk);
    cycle++;
    idle_inputs();
    rst_n = 1'b1;
    drive_arch_map();
    if (n > 0) present_bundle(t, n, reads);
    if (ckpt_trace && n > 0) $display("ckpt %0d: thread %0d directed bundle of %0d", cycle, t, n);
    if (resolve_index >= 0) resolve_now(t, resolve_index, 1'b0);
    #1;
    check_outputs();
  endtask

  // ===========================================================================
  // Cycle engine
  // ===========================================================================

  // Every cycle, and every line or branch group added by the directed cases,
  // is run by the one process below. Verilator copies a task into each of its
  // call sites, and the cycle tasks cannot be kept out of line because they
  // use the testbench's variables, so the sequence only requests steps and
  // never calls these tasks itself.
  typedef enum {
    StepRandom,
    StepQuiet,
    StepDirected,
    StepLine,
    StepBranchFront,
    StepBranchBack
  } step_kind_e;

  step_kind_e step_kind = StepRandom;
  int         step_thread = 0;
  int         step_lanes = 0;
  int         step_resolve = -1;
  bit         step_due = 1'b0;

  task automatic step(step_kind_e kind, int t = 0, int n = 0, int resolve_index = -1);
    step_kind = kind;
    step_thread = t;
    step_lanes = n;
    step_resolve = resolve_index;
    step_due = 1'b1;
    wait (!step_due);
  endtask

  initial begin
    forever begin
      bit save_bundles;
      bit save_resolve;
      bit save_commit;
      wait (step_due);

      // Quiet cycle: no bundles, resolutions or commits
      save_bundles = run_bundles;
      save_resolve = run_resolve;
      save_commit  = run_commit;
      if (step_kind == StepQuiet) begin
        run_bundles = 1'b0;
        run_resolve = 1'b0;
        run_commit  = 1'b0;
      end

      case (step_kind)
        StepDirected:    directed_cycle(step_thread, step_lanes, step_resolve);
        StepLine:        make_line(step_thread);
        StepBranchFront: push_branch_group(step_thread, 1'b1);
        StepBranchBack:  push_branch_group(step_thread, 1'b0);
        default:         do_cycle();
      endcase

      run_bundles = save_bundles;
      run_resolve = save_resolve;
      run_commit  = save_commit;
      step_due    = 1'b0;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic run(int cycles);
    repeat (cycles) step(StepRandom);
  endtask

  task automatic drain();
    bit save_bundles = run_bundles;
    int save_res = resolve_percent;
    int save_commit = commit_percent;
    int save_flush = flush_per_mille;
    int spent = 0;
    finishing = 1'b1;
    while ((stream[0].size() > 0 && stream[0][0].trace && !stream[0][0].lane.trace_start) ||
           (stream[1].size() > 0 && stream[1][0].trace && !stream[1][0].lane.trace_start)) begin
      step(StepRandom);
      if (++spent == 500) break;
    end
    finishing = 1'b0;
    spent = 0;
    run_bundles = 1'b0;
    run_resolve = 1'b1;
    run_commit = 1'b1;
    resolve_percent = 100;
    commit_percent = 100;
    flush_per_mille = 0;
    while ((model.window[0].size() > 0 || model.window[1].size() > 0 || expected.size() > 0) &&
           spent < 2000) begin
      step(StepRandom);
      spent++;
    end
    if (spent == 2000) fail("drain", "the threads did not drain within 2000 cycles");
    for (int t = 0; t < NumThreads; t++) begin
      if (model.live_ckpts(t) != 0)
        fail("model", $sformatf("thread %0d holds checkpoints after draining", t));
      if (model.free_count(
              t, ClassInt
          ) != IntPregsPerThr - 31 || model.free_count(
              t, ClassFp
          ) != FpPregsPerThr - 32)
        fail("model", $sformatf("thread %0d free lists short after draining", t));
    end
    run_bundles = save_bundles;
    resolve_percent = save_res;
    commit_percent = save_commit;
    flush_per_mille = save_flush;
  endtask

  // Checkpoints taken and freed on each path, then a trace whose first exit
  // resolves before its second exit is renamed
  task automatic directed_checkpoints(int t);
    stream[t].delete();
    for (int k = 0; k < 20; k++) begin
      step(StepBranchBack, t);
      step(StepDirected, t, 1, -1);
    end
    drain();
    probe_checkpoints(t);
    drain();

    for (int k = 0; k < 20; k++) begin
      forced_count = 4;
      forced_branches = '{1};
      step(StepLine, t);
      step(StepDirected, t, 4, -1);
    end
    forced_count = 0;
    drain();
    probe_checkpoints(t);
    drain();

    forced_count = 16;
    forced_branches = '{1, 8};
    step(StepLine, t);
    forced_count = 4;
    forced_branches = '{1};
    step(StepLine, t);
    forced_count = 0;
    step(StepDirected, t, 6, -1);
    repeat (latency + 2) step(StepDirected, t, 0, -1);
    step(StepDirected, t, 0, 1);
    repeat (3) step(StepDirected, t, 0, -1);
    step(StepDirected, t, 6, -1);
    step(StepDirected, t, 4, -1);
    step(StepDirected, t, 4, -1);
    repeat (latency + 2) step(StepDirected, t, 0, -1);
    drain();
    probe_checkpoints(t);
    drain();

    // A branch-free line and the start of a covered line share a bundle, the
    // covered line's first exit in that bundle or in the next one
    for (int exit_slot = 1; exit_slot <= 2; exit_slot++) begin
      forced_count = 4;
      forced_branches.delete();
      step(StepLine, t);
      forced_count = 8;
      forced_branches = '{exit_slot};
      step(StepLine, t);
      forced_count = 0;
      step(StepDirected, t, 6, -1);
      step(StepDirected, t, 6, -1);
      repeat (latency + 2) step(StepDirected, t, 0, -1);
      drain();
    end

    // With fifteen held, a branch-free line takes the last checkpoint and frees
    // it one cycle after it has passed R1, so the covered line right behind it
    // finds none when it shares the bundle or follows in the next cycle
    for (int variant = 0; variant < 2; variant++) begin
      for (int k = 0; k < CkptsPerThread - 1; k++) begin
        step(StepBranchBack, t);
        step(StepDirected, t, 1, -1);
      end
      forced_branches.delete();
      forced_count = 3;
      if (variant == 1) step(StepLine, t);
      step(StepLine, t);
      forced_count = 4;
      forced_branches = '{0};
      step(StepLine, t);
      forced_count = 0;
      repeat (latency + 2) step(StepDirected, t, 0, -1);
      step(StepDirected, t, variant == 1 ? 6 : 3, -1);
      step(StepDirected, t, 4, -1);
      repeat (latency + 2) step(StepDirected, t, 0, -1);
      drain();
    end

    // A trace that finds every checkpoint taken at its start goes on without
    // one, even when one frees before its branch reaches R1
    for (int k = 0; k < CkptsPerThread; k++) begin
      step(StepBranchBack, t);
      step(StepDirected, t, 1, -1);
    end
    forced_count = 16;
    forced_branches = '{8};
    step(StepLine, t);
    forced_count = 0;
    repeat (latency + 2) step(StepDirected, t, 0, -1);
    step(StepDirected, t, 6, -1);
    step(StepDirected, t, 0, 0);
    repeat (3) step(StepDirected, t, 0, -1);
    step(StepDirected, t, 6, -1);
    step(StepDirected, t, 4, -1);
    repeat (latency + 2) step(StepDirected, t, 0, -1);
    drain();
  endtask

  // Sixteen checkpoints are free once a thread drains
  task automatic probe_checkpoints(int t);
    int seen_before = ckpts_seen;
    run_resolve = 1'b0;
    for (int k = 0; k <= CkptsPerThread; k++) step(StepBranchFront, t);
    for (int k = 0; k <= CkptsPerThread; k++) step(StepDirected, t, 1, -1);
    repeat (latency + 1) step(StepQuiet);
    if (ckpts_seen - seen_before != CkptsPerThread)
      fail("ckpt", $sformatf(
           "thread %0d gave %0d checkpoints to 17 branches after draining, expected 16",
           t,
           ckpts_seen - seen_before
           ));

    // A resolution frees its checkpoint in the next cycle, so a capture then
    // finds none and a capture one cycle later takes it
    step(StepDirected, t, 0, 0);
    step(StepBranchFront, t);
    step(StepBranchFront, t);
    step(StepDirected, t, 1, -1);
    step(StepDirected, t, 1, -1);
    repeat (latency + 1) step(StepDirected, t, 0, -1);
    run_resolve = 1'b1;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed = 1;
    int start_out;
    int start_uops;
    int start_cycle;
    int full_cycles;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("trace_percent=%d", trace_percent));
    ckpt_trace = $test$plusargs("ckpt_trace");
    model = new();
    idle_inputs();
    drive_arch_map();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // Access in the first cycle after the power-on reset
    $display("phase reset-first-cycle");
    bundle_percent = 100;
    run(1);
    bundle_percent = 80;
    run(200);

    // Checkpoint allocation and release, directed
    $display("phase checkpoints-directed");
    drain();
    for (int t = 0; t < NumThreads; t++) directed_checkpoints(t);

    // Mixed traffic, both threads, with flushes and a reset in mid-traffic
    $display("phase mixed");
    reset_at = cycle + 1500;
    reset_length = 1 + $urandom % 4;
    run(4000);
    drain();

    // Branchy traffic without resolutions exhausts the checkpoints
    $display("phase checkpoints");
    branch_percent = 35;
    run_resolve = 1'b0;
    flush_per_mille = 0;
    run(400);
    run_resolve = 1'b1;
    run(400);
    drain();
    for (int t = 0; t < NumThreads; t++) probe_checkpoints(t);
    drain();
    branch_percent  = 12;
    flush_per_mille = 3;

    // Free-list pressure: slow commit, released tags must come back
    $display("phase pressure");
    commit_percent = 15;
    commit_delay   = 60;
    run(3000);
    commit_percent = 60;
    commit_delay   = 20;
    drain();

    // One thread, a six-uop trace bundle every cycle
    $display("phase throughput");
    only_thread = 0;
    full_bundles = 1'b1;
    small_pool = 1'b1;
    trace_percent = 100;
    bundle_percent = 100;
    branch_percent = 8;
    flush_per_mille = 0;
    commit_percent = 100;
    commit_delay = 4;
    resolve_percent = 100;
    run(50);
    start_out   = bundles_out;
    start_uops  = uops_out;
    start_cycle = cycle;
    full_cycles = 1000;
    run(full_cycles);
    $display("throughput: %0d bundles, %0d uops left R3 in %0d cycles, %0.2f uops a cycle",
             bundles_out - start_out, uops_out - start_uops, full_cycles,
             real'(uops_out - start_uops) / real'(full_cycles));
    if (uops_out - start_uops < BundleWidth * (full_cycles - latency - 1))
      fail("rate", $sformatf(
           "%0d uops in %0d cycles, below six a cycle", uops_out - start_uops, full_cycles));

    // Reset while the pipe is full, then a bundle in the first cycle after
    reset_at = cycle + 3;
    reset_length = 2;
    run(200);
    only_thread = -1;
    full_bundles = 1'b0;
    small_pool = 1'b0;
    trace_percent = 70;
    bundle_percent = 80;
    branch_percent = 12;
    commit_percent = 60;
    commit_delay = 20;
    resolve_percent = 40;
    drain();

    // Mispredicts repaired from their checkpoints, with flushes and a reset
    $display("phase repair");
    mispredict_percent = 25;
    branch_percent = 20;
    reset_at = cycle + 1700;
    reset_length = 2;
    run(3000);
    drain();
    branch_percent = 12;

    // Branchy traffic runs out of checkpoints; the branches without one are
    // walked when they mispredict
    $display("phase walk");
    branch_percent = 35;
    flush_per_mille = 0;
    for (int round = 0; round < 8; round++) begin
      run_resolve = 1'b0;
      run(150);
      run_resolve = 1'b1;
      mispredict_percent = 30;
      walk_percent = 100;
      run(200);
      mispredict_percent = 0;
      walk_percent = 0;
    end
    mispredict_percent = 0;
    branch_percent = 12;
    flush_per_mille = 3;
    drain();

    // Final mixed run
    $display("phase mixed-final");
    flush_per_mille = 3;
    mispredict_percent = 8;
    run(3000);
    mispredict_percent = 0;
    drain();
    @(negedge clk);
    cycle++;
    for (int t = 0; t < NumThreads; t++) begin
      if (avail.int_free[t] != 8'(IntPregsPerThr - 31) || avail.fp_free[t] != 8'(FpPregsPerThr - 32))
        fail("avail", $sformatf(
             "thread %0d free counts %0d/%0d after draining", t, avail.int_free[t], avail.fp_free[t]
             ));
    end

    $display(
        "bundles %0d in, %0d out; uops %0d; spans %0d with %0d live-out reads; checkpoints %0d, denied %0d",
        bundles_in, bundles_out, uops_out, spans, span_reads, ckpts_seen, ckpt_denied);
    $display("resolutions %0d, releases %0d, flushes %0d, resets %0d, repairs %0d (%0d repair events)",
             resolutions, released, flushes, resets, repairs, repair_events);
    $display("walks %0d (%0d walk events), trace bundles squashed in R1 to R3 by a repair %0d", walks, walk_events,
             repairs_in_flight);
    if (repairs == 0) fail("repair", "no mispredict was repaired");
    if (walks == 0) fail("walk", "no mispredict was walked");
    if (walk_events != walks) fail("events", $sformatf("%0d walk events for %0d walks", walk_events, walks));
    foreach (error_kind[k]) $display("errors [%s]: %0d", k, error_kind[k]);
    if (errors == 0) $display("PASS tb_rename seed %0d", seed);
    else $display("FAIL tb_rename seed %0d: %0d errors", seed, errors);
    // The run ends normally so that coverage is written; the make target
    // fails it on the missing PASS line
    $finish;
  end

endmodule
