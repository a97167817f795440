// =============================================================================
// tb_rob.sv : reorder buffer against an in-order commit model
// =============================================================================

`timescale 1ns / 1ps

module tb_rob;
  import dsc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NoCycle      = -1000000;
  localparam int PcBase       = 'h2000;
  localparam int ReleaseLimit = 3;

  // Completion to commit and dispatch to head are free in the specification;
  // a result may appear one or two cycles after its cause
  localparam int LagMax       = 3;
  localparam int CompleteAfterDispatch = 4;

  string test_name;
  int    seed;
  int    max_cycles;
  int    errors;
  int    cyc;
  bit    debug;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dsc_rob_if     rob_if ();
  dsc_release_if release_if ();
  dsc_flush_if   flush_if ();
  dsc_walk_if    walk_if ();
  dsc_commit_if  commit_if ();
  dsc_resolve_if resolve_if ();
  dsc_resolve_if resolve_lane ();
  dsc_poison_if  poison_if ();
  dsc_event_if   event_if ();

  logic       [NumCompLanes-1:0] comp_valid;
  complete_t  [NumCompLanes-1:0] comp;
  logic       [NumLateLanes-1:0] late_valid;
  late_wake_t [NumLateLanes-1:0] late;
  logic       [ CommitWidth-1:0] commit_valid;
  thread_t                      commit_thread;
  commit_t   [ CommitWidth-1:0] commit;
  logic                         trap_valid;
  trap_t                        trap;
  logic      [  NumThreads-1:0] flush_valid;
  logic      [  NumThreads-1:0] flush_all;
  age_t      [  NumThreads-1:0] flush_age;
  pc_t       [  NumThreads-1:0] flush_pc;

  // The lane is filtered as at the boundary, dropping a resolution squashed
  // by the flush of its own cycle, and the reorder buffer sees it both in
  // that cycle and registered
  always_comb begin
    for (int k = 0; k < NumThreads; k++) begin
      resolve_if.early_valid[k] = rst_n && resolve_lane.valid[k] && !(flush_valid[k] && (flush_all[k]
          || !age_younger(flush_age[k], resolve_lane.res[k].age)));
    end
  end

  assign resolve_if.early_res = resolve_lane.res;

  always_ff @(posedge clk) begin
    resolve_if.valid <= resolve_if.early_valid;
    resolve_if.res   <= resolve_lane.res;
  end

  dsc_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .dispatch     (rob_if),
      .free_list    (release_if),
      .flush        (flush_if),
      .walk         (walk_if),
      .retire       (commit_if),
      .resolve      (resolve_if),
      .poison       (poison_if),
      .events       (event_if),
      .comp_valid   (comp_valid),
      .comp         (comp),
      .late_valid   (late_valid),
      .late         (late),
      .commit_valid (commit_valid),
      .commit_thread(commit_thread),
      .commit       (commit),
      .trap_valid   (trap_valid),
      .trap         (trap),
      .flush_valid  (flush_valid),
      .flush_all    (flush_all),
      .flush_age    (flush_age),
      .flush_pc     (flush_pc)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================

  class Uop;
    int         seq;
    int         thread;
    rob_write_t e;
    int         disp_cycle;
    int         comp_cycle = NoCycle;
    bit         exception;
    cause_t     cause;
    logic [63:0] tval;
    bit         resolved;
    bit         mispredict;
    pc_t        target;
    bit         fail_exception;
    bit         fail_mispredict;
  endclass

  // Live uops of each thread, oldest first
  Uop prog[NumThreads][$];
  Uop by_rob[int];
  int next_seq;

  // Rename model
  ptag_t spec_map[NumThreads][NumArchRegs];
  ptag_t arch_map[NumThreads][NumArchRegs];
  ptag_t free_int[NumThreads][$];
  ptag_t free_fp[NumThreads][$];
  age_t  next_age[NumThreads];

  // Rows: owner thread or -1, tail row and next column per thread
  int    row_owner[RobRows];
  int    row_dead_since[RobRows];
  int    row_free_q[$];
  int    tail_row[NumThreads];
  int    tail_col[NumThreads];
  int    rows_held_model[NumThreads];

  // Commit arbitration history
  int    last_commit_thread;
  int    last_both_winner;
  int    deferred_traps;
  int    same_cycle_traps;

  // Stimulus knobs
  bit    traffic;
  int    dispatch_rate;
  int    complete_rate;
  int    exception_rate;
  int    mispredict_rate;
  int    serial_rate;
  int    poison_rate;
  int    reset_rate;
  int    hold_completions;
  bit    in_reset;
  int    reset_left;
  bit    first_after_reset;
  int    resets_done;
  int    count_after_reset;

  // Dispatch requests from the directed cases
  typedef struct {
    int        thread;
    fu_e       fu;
    op_t       op;
    areg_ref_t dst;
    bit        rvc;
  } req_t;

  req_t  req_q[$];
  int    req_bundle_q[$];

  // This cycle's stimulus, kept for the model
  bit          d_valid;
  int          d_thread;
  Uop          d_uops[$];
  Uop          c_uops[$];
  bit          c_cancelled[$];
  poison_t     cur_cancel;
  poison_t     cur_clear;
  Uop          r_uops[NumThreads];

  // Completions forced by the directed cases
  Uop          force_q[$];
  Uop          force_later[$];

  // Prediction of this cycle, made before stimulus
  bit          p_flush[NumThreads];

  // Partial flush due one cycle after an accepted mispredict
  int          pf_cycle[NumThreads];
  age_t        pf_age[NumThreads];
  pc_t         pf_pc[NumThreads];
  int          count_partial;

  // Row cut by a partial flush, until it returns; its head may pass dead columns
  bit          cut_row[RobRows];
  int          cut_pass_cycle[NumThreads];
  int          count_cut_late;

  // Walk driven as dsc_ckpt would drive it, and its expected read-out
  typedef struct packed {
    bit         valid;
    map_write_t write;
  } walk_lane_t;
  bit          walk_go;
  bit          walk_running;
  int          walk_thread;
  rob_id_t     walk_last;
  int          walk_start_cycle;
  int          walk_first_cycle;
  int          walk_done_cycle;
  int          walk_pause_until;
  int          walk_branch_seq;
  walk_lane_t  walk_expect[$];
  walk_lane_t  walk_seen[$];
  logic [CkptsPerThread-1:0] walk_keep_expect;
  logic [CkptsPerThread-1:0] walk_keep_seen;
  int          walk_cycles_seen;
  int          count_walks;
  int          pause_last[NumThreads];
  int          committed_allocs[NumThreads][2];
  int          count_superseded;
  int          ckpt_valid_rate;

  // Counters
  int    count_commits;
  int    count_traps;
  int    count_flushes;
  int    count_releases;
  int    count_dropped;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR  cycle %0d  %s", cyc, text);
  endfunction

  function automatic areg_ref_t xreg(int num);
    return '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(num)}};
  endfunction

  function automatic areg_ref_t freg(int num);
    return '{valid: 1'b1, areg: '{fp: 1'b1, num: 5'(num)}};
  endfunction

  function automatic bit ends_group(Uop u);
    return is_serializing(u.e.fu) || (u.resolved && u.mispredict);
  endfunction

  function automatic bit is_done(Uop u, int c, int lag = 1);
    return u.comp_cycle != NoCycle && u.comp_cycle <= c - lag;
  endfunction

  function automatic pc_t next_pc(Uop u);
    return pc_t'(u.e.pc + (u.e.rvc ? 2 : 4));
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NumThreads; t++) begin
      int ibase = t * IntPregsPerThr;
      int fbase = t * FpPregsPerThr;
      prog[t].delete();
      free_int[t].delete();
      free_fp[t].delete();
      for (int r = 0; r < 31; r++) spec_map[t][r] = '{fp: 1'b0, idx: preg_idx_t'(ibase + r)};
      for (int r = 0; r < 32; r++) spec_map[t][31+r] = '{fp: 1'b1, idx: preg_idx_t'(fbase + r)};
      for (int i = 31; i < IntPregsPerThr; i++) free_int[t].push_back('{fp: 1'b0, idx: preg_idx_t'(ibase + i)});
      for (int i = 32; i < FpPregsPerThr; i++) free_fp[t].push_back('{fp: 1'b1, idx: preg_idx_t'(fbase + i)});
      arch_map[t] = spec_map[t];
      next_age[t] = age_t'($urandom);
      tail_row[t] = -1;
      tail_col[t] = 0;
      rows_held_model[t] = 0;
      r_uops[t] = null;
      pf_cycle[t] = NoCycle;
      pause_last[t] = NoCycle;
      cut_pass_cycle[t] = NoCycle;
      committed_allocs[t] = '{0, 0};
    end
    by_rob.delete();
    row_free_q.delete();
    for (int r = 0; r < RobRows; r++) begin
      cut_row[r] = 1'b0;
      row_owner[r] = -1;
      row_dead_since[r] = NoCycle;
      row_free_q.push_back(r);
    end
    row_free_q.shuffle();
    last_commit_thread = -1;
    last_both_winner = -1;
  endfunction

  // Free tags after a full flush: every tag of the thread not in its architectural map
  function automatic void rebuild_free(int t);
    bit used[NumTags];
    int ibase = t * IntPregsPerThr;
    int fbase = t * FpPregsPerThr;
    foreach (used[i]) used[i] = 1'b0;
    for (int r = 0; r < NumArchRegs; r++) used[tag_index(arch_map[t][r])] = 1'b1;
    free_int[t].delete();
    free_fp[t].delete();
    for (int i = 0; i < IntPregsPerThr; i++) begin
      ptag_t tag = '{fp: 1'b0, idx: preg_idx_t'(ibase + i)};
      if (!used[tag_index(tag)]) free_int[t].push_back(tag);
    end
    for (int i = 0; i < FpPregsPerThr; i++) begin
      ptag_t tag = '{fp: 1'b1, idx: preg_idx_t'(fbase + i)};
      if (!used[tag_index(tag)]) free_fp[t].push_back(tag);
    end
    spec_map[t] = arch_map[t];
  endfunction

  // ===========================================================================
  // Commit prediction
  // ===========================================================================

  typedef struct packed {
    bit valid;
    int thread;
    int count;
    bit trap;
    bit flush;
    pc_t flush_pc;
    bit invalidate;
  } group_t;

  function automatic bit thread_ready(int t, int c, int lag = 1);
    return prog[t].size() > 0 && is_done(prog[t][0], c, lag);
  endfunction

  function automatic group_t group_of(int t, int c, int lag = 1);
    group_t g;
    g = '0;
    g.valid = 1'b1;
    g.thread = t;
    for (int i = 0; i < CommitWidth && i < prog[t].size(); i++) begin
      Uop u = prog[t][i];
      if (!is_done(u, c, lag)) break;
      if (u.exception) begin
        g.trap = 1'b1;
        g.flush = 1'b1;
        g.flush_pc = '0;
        break;
      end
      g.count++;
      if (ends_group(u)) begin
        g.flush = is_serializing(u.e.fu);
        g.flush_pc = next_pc(u);
        g.invalidate = u.e.fu == FuSys && (u.e.op == OpSysFenceI || u.e.op == OpSysSfenceVma);
        break;
      end
    end
    return g;
  endfunction

  // Threads the model may flush this cycle, so stimulus keeps away from them
  function automatic void predict(int c);
    for (int t = 0; t < NumThreads; t++) begin
      group_t g = group_of(t, c);
      p_flush[t] = (thread_ready(t, c) && g.flush) || pf_cycle[t] == c;
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic void drive_idle();
    rob_if.valid = 1'b0;
    rob_if.thread = '0;
    rob_if.lane_valid = '0;
    rob_if.entry = '0;
    rob_if.new_row_valid = '0;
    rob_if.new_row = '0;
    walk_if.start = 1'b0;
    walk_if.thread = '0;
    walk_if.last = '0;
    walk_if.pause = '0;
    resolve_lane.valid = '0;
    resolve_lane.res = '0;
    poison_if.load_select = '0;
    poison_if.load_thread = '0;
    poison_if.load_age = '0;
    poison_if.bit_ready = '0;
    poison_if.bit_id = '0;
    poison_if.clear = '0;
    poison_if.cancel = '0;
    poison_if.demote = '0;
    comp_valid = '0;
    comp = '0;
    late_valid = '0;
    late = '0;
  endfunction

  // A register writer on a late or LSQ lane gets its late wakeup in the same
  // cycle, so that it counts as completed there. Once both wakeup lanes are
  // spoken for, a writer draws from the issue ports' lanes.
  function automatic int draw_lane(ref bit lane_used[NumCompLanes], Uop u);
    int writers = 0;
    int top;
    int free = 0;
    int lane;
    for (int l = NumIssuePorts; l < NumCompLanes; l++) begin
      if (lane_used[l] && comp_valid[l] && by_rob.exists(int'(comp[l].rob_id))
          && is_renamed(by_rob[int'(comp[l].rob_id)].e.dst))
        writers++;
    end
    top = (is_renamed(u.e.dst) && writers >= NumLateLanes) ? NumIssuePorts - 1 : NumCompLanes - 1;
    for (int l = 0; l <= top; l++) if (!lane_used[l]) free++;
    if (free == 0) return -1;
    do lane = $urandom_range(0, top); while (lane_used[lane]);
    lane_used[lane] = 1'b1;
    return lane;
  endfunction

  function automatic fu_e random_fu();
    int w = $urandom_range(0, 99);
    if (w < 40) return FuAlu;
    if (w < 50) return FuLoad;
    if (w < 58) return FuStore;
    if (w < 66) return FuBr;
    if (w < 70) return FuJalr;
    if (w < 73) return FuJal;
    if (w < 80) return FuFpu;
    if (w < 84) return FuMul;
    if (w < 86) return FuDiv;
    if (w < 88) return FuFdiv;
    if (w >= 100 - serial_rate) begin
      int k = $urandom_range(0, 2);
      return k == 0 ? FuCsr : k == 1 ? FuSys : FuAmo;
    end
    return FuAlu;
  endfunction

  function automatic areg_ref_t random_dst(fu_e fu);
    case (fu)
      FuBr, FuStore, FuSys: return '0;
      FuFpu, FuFdiv: return freg($urandom_range(0, 9));
      FuLoad: return ($urandom_range(0, 3) == 0) ? freg($urandom_range(0, 9)) : xreg($urandom_range(0, 9));
      FuJal, FuJalr: return xreg($urandom_range(0, 1));
      default: return xreg($urandom_range(0, 9));
    endcase
  endfunction

  function automatic int slots_available(int t);
    int n = row_free_q.size();
    if (n > 2) n = 2;
    return (tail_row[t] >= 0 ? RobCols - tail_col[t] : 0) + RobCols * n;
  endfunction

  function automatic Uop make_uop(int t, fu_e fu, op_t op, areg_ref_t dst, bit rvc, int c);
    Uop u = new();
    u.seq = next_seq++;
    u.thread = t;
    u.disp_cycle = c;
    u.e = '0;
    u.e.age = next_age[t];
    next_age[t] = next_age[t] + 1'b1;
    u.e.pc = pc_t'(PcBase + 4 * u.seq);
    u.e.rvc = rvc;
    u.e.fu = fu;
    u.e.op = op;
    u.e.dst = dst;
    u.e.trace = $urandom_range(0, 1);
    if (fu inside {FuBr, FuJalr})
      u.e.ckpt = '{valid: $urandom_range(0, 99) < ckpt_valid_rate && u.seq != walk_branch_seq,
                   id: ckpt_id_t'($urandom), exit: 2'($urandom)};
    if (is_renamed(dst)) begin
      ptag_t fresh = dst.areg.fp ? free_fp[t].pop_front() : free_int[t].pop_front();
      u.e.dst_tag = '{valid: 1'b1, tag: fresh};
      u.e.prev_tag = spec_map[t][map_index(dst.areg)];
      spec_map[t][map_index(dst.areg)] = fresh;
    end
    return u;
  endfunction

  function automatic void dispatch(int c, int t, req_t reqs[$]);
    int n = reqs.size();
    int new_rows = 0;
    if (n > BundleWidth) fail($sformatf("bench dispatches %0d uops of thread %0d in one bundle", n, t));
    d_valid = 1'b1;
    d_thread = t;
    rob_if.valid = 1'b1;
    rob_if.thread = thread_t'(t);
    for (int i = 0; i < n; i++) begin
      Uop u;
      if (tail_row[t] < 0 || tail_col[t] == RobCols) begin
        int row = row_free_q.pop_front();
        row_owner[row] = t;
        row_dead_since[row] = NoCycle;
        tail_row[t] = row;
        tail_col[t] = 0;
        rob_if.new_row_valid[new_rows] = 1'b1;
        rob_if.new_row[new_rows] = RobRowWidth'(row);
        new_rows++;
      end
      u = make_uop(t, reqs[i].fu, reqs[i].op, reqs[i].dst, reqs[i].rvc, c);
      u.e.rob_id = {RobRowWidth'(tail_row[t]), RobColWidth'(tail_col[t])};
      tail_col[t]++;
      rob_if.lane_valid[i] = 1'b1;
      rob_if.entry[i] = u.e;
      if (debug) $display("DEBUG  cycle %0d  dispatch seq %0d thread %0d rob id %h %s", c, u.seq, t, u.e.rob_id,
                          u.e.fu.name());
      d_uops.push_back(u);
    end
  endfunction

  function automatic int free_tags_ok(int t, req_t reqs[$]);
    int ints = 0;
    int fps = 0;
    foreach (reqs[i]) if (is_renamed(reqs[i].dst)) begin
      if (reqs[i].dst.areg.fp) fps++;
      else ints++;
    end
    return free_int[t].size() >= ints && free_fp[t].size() >= fps;
  endfunction

  function automatic void stimulus_dispatch(int c);
    d_valid = 1'b0;
    d_uops.delete();

    // Directed requests first
    if (req_bundle_q.size() > 0) begin
      int    n = req_bundle_q[0];
      int    t = req_q[0].thread;
      req_t  reqs[$];
      for (int i = 0; i < n; i++) reqs.push_back(req_q[i]);
      if (!p_flush[t] && slots_available(t) >= n && free_tags_ok(t, reqs)) begin
        for (int i = 0; i < n; i++) void'(req_q.pop_front());
        void'(req_bundle_q.pop_front());
        dispatch(c, t, reqs);
      end
      return;
    end
    if (!traffic || $urandom_range(0, 99) >= dispatch_rate) return;
    begin
      int   t = $urandom_range(0, NumThreads - 1);
      int   n = $urandom_range(1, BundleWidth);
      req_t reqs[$];
      if (p_flush[t] || slots_available(t) < n) return;
      for (int i = 0; i < n; i++) begin
        req_t q;
        q.thread = t;
        q.fu = random_fu();
        q.op = (q.fu == FuSys) ? op_t'($urandom_range(0, 7)) : op_t'($urandom);
        q.dst = random_dst(q.fu);
        q.rvc = $urandom_range(0, 3) == 0;
        reqs.push_back(q);
      end
      if (free_tags_ok(t, reqs)) dispatch(c, t, reqs);
    end
  endfunction

  function automatic void stimulus_complete(int c);
    bit lane_used[NumCompLanes];
    int budget;
    Uop cands[$];
    c_uops.delete();
    c_cancelled.delete();
    foreach (lane_used[i]) lane_used[i] = 1'b0;
    cur_cancel = '0;
    cur_clear = '0;
    for (int t = 0; t < NumThreads; t++) r_uops[t] = null;

    // Completions forced by a directed case, as many as there are lanes and
    // one resolution per thread; the rest wait for the next cycle
    while (force_q.size() > 0 && c_uops.size() < NumCompLanes) begin
      Uop        u = force_q.pop_front();
      int        lane;
      complete_t cp;
      if (!by_rob.exists(int'(u.e.rob_id)) || by_rob[int'(u.e.rob_id)] != u || u.comp_cycle != NoCycle) continue;
      if (u.e.fu inside {FuBr, FuJalr} && !u.resolved && r_uops[u.thread] != null) begin
        force_later.push_back(u);
        continue;
      end
      if (u.e.fu inside {FuBr, FuJalr} && !u.resolved) begin
        resolve_t rs = '0;
        rs.rob_id = u.e.rob_id;
        rs.age = u.e.age;
        rs.ckpt = u.e.ckpt;
        rs.mispredict = u.fail_mispredict;
        rs.target = pc_t'($urandom) & ~pc_t'(1);
        resolve_lane.valid[u.thread] = 1'b1;
        resolve_lane.res[u.thread] = rs;
        r_uops[u.thread] = u;
        if (debug) $display("DEBUG  cycle %0d  resolve seq %0d age %0d mispredict %0d target %h", c, u.seq, u.e.age,
                            rs.mispredict, rs.target);
      end
      lane = draw_lane(lane_used, u);
      if (lane < 0) begin
        force_later.push_back(u);
        continue;
      end
      cp = '0;
      cp.thread = thread_t'(u.thread);
      cp.rob_id = u.e.rob_id;
      cp.exception = u.fail_exception;
      cp.cause = cause_t'($urandom);
      cp.tval = {$urandom, $urandom};
      comp_valid[lane] = 1'b1;
      comp[lane] = cp;
      c_uops.push_back(u);
      c_cancelled.push_back(1'b0);
      if (debug) $display("DEBUG  cycle %0d  complete seq %0d rob id %h lane %0d exception %0d", c, u.seq, u.e.rob_id,
                          lane, cp.exception);
    end
    while (force_later.size() > 0) force_q.push_front(force_later.pop_back());
    if (hold_completions > 0 || complete_rate == 0) return;
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < prog[t].size(); i++)
        if (prog[t][i].comp_cycle == NoCycle && prog[t][i].disp_cycle <= c - CompleteAfterDispatch) begin
          bit listed = 1'b0;
          foreach (c_uops[j]) if (c_uops[j] == prog[t][i]) listed = 1'b1;
          if (!listed) cands.push_back(prog[t][i]);
        end
    cands.shuffle();
    budget = $urandom_range(0, complete_rate);
    foreach (cands[i]) begin
      Uop      u = cands[i];
      int      lane;
      complete_t cp;
      if (budget == 0) break;
      if (p_flush[u.thread] && $urandom_range(0, 3) != 0) continue;

      // A branch resolves no later than its completion
      if (u.e.fu inside {FuBr, FuJalr} && !u.resolved) begin
        resolve_t rs;
        if (r_uops[u.thread] != null) continue;
        rs = '0;
        rs.rob_id = u.e.rob_id;
        rs.age = u.e.age;
        rs.ckpt = u.e.ckpt;
        rs.mispredict = u.fail_mispredict || ($urandom_range(0, 99) < mispredict_rate);
        rs.taken = $urandom_range(0, 1);
        rs.target = pc_t'($urandom) & ~pc_t'(1);
        resolve_lane.valid[u.thread] = 1'b1;
        resolve_lane.res[u.thread] = rs;
        r_uops[u.thread] = u;
        if ($urandom_range(0, 1) == 0) continue;
      end
      lane = draw_lane(lane_used, u);
      if (lane < 0) continue;
      cp = '0;
      cp.thread = thread_t'(u.thread);
      cp.rob_id = u.e.rob_id;
      cp.exception = u.fail_exception || ($urandom_range(0, 999) < exception_rate);
      cp.cause = cause_t'($urandom);
      cp.tval = {$urandom, $urandom};
      if (poison_rate > 0 && $urandom_range(0, 99) < poison_rate) begin
        int b = $urandom_range(0, PoisonWidth - 1);
        cp.poison[b] = 1'b1;
        if ($urandom_range(0, 1) == 0) cur_cancel[b] = 1'b1;
        else cur_clear[b] = 1'b1;
      end
      comp_valid[lane] = 1'b1;
      comp[lane] = cp;
      c_uops.push_back(u);
      c_cancelled.push_back((cp.poison & cur_cancel) != '0);
      budget--;
    end

    // A cancel and a clear never share a bit
    cur_clear &= ~cur_cancel;
    poison_if.cancel = cur_cancel;
    poison_if.clear = cur_clear;
    for (int i = 0; i < c_uops.size(); i++) begin
      for (int l = 0; l < NumCompLanes; l++)
        if (comp_valid[l] && comp[l].rob_id == c_uops[i].e.rob_id && comp[l].thread == thread_t'(c_uops[i].thread))
          c_cancelled[i] = (comp[l].poison & cur_cancel) != '0;
    end
  endfunction

  // Wakeups of the writers on late and LSQ lanes, none for a dropped one
  function automatic void stimulus_wake();
    int k = 0;
    for (int i = 0; i < c_uops.size(); i++) begin
      Uop u = c_uops[i];
      for (int l = NumIssuePorts; l < NumCompLanes; l++) begin
        if (comp_valid[l] && comp[l].rob_id == u.e.rob_id && is_renamed(u.e.dst) && !c_cancelled[i]
            && k < NumLateLanes) begin
          late_valid[k] = 1'b1;
          late[k] = '{thread: thread_t'(u.thread), tag: u.e.dst_tag.tag, age: u.e.age};
          k++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Checks, at the falling edge
  // ===========================================================================

  function automatic void check_reset_outputs();
    if (commit_valid != '0) fail("commit while rst_n is low");
    if (trap_valid) fail("trap while rst_n is low");
    if (flush_valid != '1 || flush_all != '1) fail($sformatf("flush %b/%b while rst_n is low", flush_valid, flush_all));
    if (flush_if.valid != '1 || flush_if.all != '1) fail("flush interface not full while rst_n is low");
    if (release_if.valid && (release_if.int_valid != '0 || release_if.fp_valid != '0))
      fail("tag release while rst_n is low");
  endfunction

  // Model views for the head, occupancy and map checks, now and one cycle back
  typedef struct packed {
    bit   head_valid;
    age_t head_age;
    int   live;
    int   rows;
  } view_t;

  view_t view_now[NumThreads];
  view_t view_lag[NumThreads];
  int    live_mid[NumThreads];
  view_t view_old[NumThreads];
  map_t  map_now[NumThreads];
  map_t  map_old[NumThreads];

  // The model's state, counting only uops dispatched by cycle last_disp
  function automatic view_t view_of(int t, int last_disp);
    view_t v;
    v = '0;
    for (int i = 0; i < prog[t].size(); i++) if (prog[t][i].disp_cycle <= last_disp) begin
      if (!v.head_valid) v.head_age = prog[t][i].e.age;
      v.head_valid = 1'b1;
      v.live++;
    end
    v.rows = rows_held_model[t];
    return v;
  endfunction

  function automatic void take_views(int c);
    for (int t = 0; t < NumThreads; t++) begin
      view_old[t] = view_now[t];
      map_old[t] = map_now[t];
      view_now[t] = view_of(t, c);
      view_lag[t] = view_of(t, c - 1);
      for (int r = 0; r < NumArchRegs; r++) map_now[t][r] = arch_map[t][r];
    end
  endfunction

  function automatic void reset_views();
    for (int t = 0; t < NumThreads; t++) begin
      view_now[t] = '0;
      view_old[t] = '0;
      view_lag[t] = '0;
      for (int r = 0; r < NumArchRegs; r++) map_now[t][r] = arch_map[t][r];
      map_old[t] = map_now[t];
    end
  endfunction

  function automatic int min3(int a, int b, int c);
    int m = a < b ? a : b;
    return m < c ? m : c;
  endfunction

  function automatic int max3(int a, int b, int c);
    int m = a > b ? a : b;
    return m > c ? m : c;
  endfunction

  function automatic void check_static(int c);
    for (int t = 0; t < NumThreads; t++) begin
      bit [4:0] head_ok;
      bit [4:0] oldest_ok;
      bit uops_ok = 1'b0;
      bit rows_ok = 1'b0;
      view_t v[5];
      map_t  cur_map;
      v[0] = view_now[t];
      v[1] = view_old[t];
      v[2] = view_of(t, c);
      v[3] = view_lag[t];
      v[4] = view_of(t, c - 1);
      for (int r = 0; r < NumArchRegs; r++) cur_map[r] = arch_map[t][r];
      // Occupancy may pass through the state between a commit and its flush
      uops_ok = int'(rob_if.uops_held[t]) >= min3(min3(v[0].live, live_mid[t], v[2].live), v[3].live, v[4].live) &&
                int'(rob_if.uops_held[t]) <= max3(v[0].live, v[1].live, v[2].live);

      // Rows may leave the count before their release reaches dispatch
      rows_ok = int'(rob_if.rows_held[t]) <= max3(v[0].rows, v[1].rows, v[2].rows);
      // The head passes a cut row's dead columns in one cycle, and shows no
      // uop in that cycle
      if (c - cut_pass_cycle[t] <= 2) begin
        v[1] = view_of(t, c - 2);
        v[3] = '0;
      end
      for (int k = 0; k < 5; k++) begin
        head_ok[k] = rob_if.head_valid[t] == v[k].head_valid && (!v[k].head_valid || rob_if.head_age[t] == v[k].head_age);
        oldest_ok[k] = flush_if.oldest_valid[t] == v[k].head_valid &&
                       (!v[k].head_valid || flush_if.oldest_age[t] == v[k].head_age);
      end
      if (head_ok == '0)
        fail($sformatf("thread %0d head %0d/%0d, model %0d/%0d", t, rob_if.head_valid[t], rob_if.head_age[t],
                       v[0].head_valid, v[0].head_age));
      if (oldest_ok == '0)
        fail($sformatf("thread %0d oldest %0d/%0d, model %0d/%0d", t, flush_if.oldest_valid[t],
                       flush_if.oldest_age[t], v[0].head_valid, v[0].head_age));
      if (!uops_ok)
        fail($sformatf("thread %0d uops held %0d, model %0d", t, rob_if.uops_held[t], v[0].live));
      if (!rows_ok)
        fail($sformatf("thread %0d rows held %0d, model %0d", t, rob_if.rows_held[t], v[0].rows));
      if (flush_if.arch_map[t] != map_now[t] && flush_if.arch_map[t] != map_old[t] && flush_if.arch_map[t] != cur_map)
        for (int r = 0; r < NumArchRegs; r++)
          if (flush_if.arch_map[t][r] != map_now[t][r]) begin
            fail($sformatf("thread %0d architectural map entry %0d is %0d, model %0d", t, r,
                           tag_index(flush_if.arch_map[t][r]), tag_index(map_now[t][r])));
            break;
          end
    end
  endfunction

  // Full flush of the committing thread, else a partial flush due this cycle
  function automatic void check_flush(int c, int t, group_t g);
    for (int k = 0; k < NumThreads; k++) begin
      bit   full = (k == t) && g.flush;
      bit   partial = !full && pf_cycle[k] == c;
      bit   want = full || partial;
      age_t age = full ? age_t'(0) : pf_age[k];
      pc_t  pc = full ? g.flush_pc : pf_pc[k];
      if (flush_valid[k] != want || (want && flush_all[k] != full))
        fail($sformatf("thread %0d flush %0d all %0d, model %0d all %0d", k, flush_valid[k], flush_all[k], want, full));
      else if (want && (flush_age[k] != age || flush_pc[k] != pc))
        fail($sformatf("thread %0d flush age %0d pc %h, model %0d %h", k, flush_age[k], flush_pc[k], age, pc));
      if (flush_if.valid[k] != flush_valid[k] ||
          (want && (flush_if.all[k] != full || flush_if.age[k] != age)))
        fail($sformatf("thread %0d flush interface differs from the port", k));
    end
    if (flush_if.invalidate != (t >= 0 && g.flush && g.invalidate))
      fail($sformatf("invalidate %0d, model %0d", flush_if.invalidate, t >= 0 && g.flush && g.invalidate));
  endfunction

  // Compare the commit, trap, flush and release outputs with the model
  function automatic void check_commit(int c, output group_t g);
    bit     may[NumThreads];
    bit     must[NumThreads];
    group_t upper;
    group_t lower;
    int     t;
    int     chosen;
    ptag_t  exp_int[$];
    ptag_t  exp_fp[$];
    ptag_t  got_int[$];
    ptag_t  got_fp[$];
    ptag_t  bypass[NumArchRegs];
    int     int_commits = 0;
    int     fp_commits = 0;
    g = '0;
    for (int k = 0; k < NumThreads; k++) begin
      bit passing = c - cut_pass_cycle[k] <= 1;
      for (int r = 0; r < RobRows; r++) if (rob_if.row_release[r] && cut_row[r] && row_owner[r] == k) passing = 1'b1;
      may[k] = thread_ready(k, c, 1) && pause_last[k] != c - 1;
      must[k] = thread_ready(k, c, LagMax) && pause_last[k] < c - LagMax && !passing;
    end
    chosen = (commit_valid != '0) ? int'(commit_thread) : trap_valid ? int'(trap.thread) : -1;
    if (debug && (chosen >= 0 || flush_valid != '0))
      $display("DEBUG  cycle %0d  commit %b thread %0d trap %0d flush %b all %b age %0d/%0d pc %h/%h", c, commit_valid,
               commit_thread, trap_valid, flush_valid, flush_all, flush_age[0], flush_age[1], flush_pc[0], flush_pc[1]);

    // Nothing committed
    if (chosen < 0) begin
      if (must[0] || must[1]) fail($sformatf("no commit while thread %0d has been ready for %0d cycles",
                                             must[0] ? 0 : 1, LagMax));
      check_flush(c, -1, g);
      if (flush_if.invalidate) fail("invalidate without a commit");
      if (release_if.valid && (release_if.int_valid != '0 || release_if.fp_valid != '0))
        fail("tags released with no commit");
      if (event_if.commits[0] != '0 || event_if.commits[1] != '0) fail("commit events without a commit");
      return;
    end

    // Thread choice
    t = chosen;
    if (pause_last[t] == c - 1 && commit_valid != '0) fail($sformatf("thread %0d commits while its walk pauses it", t));
    if (!may[t]) begin
      if (pause_last[t] != c - 1) fail($sformatf("thread %0d commits but its oldest uop has not completed", t));
      return;
    end
    if (must[0] && must[1]) begin
      if (t == last_commit_thread && t == last_both_winner)
        fail($sformatf("thread %0d chosen again over a ready thread %0d", t, 1 - t));
      last_both_winner = t;
    end
    upper = group_of(t, c, 1);
    lower = group_of(t, c, LagMax);
    g = '0;
    g.valid = 1'b1;
    g.thread = t;
    for (int i = 0; i < CommitWidth; i++) if (commit_valid[i]) g.count = i + 1;
    if (commit_valid != (CommitWidth'(1) << g.count) - 1) fail($sformatf("commit lanes %b not contiguous", commit_valid));
    if (g.count > upper.count || g.count < lower.count)
      fail($sformatf("thread %0d commits %0d uops, model %0d to %0d (head seq %0d %s)", t, g.count, lower.count,
                     upper.count, prog[t][0].seq, prog[t][0].e.fu.name()));
    if (g.count > upper.count) g.count = upper.count;

    // Trap: only at the uop after the group, and deferral is legal
    if (trap_valid) begin
      if (!(upper.trap && g.count == upper.count)) fail($sformatf("trap on thread %0d without an excepting uop after %0d commits", t, g.count));
      else g.trap = 1'b1;
    end else if (upper.trap && g.count == upper.count) begin
      if (g.count == 0) fail("thread chosen with an excepting head and no trap");
      else deferred_traps++;
    end
    if (g.trap) same_cycle_traps++;
    if (g.trap) begin
      g.flush = 1'b1;
      g.flush_pc = '0;
    end else if (g.count > 0 && is_serializing(prog[t][g.count-1].e.fu)) begin
      Uop u = prog[t][g.count-1];
      g.flush = 1'b1;
      g.flush_pc = next_pc(u);
      g.invalidate = u.e.fu == FuSys && (u.e.op == OpSysFenceI || u.e.op == OpSysSfenceVma);
    end

    // Commit lanes
    bypass = arch_map[t];
    for (int i = 0; i < g.count; i++) begin
      Uop      u = prog[t][i];
      commit_t exp;
      bit      renamed = is_renamed(u.e.dst);
      exp = '0;
      exp.rob_id = u.e.rob_id;
      exp.pc = u.e.pc;
      exp.store = u.e.fu inside {FuStore, FuAmo};
      exp.load = u.e.fu == FuLoad;
      if (commit_valid[i]) begin
        if (commit[i].rob_id != exp.rob_id || commit[i].pc != exp.pc || commit[i].store != exp.store ||
            commit[i].load != exp.load)
          fail($sformatf("lane %0d rob id/pc %h/%h, model seq %0d %h/%h", i, commit[i].rob_id, commit[i].pc, u.seq,
                         exp.rob_id, exp.pc));
        if (commit[i].dst.valid != renamed || (renamed && (commit[i].dst.areg != u.e.dst.areg ||
                                                           commit[i].tag != u.e.dst_tag.tag)))
          fail($sformatf("lane %0d destination %0d/%0d tag %0d, model %0d/%0d tag %0d", i, commit[i].dst.valid,
                         commit[i].dst.areg, tag_index(commit[i].tag), renamed, u.e.dst.areg,
                         tag_index(u.e.dst_tag.tag)));
        if (commit_if.lane[i] != commit[i]) fail($sformatf("commit interface lane %0d differs from the port", i));
      end
      if (renamed) begin
        ptag_t prev = bypass[map_index(u.e.dst.areg)];
        if (prev.fp) begin
          exp_fp.push_back(prev);
          fp_commits++;
        end else begin
          exp_int.push_back(prev);
          int_commits++;
        end
        bypass[map_index(u.e.dst.areg)] = u.e.dst_tag.tag;
      end
    end
    if (commit_if.valid != commit_valid || (commit_valid != '0 && commit_if.thread != commit_thread))
      fail("commit interface differs from the port");
    if (event_if.commits[t] != 3'(g.count) || event_if.commits[1-t] != '0)
      fail($sformatf("commit events %0d/%0d, model %0d on thread %0d", event_if.commits[0], event_if.commits[1],
                     g.count, t));

    // Trap
    if (g.trap) begin
      Uop u = prog[t][g.count];
      if (trap.thread != thread_t'(t) || trap.pc != u.e.pc || trap.cause != u.cause || trap.tval != u.tval)
        fail($sformatf("trap report %0d/%h/%0d/%h, model %0d/%h/%0d/%h", trap.thread, trap.pc, trap.cause, trap.tval,
                       t, u.e.pc, u.cause, u.tval));
      if (commit_if.trap_valid != 1'b1 || commit_if.trap != trap) fail("trap on the commit interface differs");
    end

    check_flush(c, t, g);

    // Releases in commit order, per class
    for (int i = 0; i < CommitWidth; i++) begin
      if (release_if.valid && release_if.int_valid[i]) got_int.push_back(release_if.int_tag[i]);
      if (release_if.valid && release_if.fp_valid[i]) got_fp.push_back(release_if.fp_tag[i]);
    end
    if ((exp_int.size() + exp_fp.size() + int_commits + fp_commits) > 0) begin
      if (!release_if.valid || release_if.thread != thread_t'(t)) fail("release interface not valid for a commit");
      if (got_int != exp_int || got_fp != exp_fp) begin
        string text = "";
        foreach (exp_int[i]) text = {text, $sformatf(" %0d", tag_index(exp_int[i]))};
        text = {text, " |"};
        foreach (got_int[i]) text = {text, $sformatf(" %0d", tag_index(got_int[i]))};
        text = {text, " || fp"};
        foreach (exp_fp[i]) text = {text, $sformatf(" %0d", tag_index(exp_fp[i]))};
        text = {text, " |"};
        foreach (got_fp[i]) text = {text, $sformatf(" %0d", tag_index(got_fp[i]))};
        fail($sformatf("released tags differ, model | seen:%s", text));
      end
      committed_allocs[t][0] += int_commits;
      committed_allocs[t][1] += fp_commits;
      if (int'(release_if.int_commits) != int_commits || int'(release_if.fp_commits) != fp_commits)
        fail($sformatf("committed allocations %0d/%0d, model %0d/%0d", release_if.int_commits, release_if.fp_commits,
                       int_commits, fp_commits));
      count_releases += exp_int.size() + exp_fp.size();
    end else if (got_int.size() + got_fp.size() > 0) fail("tags released by a group without destinations");
  endfunction

  // Apply this cycle to the model
  function automatic void step(int c, group_t g);
    int t = g.thread;

    // Commit
    if (g.valid) begin
      for (int i = 0; i < g.count; i++) begin
        Uop u = prog[t].pop_front();
        if (is_renamed(u.e.dst)) begin
          ptag_t prev = arch_map[t][map_index(u.e.dst.areg)];
          if (prev != u.e.prev_tag) fail($sformatf("model: seq %0d previous tag mismatch", u.seq));
          arch_map[t][map_index(u.e.dst.areg)] = u.e.dst_tag.tag;
          if (prev.fp) free_fp[t].push_back(prev);
          else free_int[t].push_back(prev);
        end
        retire_entry(u, c);
        count_commits++;
      end
      if (g.count > 0) last_commit_thread = t;
      if (g.trap) begin
        count_traps++;
        last_commit_thread = t;
      end
    end

    // Completions and resolutions of this cycle
    for (int i = 0; i < c_uops.size(); i++) begin
      Uop u = c_uops[i];
      if (c_cancelled[i]) begin
        count_dropped++;
        continue;
      end
      u.comp_cycle = c;
      for (int l = 0; l < NumCompLanes; l++)
        if (comp_valid[l] && comp[l].rob_id == u.e.rob_id) begin
          u.exception = comp[l].exception;
          u.cause = comp[l].cause;
          u.tval = comp[l].tval;
        end
    end

    // Partial flush due this cycle, unless a full flush of the thread wins
    for (int k = 0; k < NumThreads; k++) begin
      if (pf_cycle[k] != c) continue;
      pf_cycle[k] = NoCycle;
      if (g.valid && g.flush && g.thread == k) begin
        count_superseded++;
        continue;
      end
      partial_flush(k, pf_age[k]);
    end

    // Resolutions of uops still live are accepted; a mispredict flushes next cycle
    for (int k = 0; k < NumThreads; k++)
      if (r_uops[k] != null) begin
        Uop u = r_uops[k];
        bit live = by_rob.exists(int'(u.e.rob_id)) && by_rob[int'(u.e.rob_id)] == u;
        if (!live || (g.valid && g.flush && g.thread == k)) continue;
        u.resolved = 1'b1;
        u.mispredict = resolve_lane.res[k].mispredict;
        u.target = resolve_lane.res[k].target;
        if (u.mispredict) begin
          pf_cycle[k] = c + 1;
          pf_age[k] = u.e.age + 1'b1;
          pf_pc[k] = u.target;
        end
      end

    // Dispatch
    for (int k = 0; k < NumThreads; k++) live_mid[k] = prog[k].size();
    if (g.valid && g.flush) live_mid[t] = 0;
    for (int i = 0; i < 2; i++) if (d_valid && rob_if.new_row_valid[i]) rows_held_model[d_thread]++;
    foreach (d_uops[i]) begin
      prog[d_thread].push_back(d_uops[i]);
      by_rob[int'(d_uops[i].e.rob_id)] = d_uops[i];
    end

    // Full flush of the committing thread
    if (g.valid && g.flush) begin
      count_flushes++;
      while (prog[t].size() > 0) retire_entry(prog[t].pop_front(), c);
      rebuild_free(t);
      tail_row[t] = -1;
      tail_col[t] = 0;
    end
  endfunction

  // Squash the uops at or younger than age; map and free tags as serial rename
  // leaves them at the branch, and the next dispatch opens a new row
  function automatic void partial_flush(int t, age_t age);
    bit used[NumTags];
    int ibase = t * IntPregsPerThr;
    int fbase = t * FpPregsPerThr;
    count_partial++;
    while (prog[t].size() > 0 && !age_younger(age, prog[t][$].e.age)) retire_entry(prog[t].pop_back(), 0);
    spec_map[t] = arch_map[t];
    foreach (used[i]) used[i] = 1'b0;
    for (int r = 0; r < NumArchRegs; r++) used[tag_index(arch_map[t][r])] = 1'b1;
    for (int i = 0; i < prog[t].size(); i++) if (is_renamed(prog[t][i].e.dst)) begin
      spec_map[t][map_index(prog[t][i].e.dst.areg)] = prog[t][i].e.dst_tag.tag;
      used[tag_index(prog[t][i].e.dst_tag.tag)] = 1'b1;
    end
    free_int[t].delete();
    free_fp[t].delete();
    for (int i = 0; i < IntPregsPerThr; i++) begin
      ptag_t tag = '{fp: 1'b0, idx: preg_idx_t'(ibase + i)};
      if (!used[tag_index(tag)]) free_int[t].push_back(tag);
    end
    for (int i = 0; i < FpPregsPerThr; i++) begin
      ptag_t tag = '{fp: 1'b1, idx: preg_idx_t'(fbase + i)};
      if (!used[tag_index(tag)]) free_fp[t].push_back(tag);
    end
    if (prog[t].size() > 0) begin
      int row = int'(prog[t][$].e.rob_id[RobIdWidth-1:RobColWidth]);
      if (int'(prog[t][$].e.rob_id[RobColWidth-1:0]) < RobCols - 1) cut_row[row] = 1'b1;
    end
    next_age[t] = age;
    tail_row[t] = -1;
    tail_col[t] = 0;
  endfunction

  function automatic void retire_entry(Uop u, int c);
    int row = int'(u.e.rob_id[RobIdWidth-1:RobColWidth]);
    by_rob.delete(int'(u.e.rob_id));
  endfunction

  // Rows: released rows must be empty, and empty rows must come back
  function automatic void check_rows(int c);
    for (int row = 0; row < RobRows; row++) begin
      bit live = 1'b0;
      bit released = rob_if.row_release[row];
      if (row_owner[row] < 0) begin
        if (released) fail($sformatf("row %0d released while free", row));
        continue;
      end
      for (int col = 0; col < RobCols; col++)
        if (by_rob.exists(int'({RobRowWidth'(row), RobColWidth'(col)}))) live = 1'b1;
      if (released) begin
        int t = row_owner[row];
        if (debug) $display("DEBUG  cycle %0d  row %0d of thread %0d released", c, row, t);
        if (live) fail($sformatf("row %0d released with a live uop", row));
        if (d_valid && d_thread == t && tail_row[t] == row && d_uops.size() > 0 &&
            int'(d_uops[$].e.rob_id[RobIdWidth-1:RobColWidth]) == row)
          fail($sformatf("row %0d released in the cycle it is written", row));
        if (cut_row[row]) cut_pass_cycle[t] = c;
        cut_row[row] = 1'b0;
        row_owner[row] = -1;
        row_dead_since[row] = NoCycle;
        rows_held_model[t]--;
        if (tail_row[t] == row) begin
          tail_row[t] = -1;
          tail_col[t] = 0;
        end
        row_free_q.push_back(row);
        continue;
      end
      if (!live && (tail_row[row_owner[row]] != row || tail_col[row_owner[row]] == RobCols)) begin
        if (row_dead_since[row] == NoCycle) row_dead_since[row] = c;
        else if (c - row_dead_since[row] > ReleaseLimit) begin
          if (cut_row[row]) count_cut_late++;
          fail($sformatf("%srow %0d of thread %0d empty since cycle %0d and not released",
                         cut_row[row] ? "cut " : "", row, row_owner[row],
                         row_dead_since[row]));
          row_dead_since[row] = c + 1000;
        end
      end else row_dead_since[row] = NoCycle;
    end
  endfunction

  // ===========================================================================
  // Walk port
  // ===========================================================================

  function automatic void drive_walk(int c);
    if (walk_go) begin
      walk_go = 1'b0;
      walk_running = 1'b1;
      walk_start_cycle = c;
      walk_first_cycle = NoCycle;
      walk_done_cycle = NoCycle;
      walk_pause_until = c + 1000;
      walk_seen.delete();
      walk_keep_seen = '0;
      walk_cycles_seen = 0;
      walk_if.start = 1'b1;
    end
    if (walk_running || c <= walk_pause_until) begin
      walk_if.thread = thread_t'(walk_thread);
      walk_if.last = walk_last;
    end
    if (c <= walk_pause_until) begin
      walk_if.pause[walk_thread] = 1'b1;
      pause_last[walk_thread] = c;
    end
  endfunction

  // Entries oldest first up to the branch, six a cycle, done with the last
  function automatic void check_walk(int c);
    int lanes = 0;
    if (!walk_running) begin
      if (walk_if.lane_valid != '0 || walk_if.done) fail("walk lanes or done without a walk");
      return;
    end
    for (int i = 0; i < WalkWidth; i++) begin
      if (!walk_if.lane_valid[i]) continue;
      if (i != lanes) fail($sformatf("walk lanes %b not contiguous", walk_if.lane_valid));
      lanes++;
      walk_seen.push_back('{valid: walk_if.lane[i].valid, write: walk_if.lane[i]});
    end
    if (lanes > 0) begin
      if (walk_first_cycle == NoCycle) walk_first_cycle = c;
      walk_cycles_seen++;
      walk_keep_seen |= walk_if.keep;
    end
    if (c > walk_start_cycle + 40) begin
      fail("walk not done within 40 cycles");
      walk_running = 1'b0;
      walk_pause_until = c;
      return;
    end
    if (!walk_if.done) return;
    walk_done_cycle = c;
    walk_running = 1'b0;
    walk_pause_until = c + 1;
    count_walks++;
    if (walk_first_cycle == NoCycle || walk_first_cycle > walk_start_cycle + 2)
      fail($sformatf("walk started in %0d read its first entries in %0d", walk_start_cycle, walk_first_cycle));
    if (walk_seen.size() != walk_expect.size())
      fail($sformatf("walk read %0d entries, model %0d", walk_seen.size(), walk_expect.size()));
    else
      foreach (walk_expect[i]) begin
        walk_lane_t w = walk_expect[i];
        walk_lane_t g = walk_seen[i];
        if (g.write.valid != w.write.valid ||
            (w.write.valid && (g.write.areg != w.write.areg || g.write.tag != w.write.tag))) begin
          fail($sformatf("walk entry %0d writes %0d/%0d/%0d, model %0d/%0d/%0d", i, g.write.valid, g.write.areg,
                         tag_index(g.write.tag), w.write.valid, w.write.areg, tag_index(w.write.tag)));
          break;
        end
      end
    if (walk_cycles_seen != (walk_expect.size() + WalkWidth - 1) / WalkWidth)
      fail($sformatf("walk of %0d entries took %0d cycles", walk_expect.size(), walk_cycles_seen));
    if (walk_keep_seen != walk_keep_expect)
      fail($sformatf("walk keeps checkpoints %h, model %h", walk_keep_seen, walk_keep_expect));
    $display("INFO   walk of %0d entries started %0d, read %0d to %0d; commit head %0d/%0d, committed %0d/%0d",
             walk_expect.size(), walk_start_cycle, walk_first_cycle, c, walk_if.commit_head[walk_thread].int_ptr,
             walk_if.commit_head[walk_thread].fp_ptr, committed_allocs[walk_thread][0],
             committed_allocs[walk_thread][1]);
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  group_t cur_group;

  function automatic void apply_stimulus(int c);
    drive_idle();
    drive_walk(c);
    predict(c);
    stimulus_complete(c);
    stimulus_wake();
    stimulus_dispatch(c);
  endfunction

  // One uop in the first cycle after a reset. The request list is local to
  // an automatic function, because a list declared in the static cycle loop
  // kept the requests of every earlier reset.
  function automatic void dispatch_after_reset(int c);
    req_t reqs[$];
    req_t q;
    q.thread = 0;
    q.fu = FuAlu;
    q.op = '0;
    q.dst = xreg(3);
    q.rvc = 1'b0;
    reqs.push_back(q);
    dispatch(c, 0, reqs);
  endfunction

  // Junk on every input while rst_n is low, which must be ignored
  function automatic void drive_junk();
    drive_idle();
    rob_if.valid = $urandom_range(0, 1);
    rob_if.lane_valid = BundleWidth'($urandom);
    for (int i = 0; i < BundleWidth; i++) rob_if.entry[i] = rob_write_t'({$urandom, $urandom, $urandom, $urandom});
    rob_if.new_row_valid = 2'($urandom);
    comp_valid = NumCompLanes'($urandom);
    for (int i = 0; i < NumCompLanes; i++) comp[i] = complete_t'({$urandom, $urandom, $urandom});
    late_valid = NumLateLanes'($urandom);
    for (int i = 0; i < NumLateLanes; i++) late[i] = late_wake_t'($urandom);
    resolve_lane.valid = 2'($urandom);
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 4000;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    traffic = 1'b0;
    dispatch_rate = 70;
    complete_rate = 6;
    exception_rate = 10;
    mispredict_rate = 0;
    ckpt_valid_rate = 70;
    walk_branch_seq = -1;
    walk_go = 1'b0;
    walk_running = 1'b0;
    walk_pause_until = NoCycle;
    serial_rate = 3;
    poison_rate = 0;
    reset_rate = 0;
    hold_completions = 0;
    in_reset = 1'b1;
    reset_left = 6;
    next_seq = 0;
    model_reset();
    drive_idle();
    rst_n = 1'b0;
  end

  initial begin
    #0.5;
    forever begin
      @(posedge clk);
      #0.1;
      cyc++;
      if (hold_completions > 0) hold_completions--;

      // Reset entry and exit
      if (!in_reset && reset_rate > 0 && $urandom_range(0, 9999) < reset_rate) begin
        in_reset = 1'b1;
        reset_left = $urandom_range(1, 4);
        resets_done++;
      end
      if (in_reset) begin
        if (reset_left == 0) begin
          in_reset = 1'b0;
          rst_n = 1'b1;
          model_reset();
          reset_views();
          first_after_reset = 1'b1;
        end else begin
          reset_left--;
          rst_n = 1'b0;
          drive_junk();
        end
      end
      if (!in_reset) begin
        apply_stimulus(cyc);
        if (first_after_reset && traffic && !d_valid) dispatch_after_reset(cyc);
        if (first_after_reset && d_valid) count_after_reset++;
        first_after_reset = 1'b0;
      end

      @(negedge clk);
      if (in_reset) check_reset_outputs();
      else begin
        check_commit(cyc, cur_group);
        check_walk(cyc);
        step(cyc, cur_group);
        check_rows(cyc);
        check_static(cyc);
        take_views(cyc);
      end
    end
  end

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void request(int t, fu_e fu, areg_ref_t dst, op_t op = '0, bit rvc = 1'b0);
    req_t q;
    q.thread = t;
    q.fu = fu;
    q.op = op;
    q.dst = dst;
    q.rvc = rvc;
    req_q.push_back(q);
  endfunction

  function automatic void close_bundle(int n);
    req_bundle_q.push_back(n);
  endfunction

  task automatic drain(int limit);
    int start = cyc;
    while (cyc - start < limit && (req_bundle_q.size() > 0 || prog[0].size() > 0 || prog[1].size() > 0))
      @(posedge clk);
    if (prog[0].size() > 0 || prog[1].size() > 0)
      fail($sformatf("%0d and %0d uops left after %0d cycles", prog[0].size(), prog[1].size(), limit));
  endtask

  // Exceptions at each position of a six-uop commit group
  task automatic case_trap_positions();
    complete_rate = 0;
    for (int k = 0; k < CommitWidth; k++) begin
      int t = k % 2;
      int first = next_seq;
      for (int i = 0; i < CommitWidth; i++) request(t, (i % 2 == 0) ? FuAlu : FuLoad, xreg(1 + i));
      close_bundle(CommitWidth);
      for (int i = 0; i < 3; i++) request(t, FuAlu, xreg(9));
      close_bundle(3);
      wait_cycles(3);
      force_complete_thread(t, first, first + CommitWidth - 1, first + k);
      wait_cycles(3);
      force_complete_thread(t, first + CommitWidth, first + CommitWidth + 2, -1);
      wait_cycles(6);
    end
    drain(100);
    if (same_cycle_traps + deferred_traps != CommitWidth)
      fail($sformatf("%0d traps in the trap cycle and %0d deferred, expected %0d", same_cycle_traps, deferred_traps,
                     CommitWidth));
  endtask

  // Complete seqs first..last of thread t in one cycle, with an exception at seq bad
  task automatic force_complete_thread(int t, int first, int last, int bad);
    for (int i = 0; i < prog[t].size(); i++)
      if (prog[t][i].seq >= first && prog[t][i].seq <= last) begin
        if (prog[t][i].seq == bad) prog[t][i].fail_exception = 1'b1;
        force_q.push_back(prog[t][i]);
      end
  endtask

  // Same register written several times inside one group, both classes
  task automatic case_release_bypass();
    complete_rate = 0;
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      int first = next_seq;
      request(t, FuAlu, xreg(5));
      request(t, FuFpu, freg(2));
      request(t, FuAlu, xreg(5));
      request(t, FuLoad, freg(2));
      request(t, FuAlu, xreg(0));
      request(t, FuAlu, xreg(5));
      close_bundle(6);
      wait_cycles(2);
      force_complete_thread(t, first, first + 5, -1);
      wait_cycles(4);
    end
    drain(100);
  endtask

  // Serializing uops: refetch PC and the trace-cache invalidate
  task automatic case_serializing();
    complete_rate = 0;
    for (int op = 0; op < 8; op++) begin
      int t = op % 2;
      int first = next_seq;
      request(t, FuAlu, xreg(3));
      request(t, FuSys, '0, op_t'(op), op[0]);
      request(t, FuAlu, xreg(4));
      close_bundle(3);
      request(t, FuCsr, xreg(6), op_t'(op), op[1]);
      request(t, FuAmo, xreg(7));
      request(t, FuAlu, xreg(8));
      close_bundle(3);
      wait_cycles(3);
      force_complete_thread(t, first, first + 5, -1);
      wait_cycles(8);
    end
    drain(100);
  endtask

  // Mispredicts resolved before and at the head: partial flush one cycle after
  // the resolution, the branch then commits without a flush
  task automatic case_mispredict_repair();
    complete_rate = 0;
    ckpt_valid_rate = 100;
    for (int round = 0; round < 12; round++) begin
      int t = round % 2;
      int first = next_seq;
      request(t, FuAlu, xreg(3));
      request(t, round % 3 == 0 ? FuJalr : FuBr, round % 3 == 0 ? xreg(1) : areg_ref_t'('0));
      request(t, FuAlu, xreg(4));
      close_bundle(3);
      request(t, FuLoad, xreg(5));
      request(t, FuAlu, xreg(3));
      close_bundle(2);
      wait_cycles(4);
      for (int i = 0; i < prog[t].size(); i++)
        if (prog[t][i].seq == first + 1) prog[t][i].fail_mispredict = 1'b1;
      if (round < 6) begin
        // Branch and younger uops first, the older uop later
        force_complete_thread(t, first + 1, first + 4, -1);
        wait_cycles(1 + round % 3);
        force_complete_thread(t, first, first, -1);
      end else force_complete_thread(t, first, first + 4, -1);
      wait_cycles(10);
    end
    drain(100);
    if (count_partial != 12) fail($sformatf("%0d partial flushes, expected 12", count_partial));
  endtask

  // Partial flushes that cut rows, meet an older mispredict in cycle 1, meet a
  // trap of an older uop, and drop exceptions recorded on squashed uops
  task automatic case_partial_flush();
    complete_rate = 0;
    ckpt_valid_rate = 100;
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      int first = next_seq;
      for (int i = 0; i < 5; i++) request(t, FuAlu, xreg(1 + i));
      request(t, FuBr, '0);
      close_bundle(6);
      for (int i = 0; i < 3; i++) request(t, FuAlu, xreg(6 + i));
      request(t, FuBr, '0);
      request(t, FuFpu, freg(2));
      close_bundle(5);
      for (int i = 0; i < 6; i++) request(t, FuLoad, xreg(2 + i));
      close_bundle(6);
      wait_cycles(6);
      for (int i = 0; i < prog[t].size(); i++) begin
        if (prog[t][i].seq == first + 5 || prog[t][i].seq == first + 9) prog[t][i].fail_mispredict = 1'b1;
        if (prog[t][i].seq == first + 12) prog[t][i].fail_exception = 1'b1;
      end

      // Exceptions recorded on uops that the flush squashes
      force_complete_thread(t, first + 10, first + 16, first + 12);
      wait_cycles(2);

      // Younger branch first, the older one in its cycle 1
      force_complete_thread(t, first + 9, first + 9, -1);
      wait_cycles(1);
      force_complete_thread(t, first + 5, first + 5, -1);
      wait_cycles(1);
      force_complete_thread(t, first + 6, first + 8, -1);
      wait_cycles(2);
      force_complete_thread(t, first, first + 4, round % 2 == 0 ? -1 : first + 2);
      wait_cycles(12);
    end

    // A trap at the head chosen in the mispredict's cycle 0 wins in cycle 1
    for (int delay = 0; delay < 6; delay++) begin
      int t = delay % 2;
      int first = next_seq;
      request(t, FuAlu, xreg(3));
      request(t, FuAlu, xreg(4));
      request(t, FuBr, '0);
      request(t, FuAlu, xreg(5));
      close_bundle(4);
      wait_cycles(4);
      for (int i = 0; i < prog[t].size(); i++)
        if (prog[t][i].seq == first + 2) prog[t][i].fail_mispredict = 1'b1;
      force_complete_thread(t, first, first, first);
      wait_cycles(delay);
      force_complete_thread(t, first + 2, first + 3, -1);
      wait_cycles(10);
    end
    drain(200);
    $display("INFO   partial flushes %0d, superseded by a full flush %0d", count_partial, count_superseded);
    if (count_partial < 16) fail($sformatf("only %0d partial flushes", count_partial));
    if (count_superseded == 0) fail("no partial flush met a trap");
  endtask

  // Mispredicts without a checkpoint: the walk reads the entries from the
  // oldest uncommitted one up to the branch while commit of the thread pauses
  task automatic case_walk();
    complete_rate = 0;
    ckpt_valid_rate = 100;
    for (int round = 0; round < 6; round++) begin
      int t = round % 2;
      int first;
      int older = 2 + 3 * round;
      int left;
      Uop branch;

      // Committed history moves the commit heads
      first = next_seq;
      for (int i = 0; i < 4; i++) request(t, i == 2 ? FuFpu : FuAlu, i == 2 ? freg(4) : xreg(10 + i));
      close_bundle(4);
      wait_cycles(3);
      force_complete_thread(t, first, first + 3, -1);
      wait_cycles(8);

      // Older uops with unresolved checkpointed branches, the branch, younger uops
      first = next_seq;
      walk_branch_seq = first + older;
      for (int i = 0; i < older; i++) begin
        if (i % 4 == 1) request(t, FuBr, '0);
        else if (i % 4 == 3) request(t, FuLoad, freg(i % 8));
        else request(t, FuAlu, xreg(1 + i % 9));
      end
      request(t, round % 2 ? FuJalr : FuBr, round % 2 ? xreg(1) : areg_ref_t'('0));
      for (int i = 0; i < 3; i++) request(t, FuAlu, xreg(20 + i));
      left = older + 4;
      while (left > 0) begin
        close_bundle(left > BundleWidth ? BundleWidth : left);
        left -= BundleWidth;
      end
      while (req_bundle_q.size() > 0) wait_cycles(1);
      wait_cycles(4);
      branch = null;
      for (int i = 0; i < prog[t].size(); i++)
        if (prog[t][i].seq == walk_branch_seq) branch = prog[t][i];
      if (branch == null || branch.e.ckpt.valid) begin
        fail("walk case: branch not dispatched without a checkpoint");
        break;
      end
      branch.fail_mispredict = 1'b1;
      force_complete_thread(t, walk_branch_seq, walk_branch_seq, -1);
      wait_cycles(1);

      // Cycle 1: start the walk and pause commit of the thread
      walk_expect.delete();
      walk_keep_expect = '0;
      for (int i = 0; i < prog[t].size(); i++) begin
        Uop u = prog[t][i];
        walk_lane_t w;
        if (age_younger(u.e.age, branch.e.age)) break;
        w = '0;
        w.valid = 1'b1;
        w.write.valid = is_renamed(u.e.dst);
        if (w.write.valid) begin
          w.write.areg = u.e.dst.areg;
          w.write.tag = u.e.dst_tag.tag;
        end
        walk_expect.push_back(w);
        if (u != branch && u.e.fu inside {FuBr, FuJalr} && !u.resolved && u.e.ckpt.valid)
          walk_keep_expect[u.e.ckpt.id] = 1'b1;
      end
      walk_thread = t;
      walk_last = branch.e.rob_id;
      walk_go = 1'b1;
      wait_cycles(2);
      while (walk_running) wait_cycles(1);
      wait_cycles(2);
      force_complete_thread(t, first, walk_branch_seq - 1, -1);
      wait_cycles(12);
    end
    walk_branch_seq = -1;
    drain(200);
    if (count_walks != 6) fail($sformatf("%0d walks done, expected 6", count_walks));
  endtask

  // Both threads up to the last row with partial rows, then drain and refill
  task automatic case_full_occupancy();
    complete_rate = 0;
    hold_completions = 1000000;
    traffic = 1'b1;
    dispatch_rate = 100;
    serial_rate = 0;
    exception_rate = 0;
    mispredict_rate = 0;
    while (row_free_q.size() > 0 && cyc < 400) @(posedge clk);
    wait_cycles(4);
    traffic = 1'b0;
    if (row_free_q.size() != 0) fail($sformatf("%0d rows still free", row_free_q.size()));
    $display("INFO   full: rows held %0d/%0d, uops %0d/%0d", rows_held_model[0], rows_held_model[1], prog[0].size(),
             prog[1].size());
    hold_completions = 0;
    complete_rate = 3;
    wait_cycles(200);
    traffic = 1'b1;
    complete_rate = 6;
    wait_cycles(max_cycles / 2);
    traffic = 1'b0;
    drain(2000);
  endtask

  // Random traffic whose branches all resolve as predicted
  task automatic case_random_predicted();
    traffic = 1'b1;
    wait_cycles(max_cycles);
    traffic = 1'b0;
    drain(3000);
  endtask

  task automatic case_random();
    traffic = 1'b1;
    mispredict_rate = 15;
    wait_cycles(max_cycles);
    traffic = 1'b0;
    drain(3000);
  endtask

  task automatic case_reset_mid();
    traffic = 1'b1;
    reset_rate = 30;
    poison_rate = 5;
    wait_cycles(max_cycles);
    reset_rate = 0;
    traffic = 1'b0;
    drain(3000);
    $display("INFO   resets %0d, dispatches in the first cycle after a reset %0d", resets_done, count_after_reset);
    if (resets_done == 0) fail("no reset taken");
    if (count_after_reset == 0) fail("no dispatch in the first cycle after a reset");
  endtask

  task automatic case_poison_drop();
    traffic = 1'b1;
    poison_rate = 30;
    wait_cycles(max_cycles);
    traffic = 1'b0;
    poison_rate = 0;
    drain(3000);
    if (count_dropped == 0) fail("no completion dropped by a cancel");
  endtask

  initial begin
    wait (rst_n === 1'b1);
    @(posedge clk);
    case (test_name)
      "random":           case_random();
      "random_predicted": case_random_predicted();
      "trap_positions":   case_trap_positions();
      "release_bypass":   case_release_bypass();
      "serializing":      case_serializing();
      "mispredict_repair": case_mispredict_repair();
      "partial_flush":    case_partial_flush();
      "walk":             case_walk();
      "full_occupancy":   case_full_occupancy();
      "reset_mid":        case_reset_mid();
      "poison_drop":      case_poison_drop();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(2);
    if (count_commits == 0) fail("nothing committed");
    $display("%s  tb_rob %s seed %0d: %0d cycles, %0d commits, %0d traps (%0d deferred), %0d flushes, %0d releases, %0d dropped, %0d resets, %0d partial flushes, %0d errors",
             errors == 0 ? "PASS" : "FAIL", test_name, seed, cyc, count_commits, count_traps, deferred_traps,
             count_flushes, count_releases, count_dropped, resets_done, count_partial, errors);
    if (count_cut_late > 0) $display("INFO   %0d cut rows not returned after the head reached them", count_cut_late);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL  tb_rob %s: time-out", test_name);
    $finish;
  end

endmodule
