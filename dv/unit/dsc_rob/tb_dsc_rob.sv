// =============================================================================
// tb_dsc_rob.sv : reorder buffer unit test against a reference model
// =============================================================================

module tb_dsc_rob;
  import dsc_pkg::*;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  localparam longint Watchdog = 200000;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dsc_rob_if rob_bus ();
  dsc_release_if release_bus ();
  dsc_flush_if flush_bus ();
  dsc_walk_if walk_bus ();
  dsc_commit_if commit_bus ();
  dsc_resolve_if resolve_bus ();
  dsc_resolve_if resolve_lane ();
  dsc_poison_if poison_bus ();
  dsc_event_if event_bus ();

  logic       [NumCompLanes-1:0] comp_valid;
  complete_t  [NumCompLanes-1:0] comp;
  logic       [NumLateLanes-1:0] late_valid;
  late_wake_t [NumLateLanes-1:0] late;
  logic      [ CommitWidth-1:0] commit_valid;
  thread_t                      commit_thread;
  commit_t   [ CommitWidth-1:0] commit;
  logic                         trap_valid;
  trap_t                        trap;
  logic      [  NumThreads-1:0] flush_valid;
  logic      [  NumThreads-1:0] flush_all;
  age_t      [  NumThreads-1:0] flush_age;
  pc_t       [  NumThreads-1:0] flush_pc;

  dsc_rob u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dispatch     (rob_bus.rob),
      .free_list    (release_bus.rob),
      .flush        (flush_bus.rob),
      .walk         (walk_bus.rob),
      .retire       (commit_bus.rob),
      .resolve      (resolve_bus.rob),
      .poison       (poison_bus.listen),
      .events       (event_bus.rob),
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

  // The lane is filtered as at the boundary, dropping a resolution squashed
  // by the flush of its own cycle, and the reorder buffer sees it both in
  // that cycle and registered
  always_comb begin
    for (int k = 0; k < NumThreads; k++) begin
      resolve_bus.early_valid[k] = rst_n && resolve_lane.valid[k] && !(flush_valid[k] && (flush_all[k]
          || !age_younger(flush_age[k], resolve_lane.res[k].age)));
    end
  end

  assign resolve_bus.early_res = resolve_lane.res;

  always_ff @(posedge clk) begin
    resolve_bus.valid <= resolve_bus.early_valid;
    resolve_bus.res   <= resolve_lane.res;
  end

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  class Uop;
    int                        serial;
    thread_t                   thread;
    rob_id_t                   rob_id;
    age_t                      age;
    pc_t                       pc;
    logic                      rvc;
    fu_e                       fu;
    op_t                       op;
    areg_ref_t                 dst;
    ptag_ref_t                 dst_tag;
    longint                    disp_cycle;
    longint                    comp_plan;
    bit                        comp_sent;
    longint                    done_vis;
    bit                        late_plan;
    longint                    wake_plan;
    bit                        wake_sent;
    longint                    wake_vis;
    bit                        exc_plan;
    bit                        exc;
    cause_t                    cause;
    logic      [XlenWidth-1:0] tval;
    bit                        needs_res;
    longint                    res_plan;
    bit                        res_sent;
    longint                    res_vis;
    bit                        mp_plan;
    pc_t                       target;
    poison_t                   poison;
    ckpt_ref_t                 ckpt;
  endclass

  typedef struct {
    logic [CommitWidth-1:0]    valid;
    thread_t                   thread;
    commit_t [CommitWidth-1:0] lane;
  } exp_commit_t;

  typedef struct {
    thread_t                 thread;
    logic [CommitWidth-1:0]  int_valid;
    ptag_t [CommitWidth-1:0] int_tag;
    logic [CommitWidth-1:0]  fp_valid;
    ptag_t [CommitWidth-1:0] fp_tag;
    int                      int_count;
    int                      fp_count;
  } exp_release_t;

  typedef struct {
    bit   all;
    age_t age;
    pc_t  pc;
    Uop   branch;
  } exp_flush_t;

  // Walk groups expected on the walk port, read in the previous cycle
  typedef struct {
    thread_t thread;
    Uop      lane[WalkWidth];
    rob_id_t id[WalkWidth];
    bit      done;
  } exp_walk_t;

  longint               cyc = 0;
  int                   reset_cycles;
  int                   errors;
  string                test_name;

  Uop                   queue_q      [NumThreads] [$];
  int                   rows_q       [NumThreads] [$];
  int                   tail_col     [NumThreads];
  logic   [RobRows-1:0] pool;
  typedef map_t [NumThreads-1:0] maps_t;
  typedef age_t [NumThreads-1:0] ages_t;

  maps_t arch;
  maps_t arch_expected;
  bit pending[NumThreads];
  bit last_thread;
  age_t next_age[NumThreads];
  pc_t next_pc[NumThreads];
  int serial_count;

  exp_commit_t exp_commit[longint];
  trap_t exp_trap[longint];
  exp_release_t exp_release[longint];
  exp_flush_t exp_flush[NumThreads][longint];
  exp_walk_t exp_walk[longint];
  int col_head[NumThreads];
  heads_t commit_heads[NumThreads];

  // Walk driven as the checkpoint unit would: start and last, pause until done
  bit walk_busy;
  int walk_thread;
  bit walk_start_now;
  Uop walk_branch;
  longint walk_done_cycle;
  logic [RobRows-1:0] exp_row_release[longint];
  bit exp_invalidate[longint];
  logic [NumThreads-1:0] exp_oldest_valid[longint];
  ages_t exp_oldest_age[longint];
  maps_t arch_snap[longint];

  // Observations for the directed cases
  bit seen_trap_at[CommitWidth];
  bit seen_bypass;
  bit seen_full;
  int seen_alternations;
  bit seen_serial_flush;
  bit seen_serial_rvc;
  bit seen_mispredict_flush;
  int seen_partial;
  int seen_skip;
  int seen_tail_skip;
  int seen_walks;
  int seen_walk_groups;
  int seen_walk_restart;
  int seen_walk_other_commit;
  int seen_older_in_flush;
  bit seen_invalidate;
  int seen_first_dispatch;
  int seen_wake_first;
  int seen_comp_first;
  int seen_long_wait;
  longint commits_total;

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================

  int knob_dispatch;  // percent of cycles with a dispatch
  int knob_complete;  // percent chance a ready uop completes in a cycle
  int knob_exception;  // per mille
  int knob_mispredict;  // percent of resolved branches
  int knob_serial;  // per mille of uops that serialize
  int knob_cancel;  // percent of cycles with a cancel mask
  int knob_pause;  // percent of cycles with walk pause
  int knob_stray;  // percent: completions for squashed uops in the flush cycle
  int knob_walk;  // percent of mispredicts recovered by a walk
  int knob_resolve;  // percent chance a due resolution is presented
  int knob_miss;  // percent of loads that complete on an LSQ lane
  int cap_rows[NumThreads];
  bit knob_enable[NumThreads];
  int knob_min_lat;

  // Directed bundles, taken by the driver before random ones
  typedef struct {
    thread_t   thread;
    int        count;
    fu_e       fu[BundleWidth];
    op_t       op[BundleWidth];
    areg_ref_t dst[BundleWidth];
    bit        exc[BundleWidth];
    bit        mp[BundleWidth];
    bit        rvc[BundleWidth];
    int        latency[BundleWidth];
    bit        late[BundleWidth];
    int        wake_delay[BundleWidth];
  } bundle_t;

  bundle_t directed_q[$];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic map_t reset_map(int t);
    map_t m;
    for (int i = 0; i < NumArchRegs; i++) begin
      if (i < 31) m[i] = '{fp: 1'b0, idx: preg_idx_t'(t * 128 + i)};
      else m[i] = '{fp: 1'b1, idx: preg_idx_t'(t * 96 + i - 31)};
    end
    return m;
  endfunction

  function automatic int areg_index(areg_t a);
    return a.fp ? 31 + int'(a.num) : int'(a.num) - 1;
  endfunction

  function automatic int pool_count();
    int n = 0;
    for (int r = 0; r < RobRows; r++) n += int'(pool[r]);
    return n;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("[%0d] %s: %s", cyc, test_name, what);
  endtask

  function automatic void reset_model();
    for (int t = 0; t < NumThreads; t++) begin
      queue_q[t].delete();
      rows_q[t].delete();
      tail_col[t] = RobCols;
      col_head[t] = 0;
      commit_heads[t] = '0;
      exp_flush[t].delete();
      arch[t] = reset_map(t);
      arch_expected[t] = reset_map(t);
      pending[t] = 1'b0;
    end
    pool = '1;
    last_thread = 1'b0;
    exp_commit.delete();
    exp_trap.delete();
    exp_release.delete();
    exp_row_release.delete();
    exp_walk.delete();
    walk_busy = 1'b0;
    walk_start_now = 1'b0;
    exp_invalidate.delete();
    exp_oldest_valid.delete();
    exp_oldest_age.delete();
    arch_snap.delete();
  endfunction

  // ===========================================================================
  // Output checks, once per cycle after the clock edge
  // ===========================================================================

  task automatic check_outputs();
    exp_commit_t ec;
    logic [RobRows-1:0] rr;
    if (!rst_n) begin
      if (flush_valid !== 2'b11 || flush_all !== 2'b11) fail("flush not held in reset");
      if (flush_pc !== '0 || flush_age !== '0) fail("flush pc or age in reset");
      if (rob_bus.head_valid !== '0) fail("oldest valid in reset");
      if (commit_valid !== '0) fail("commit in reset");
      if (trap_valid !== 1'b0) fail("trap in reset");
      if (release_bus.valid !== 1'b0) fail("release in reset");
      if (rob_bus.row_release !== '0) fail("row release in reset");
      return;
    end

    // Commit group and trap
    if (exp_commit.exists(cyc)) ec = exp_commit[cyc];
    else ec.valid = '0;
    if (commit_valid !== ec.valid) begin
      fail($sformatf("commit mask %b, expected %b", commit_valid, ec.valid));
    end else if (ec.valid != '0) begin
      if (commit_thread !== ec.thread) fail("commit thread");
      for (int i = 0; i < CommitWidth; i++) begin
        if (ec.valid[i] && commit[i] !== ec.lane[i]) begin
          fail($sformatf("commit lane %0d %h, expected %h", i, commit[i], ec.lane[i]));
        end
      end
    end
    if (commit_bus.valid !== commit_valid || commit_bus.lane !== commit) fail("commit_if differs");
    for (int t = 0; t < NumThreads; t++) begin
      int n = (ec.valid != '0 && ec.thread == t) ? $countones(ec.valid) : 0;
      if (int'(event_bus.commits[t]) != n) fail("commit event count");
    end
    if (exp_trap.exists(cyc)) begin
      if (trap_valid !== 1'b1) fail("trap missing");
      else if (trap !== exp_trap[cyc]) fail($sformatf("trap %h, expected %h", trap, exp_trap[cyc]));
    end else if (trap_valid !== 1'b0) begin
      fail("unexpected trap");
    end
    if (flush_bus.invalidate !== exp_invalidate.exists(cyc)) fail("invalidate");

    // Release to the free lists
    if (exp_release.exists(cyc)) begin
      exp_release_t er = exp_release[cyc];
      if (release_bus.valid !== 1'b1) fail("release missing");
      else begin
        if (release_bus.thread !== er.thread) fail("release thread");
        if (release_bus.int_valid !== er.int_valid || release_bus.fp_valid !== er.fp_valid)
          fail($sformatf(
               "release valid %b %b, expected %b %b",
               release_bus.int_valid,
               release_bus.fp_valid,
               er.int_valid,
               er.fp_valid
               ));
        for (int i = 0; i < CommitWidth; i++) begin
          if (er.int_valid[i] && release_bus.int_tag[i] !== er.int_tag[i])
            fail($sformatf(
                 "int release %0d tag %h, expected %h", i, release_bus.int_tag[i], er.int_tag[i]));
          if (er.fp_valid[i] && release_bus.fp_tag[i] !== er.fp_tag[i])
            fail($sformatf(
                 "fp release %0d tag %h, expected %h", i, release_bus.fp_tag[i], er.fp_tag[i]));
        end
        if (int'(release_bus.int_commits) != er.int_count || int'(release_bus.fp_commits) != er.fp_count)
          fail("commit head counts");
      end
    end else if (release_bus.valid !== 1'b0) begin
      fail("unexpected release");
    end

    // Flush
    for (int t = 0; t < NumThreads; t++) begin
      bit want = exp_flush[t].exists(cyc);
      bit want_all = want && exp_flush[t][cyc].all;
      if (flush_valid[t] !== want || flush_all[t] !== want_all)
        fail($sformatf(
             "flush of thread %0d: %b/%b, expected %b/%b",
             t,
             flush_valid[t],
             flush_all[t],
             want,
             want_all
             ));
      if (flush_bus.valid[t] !== flush_valid[t]) fail("flush_if differs");
      if (want) begin
        if (flush_age[t] !== exp_flush[t][cyc].age) fail("flush age");
        if (flush_pc[t] !== exp_flush[t][cyc].pc)
          fail($sformatf("flush pc %h, expected %h", flush_pc[t], exp_flush[t][cyc].pc));
        if (!want_all && flush_bus.branch_id[t] !== exp_flush[t][cyc].branch.rob_id)
          fail("flush branch id");
      end
    end

    if ($test$plusargs("trace")) begin
      $display(
          "[%0d] commit %b t%0d flush %b/%b rel %h rows %0d/%0d q %0d/%0d hc %0d/%0d skip %b pause %b",
          cyc, commit_valid, commit_thread, flush_valid, flush_all, rob_bus.row_release,
          rows_q[0].size(), rows_q[1].size(), queue_q[0].size(), queue_q[1].size(), col_head[0],
          col_head[1], u_dut.skip, walk_bus.pause);
    end

    // Walk port, and the commit heads after this cycle's release
    check_walk();
    if (exp_release.exists(cyc)) begin
      exp_release_t er = exp_release[cyc];
      commit_heads[er.thread].int_ptr = 8'((int'(commit_heads[er.thread].int_ptr) + er.int_count) % 128);
      commit_heads[er.thread].fp_ptr = 8'((int'(commit_heads[er.thread].fp_ptr) + er.fp_count) % 96);
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (walk_bus.commit_head[t] !== commit_heads[t]) fail($sformatf("commit heads of %0d", t));
    end

    // Rows
    rr = exp_row_release.exists(cyc) ? exp_row_release[cyc] : '0;
    if (rob_bus.row_release !== rr) begin
      fail($sformatf("row release %h, expected %h", rob_bus.row_release, rr));
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (int'(rob_bus.rows_held[t]) != rows_q[t].size()) fail($sformatf("rows held %0d", t));
      if (int'(rob_bus.uops_held[t]) != queue_q[t].size()) fail($sformatf("uops held %0d", t));
    end

    // Oldest uncommitted uop
    if (exp_oldest_valid.exists(cyc)) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (rob_bus.head_valid[t] !== exp_oldest_valid[cyc][t]) fail("oldest valid");
        else if (exp_oldest_valid[cyc][t] && rob_bus.head_age[t] !== exp_oldest_age[cyc][t])
          fail("oldest age");
        if (flush_bus.oldest_valid[t] !== rob_bus.head_valid[t]) fail("oldest on flush_if");
      end
    end

    // Architectural maps
    if (arch_snap.exists(cyc)) begin
      maps_t snap;
      snap = arch_snap[cyc];
      arch_expected = snap;
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_bus.arch_map[t] !== arch_expected[t]) fail($sformatf("arch map %0d", t));
    end

    // Observations
    if (commit_valid != '0 && trap_valid && trap.thread == commit_thread) begin
      seen_trap_at[$countones(commit_valid)] = 1'b1;
    end
    if (trap_valid && commit_valid == '0) seen_trap_at[0] = 1'b1;
    if (flush_bus.invalidate) seen_invalidate = 1'b1;
    if (rob_bus.rows_held[0] + rob_bus.rows_held[1] == RobRows) seen_full = 1'b1;
    commits_total += $countones(commit_valid);

    // Rows come back to the pool
    pool |= rob_bus.row_release;
    exp_commit.delete(cyc);
    exp_trap.delete(cyc);
    exp_release.delete(cyc);
    for (int t = 0; t < NumThreads; t++) exp_flush[t].delete(cyc);
    exp_walk.delete(cyc);
    exp_row_release.delete(cyc);
    exp_invalidate.delete(cyc);
    exp_oldest_valid.delete(cyc);
    exp_oldest_age.delete(cyc);
    arch_snap.delete(cyc);
  endtask

  // ===========================================================================
  // Commit select, from the rules
  // ===========================================================================

  function automatic bit visible_done(Uop u);
    return u.disp_cycle < cyc && u.comp_sent && u.done_vis <= cyc;
  endfunction

  // A register writer that completes on a late or LSQ lane waits for its wakeup
  function automatic bit needs_wake(Uop u);
    return u.late_plan && u.dst_tag.valid;
  endfunction

  function automatic bit visible_woken(Uop u);
    return !needs_wake(u) || (u.wake_sent && u.wake_vis <= cyc);
  endfunction

  function automatic bit visible_resolved(Uop u);
    return !u.needs_res || (u.res_sent && u.res_vis <= cyc);
  endfunction

  // ROB id of position p counted from the thread's head column
  function automatic int position_id(int t, int p);
    int k = (col_head[t] + p) / RobCols;
    if (k >= rows_q[t].size()) return -1;
    return rows_q[t][k] * RobCols + (col_head[t] + p) % RobCols;
  endfunction

  function automatic bit head_live(int t);
    return queue_q[t].size() != 0 && int'(queue_q[t][0].rob_id) == position_id(t, 0);
  endfunction

  task automatic model_commit(input bit pause_now[NumThreads], input bit flush_all_now[NumThreads]);
    bit           ready     [NumThreads];
    bit           skipped   [NumThreads];
    int           t;
    exp_commit_t  ec;
    exp_release_t er;
    int           n;
    bit           trap_now;
    bit           redirect;
    Uop           event_uop;

    // Oldest uncommitted uop as the next cycle shows it
    for (int k = 0; k < NumThreads; k++) begin
      exp_oldest_valid[cyc+1][k] = 1'b0;
      exp_oldest_age[cyc+1][k]   = '0;
      if (head_live(k)) begin
        Uop h = queue_q[k][0];
        exp_oldest_valid[cyc+1][k] = (h.disp_cycle < cyc) && !pending[k] && !flush_all_now[k];
        exp_oldest_age[cyc+1][k]   = h.age;
      end
    end

    // A head on a dead column of a cut row moves to the next row, and the
    // thread commits nothing in that cycle. A cut tail row is never refilled,
    // so it is passed without waiting for a next row.
    for (int k = 0; k < NumThreads; k++) begin
      bit passable;
      passable   = rows_q[k].size() >= 2 || (rows_q[k].size() == 1 && tail_col[k] == RobCols);
      skipped[k] = 1'b0;
      if (!head_live(k) && passable && !flush_all_now[k]) begin
        int row;
        skipped[k] = 1'b1;
        row = rows_q[k].pop_front();
        if (!exp_row_release.exists(cyc + 1)) exp_row_release[cyc+1] = '0;
        exp_row_release[cyc+1][row] = 1'b1;
        col_head[k] = 0;
        seen_skip++;
        if (rows_q[k].size() == 0) seen_tail_skip++;
      end
    end

    for (int k = 0; k < NumThreads; k++) begin
      ready[k] = 1'b0;
      if (head_live(k) && !skipped[k] && !pending[k] && !flush_all_now[k] && !pause_now[k]) begin
        Uop h = queue_q[k][0];
        ready[k] = visible_done(h) && (h.exc || (visible_woken(h) && visible_resolved(h)));
      end
    end
    if (!ready[0] && !ready[1]) return;
    if (ready[0] && ready[1]) begin
      t = !last_thread;
      seen_alternations++;
    end else begin
      t = ready[1];
    end
    last_thread = t;
    if (walk_busy && t != walk_thread) seen_walk_other_commit++;

    ec.valid = '0;
    ec.thread = thread_t'(t);
    er = '{
        thread: thread_t'(t),
        int_valid: '0,
        int_tag: '0,
        fp_valid: '0,
        fp_tag: '0,
        int_count: 0,
        fp_count: 0
    };
    n = 0;
    trap_now = 1'b0;
    redirect = 1'b0;
    while (n < CommitWidth && n < queue_q[t].size()) begin
      Uop u = queue_q[t][n];
      // The window ends at a dead column
      if (int'(u.rob_id) != position_id(t, n)) break;
      if (!visible_done(u)) break;
      if (u.exc) begin
        trap_now  = 1'b1;
        event_uop = u;
        break;
      end
      if (!visible_woken(u) || !visible_resolved(u)) break;

      ec.valid[n] = 1'b1;
      ec.lane[n].rob_id = u.rob_id;
      ec.lane[n].pc = u.pc;
      ec.lane[n].dst.valid = u.dst_tag.valid;
      ec.lane[n].dst.areg = u.dst.areg;
      ec.lane[n].tag = u.dst_tag.tag;
      ec.lane[n].store = u.fu inside {FuStore, FuAmo};
      ec.lane[n].load = u.fu == FuLoad;

      // Release of the architectural map's previous tag, one write at a time
      if (u.dst_tag.valid) begin
        int idx = areg_index(u.dst.areg);
        ptag_t prev = arch[t][idx];
        if (u.dst.areg.fp) begin
          er.fp_valid[n] = 1'b1;
          er.fp_tag[n]   = prev;
          er.fp_count++;
        end else begin
          er.int_valid[n] = 1'b1;
          er.int_tag[n]   = prev;
          er.int_count++;
        end
        for (int j = 0; j < n; j++) begin
          if (ec.valid[j] && ec.lane[j].dst.valid && ec.lane[j].dst.areg == u.dst.areg)
            seen_bypass = 1'b1;
        end
        arch[t][idx] = u.dst_tag.tag;
      end
      n++;
      if (is_serializing(u.fu)) begin
        redirect  = 1'b1;
        event_uop = u;
        break;
      end

      // A mispredicted branch ends the group, its flush was taken at resolution
      if (u.needs_res && u.mp_plan) break;
    end

    if (n != 0) begin
      longint when;
      exp_commit[cyc+1] = ec;
      if (er.int_count + er.fp_count != 0) exp_release[cyc+1] = er;
      when = cyc + 1;
      arch_snap[when] = arch;
    end
    if (trap_now) begin
      exp_trap[cyc+1] = '{
          thread: thread_t'(t),
          pc: event_uop.pc,
          cause: event_uop.cause,
          tval: event_uop.tval
      };
      exp_flush[t][cyc+1] = '{all: 1'b1, age: '0, pc: '0, branch: null};
    end
    if (redirect) begin
      pc_t target;
      target = event_uop.pc + (event_uop.rvc ? 2 : 4);
      seen_serial_flush = 1'b1;
      if (event_uop.rvc) seen_serial_rvc = 1'b1;
      exp_flush[t][cyc+1] = '{all: 1'b1, age: '0, pc: target, branch: null};
      if (event_uop.fu == FuSys && event_uop.op inside {OpSysFenceI, OpSysSfenceVma}) begin
        exp_invalidate[cyc+1] = 1'b1;
      end
    end
    if (trap_now || redirect) pending[t] = 1'b1;

    // Retire the group; a row goes back when its column 3 commits
    for (int i = 0; i < n; i++) begin
      Uop u = queue_q[t].pop_front();
      col_head[t] = (int'(u.rob_id[RobColWidth-1:0]) + 1) % RobCols;
      if (u.rob_id[RobColWidth-1:0] == 2'd3) begin
        int row = rows_q[t].pop_front();
        if (row != int'(u.rob_id[RobIdWidth-1:RobColWidth])) fail("model row order");
        if (!exp_row_release.exists(cyc + 1)) exp_row_release[cyc+1] = '0;
        exp_row_release[cyc+1][row] = 1'b1;
      end
    end
  endtask

  // ===========================================================================
  // Flush of a thread in the model
  // ===========================================================================

  Uop stray_q[$];

  task automatic model_flush(int t);
    if (!exp_row_release.exists(cyc + 1)) exp_row_release[cyc+1] = '0;
    for (int i = 0; i < rows_q[t].size(); i++) exp_row_release[cyc+1][rows_q[t][i]] = 1'b1;
    for (int i = 0; i < queue_q[t].size(); i++) stray_q.push_back(queue_q[t][i]);
    rows_q[t].delete();
    queue_q[t].delete();
    tail_col[t] = RobCols;
    col_head[t] = 0;
    pending[t]  = 1'b0;
  endtask

  // Partial flush: the uops after the branch go, and the rows after its row
  task automatic model_cut(int t, Uop b);
    int brow = int'(b.rob_id[RobIdWidth-1:RobColWidth]);
    int bcol = int'(b.rob_id[RobColWidth-1:0]);
    int keep_rows;
    while (queue_q[t].size() != 0 && age_younger(
        queue_q[t][queue_q[t].size()-1].age, b.age
    )) begin
      stray_q.push_back(queue_q[t].pop_back());
    end
    keep_rows = 0;
    for (int i = 0; i < rows_q[t].size(); i++) begin
      if (rows_q[t][i] == brow) keep_rows = i + 1;
    end
    if (!exp_row_release.exists(cyc + 1)) exp_row_release[cyc+1] = '0;
    while (rows_q[t].size() > keep_rows) begin
      exp_row_release[cyc+1][rows_q[t].pop_back()] = 1'b1;
    end
    tail_col[t] = RobCols;
    seen_partial++;
  endtask

  // ===========================================================================
  // Walk port
  // ===========================================================================

  // Expected groups from the head up to the branch, six positions a cycle,
  // dead columns of cut rows counted as positions
  task automatic plan_walk(int t, Uop b, longint first);
    int p = 0;
    int j = 0;
    int g = 0;
    bit last = 1'b0;
    for (longint c = first - 1; exp_walk.exists(c); c++) exp_walk.delete(c);
    while (!last) begin
      exp_walk_t w;
      w.thread = thread_t'(t);
      w.done   = 1'b0;
      for (int i = 0; i < WalkWidth; i++) begin
        int id;
        w.lane[i] = null;
        w.id[i]   = '0;
        if (last) continue;
        id = position_id(t, p);
        p++;
        if (id < 0) begin
          fail("walk runs past the list");
          last = 1'b1;
          continue;
        end
        if (j < queue_q[t].size() && int'(queue_q[t][j].rob_id) == id) begin
          w.lane[i] = queue_q[t][j];
          j++;
        end
        if (id == int'(b.rob_id)) last = 1'b1;
      end
      w.done = last;
      exp_walk[first+g] = w;
      g++;
    end
    walk_done_cycle = first + g - 1;
  endtask

  task automatic check_walk();
    exp_walk_t w;
    logic [CkptsPerThread-1:0] keep;
    if (!exp_walk.exists(cyc)) begin
      if (walk_bus.lane_valid !== '0 || walk_bus.done !== 1'b0) fail("unexpected walk lanes");
      return;
    end
    w = exp_walk[cyc];
    keep = '0;
    seen_walk_groups++;
    for (int i = 0; i < WalkWidth; i++) begin
      Uop u = w.lane[i];
      if (walk_bus.lane_valid[i] !== (u != null)) begin
        fail($sformatf("walk lane %0d valid %b", i, walk_bus.lane_valid[i]));
      end else if (u != null) begin
        map_write_t want;
        want = '{valid: u.dst_tag.valid, areg: u.dst.areg, tag: u.dst_tag.tag};
        if (walk_bus.lane[i].valid !== want.valid || (want.valid && walk_bus.lane[i] !== want))
          fail($sformatf("walk lane %0d %h, expected %h", i, walk_bus.lane[i], want));
        // Unresolved as the entries were read, in the previous cycle
        if (u.needs_res && u.ckpt.valid && !(u.res_sent && u.res_vis <= cyc - 1)) begin
          keep[u.ckpt.id] = 1'b1;
        end
      end
    end
    if (walk_bus.done !== w.done) fail("walk done");
    if (walk_bus.keep !== keep) fail($sformatf("walk keep %h, expected %h", walk_bus.keep, keep));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic Uop make_uop(int t, fu_e fu, op_t op, areg_ref_t dst, bit exc, bit mp, bit rvc,
                                  int latency, bit late_plan, int wake_delay);
    Uop u = new();
    u.serial = serial_count++;
    u.thread = thread_t'(t);
    u.age = next_age[t];
    next_age[t] = next_age[t] + 1;
    u.pc = next_pc[t];
    u.rvc = rvc;
    next_pc[t] = next_pc[t] + (rvc ? 2 : 4);
    u.fu = fu;
    u.op = op;
    u.dst = dst;
    u.dst_tag.valid = is_renamed(dst);
    u.dst_tag.tag.fp = dst.areg.fp;
    u.dst_tag.tag.idx = preg_idx_t'($urandom);
    u.comp_plan = cyc + latency;
    u.late_plan = late_plan;
    u.wake_plan = cyc + wake_delay;
    u.exc_plan = exc;
    u.cause = cause_t'($urandom);
    u.tval = {$urandom, $urandom};
    u.needs_res = fu inside {FuBr, FuJalr};
    u.res_plan = cyc + latency + 1;
    u.mp_plan = mp;
    u.target = pc_t'({$urandom, $urandom}) & ~pc_t'(1);
    u.poison = ($urandom_range(99) < 10) ? poison_t'(1 << $urandom_range(15)) : '0;
    u.ckpt = '{valid: u.needs_res && $urandom_range(1), id: ckpt_id_t'($urandom), exit: '0};
    return u;
  endfunction

  function automatic bundle_t random_bundle(int t);
    bundle_t b;
    b.thread = thread_t'(t);
    b.count  = $urandom_range(BundleWidth, 1);
    for (int i = 0; i < BundleWidth; i++) begin
      int pick = $urandom_range(999);
      b.op[i]  = '0;
      b.rvc[i] = $urandom_range(3) == 0;
      if (pick < knob_serial) begin
        case ($urandom_range(
            3
        ))
          0: b.fu[i] = FuCsr;
          1: b.fu[i] = FuAmo;
          default: begin
            b.fu[i] = FuSys;
            b.op[i] = op_t'($urandom_range(2));
          end
        endcase
      end else if (pick < 450) b.fu[i] = FuAlu;
      else if (pick < 550) b.fu[i] = FuLoad;
      else if (pick < 630) b.fu[i] = FuStore;
      else if (pick < 760) b.fu[i] = FuBr;
      else if (pick < 790) b.fu[i] = FuJal;
      else if (pick < 820) b.fu[i] = FuJalr;
      else if (pick < 900) b.fu[i] = FuFpu;
      else if (pick < 940) b.fu[i] = FuMul;
      else if (pick < 970) b.fu[i] = FuDiv;
      else b.fu[i] = FuFdiv;
      b.dst[i].valid = !(b.fu[i] inside {FuStore, FuBr}) && $urandom_range(9) != 0;
      b.dst[i].areg.fp = (b.fu[i] inside {FuFpu, FuFdiv}) && $urandom_range(3) != 0;
      b.dst[i].areg.num = 5'($urandom_range(b.dst[i].areg.fp ? 31 : 7));
      b.exc[i] = $urandom_range(999) < knob_exception;
      b.mp[i] = $urandom_range(99) < knob_mispredict;
      b.latency[i] = knob_min_lat + $urandom_range(12);
      b.late[i] = b.fu[i] inside {FuDiv, FuFdiv, FuAmo}
          || (b.fu[i] == FuLoad && $urandom_range(99) < knob_miss);
      b.wake_delay[i] = 7 + $urandom_range(30);
      if (b.late[i]) b.latency[i] += $urandom_range(30);
    end
    return b;
  endfunction

  // Rows for n more uops of thread t, under its cap and from the pool
  function automatic int rows_needed(int t, int n);
    int room = RobCols - tail_col[t];
    if (n <= room) return 0;
    return (n - room + RobCols - 1) / RobCols;
  endfunction

  function automatic int take_row();
    int start = $urandom_range(RobRows - 1);
    for (int k = 0; k < RobRows; k++) begin
      int r = (start + k) % RobRows;
      if (pool[r]) begin
        pool[r] = 1'b0;
        return r;
      end
    end
    return -1;
  endfunction

  task automatic drive_dispatch(bit flush_now[NumThreads], bit first_cycle);
    bundle_t b;
    int      t;
    int      need;
    int      new_count;
    bit      have;
    int      saved_tail;

    rob_bus.valid = 1'b0;
    rob_bus.thread = '0;
    rob_bus.lane_valid = '0;
    rob_bus.entry = '0;
    rob_bus.new_row_valid = '0;
    rob_bus.new_row = '0;

    have = 1'b0;
    if (directed_q.size() != 0) begin
      b = directed_q[0];
      t = b.thread;
      need = rows_needed(t, b.count);
      if (!flush_now[t] && pool_count() >= need && rows_q[t].size() + need <= cap_rows[t]) begin
        void'(directed_q.pop_front());
        have = 1'b1;
      end
    end else if (first_cycle || $urandom_range(99) < knob_dispatch) begin
      t = $urandom_range(1);
      if (!knob_enable[t]) t = 1 - t;
      if (knob_enable[t]) begin
        b = random_bundle(t);
        // Shrink the bundle to what the rows allow
        while (b.count > 0) begin
          need = rows_needed(t, b.count);
          if (pool_count() >= need && rows_q[t].size() + need <= cap_rows[t]) break;
          b.count--;
        end
        have = b.count > 0;
      end
    end
    if (!have) return;

    // The model's own disp does not dispatch into a flush, except as a stray,
    // which takes new rows that come back next cycle
    if (flush_now[t] && $urandom_range(99) >= knob_stray) return;
    saved_tail = tail_col[t];
    if (flush_now[t]) tail_col[t] = RobCols;

    rob_bus.valid = 1'b1;
    rob_bus.thread = thread_t'(t);
    new_count = 0;
    for (int i = 0; i < b.count; i++) begin
      Uop u = make_uop(t, b.fu[i], b.op[i], b.dst[i], b.exc[i], b.mp[i], b.rvc[i], b.latency[i],
                       b.late[i], b.wake_delay[i]);
      if (tail_col[t] == RobCols) begin
        int r = take_row();
        rob_bus.new_row_valid[new_count] = 1'b1;
        rob_bus.new_row[new_count] = RobRowWidth'(r);
        new_count++;
        tail_col[t] = 0;
        if (flush_now[t]) begin
          if (!exp_row_release.exists(cyc + 1)) exp_row_release[cyc+1] = '0;
          exp_row_release[cyc+1][r] = 1'b1;
        end else begin
          rows_q[t].push_back(r);
        end
      end
      u.rob_id = {
        rows_last(t, flush_now[t], rob_bus.new_row, new_count), RobColWidth'(tail_col[t])
      };
      tail_col[t]++;
      u.disp_cycle = cyc;
      rob_bus.lane_valid[i] = 1'b1;
      rob_bus.entry[i].rob_id = u.rob_id;
      rob_bus.entry[i].age = u.age;
      rob_bus.entry[i].pc = u.pc;
      rob_bus.entry[i].rvc = u.rvc;
      rob_bus.entry[i].fu = u.fu;
      rob_bus.entry[i].op = u.op;
      rob_bus.entry[i].dst = u.dst;
      rob_bus.entry[i].dst_tag = u.dst_tag;
      rob_bus.entry[i].prev_tag = '0;
      rob_bus.entry[i].ckpt = u.ckpt;
      rob_bus.entry[i].trace = 1'b0;
      if (!flush_now[t]) queue_q[t].push_back(u);
    end
    if (flush_now[t]) tail_col[t] = saved_tail;
  endtask

  // Row of the tail: the last new row of this cycle, else the thread's last row
  function automatic int rows_last(int t, bit flush_now, logic [1:0][RobRowWidth-1:0] new_row,
                                   int new_count);
    if (flush_now) return int'(new_row[new_count-1]);
    return rows_q[t][rows_q[t].size()-1];
  endfunction

  task automatic drive_completions(bit flush_now[NumThreads], bit flush_all_now[NumThreads]);
    int lane = 0;
    int late_lane = NumIssuePorts;
    poison_t cancel;
    cancel = ($urandom_range(99) < knob_cancel) ? poison_t'($urandom) : '0;
    poison_bus.cancel = cancel;
    poison_bus.clear = '0;
    comp_valid = '0;
    comp = '0;

    // Strays of a squashed thread in its flush cycle are ignored
    if ((flush_now[0] || flush_now[1]) && $urandom_range(99) < knob_stray) begin
      foreach (stray_q[i]) begin
        if (lane < 2 && !stray_q[i].comp_sent) begin
          comp_valid[lane] = 1'b1;
          comp[lane].thread = stray_q[i].thread;
          comp[lane].rob_id = stray_q[i].rob_id;
          comp[lane].exception = 1'b1;
          lane++;
        end
      end
    end

    // Interleave the threads so that both make progress
    for (int i = 0; i < 256; i++) begin
      for (int k = 0; k < NumThreads; k++) begin
        Uop u;
        if (i >= queue_q[k].size()) continue;
        u = queue_q[k][i];
        if ((u.late_plan ? late_lane < NumCompLanes : lane < NumIssuePorts) && !u.comp_sent
            && cyc >= u.comp_plan && cyc >= u.disp_cycle + 3 && $urandom_range(
                99
            ) < knob_complete) begin
          int l;
          if (u.late_plan) begin
            l = late_lane;
            late_lane++;
          end else begin
            l = lane;
            lane++;
          end
          comp_valid[l] = 1'b1;
          comp[l].thread = u.thread;
          comp[l].rob_id = u.rob_id;
          comp[l].poison = u.poison;
          comp[l].exception = u.exc_plan;
          comp[l].cause = u.cause;
          comp[l].tval = u.tval;
          if ((u.poison & cancel) != '0) begin
            // Dropped: the uop reissues and reports again without the bit
            u.poison = '0;
            u.comp_plan = cyc + 4;
          end else if (!flush_all_now[k]) begin
            u.comp_sent = 1'b1;
            u.done_vis = cyc + 2;
            u.exc = u.exc_plan;
          end
        end
      end
    end
  endtask

  // Late wakeups come in either order with their completions. One of a uop
  // squashed in this cycle is ignored, and none comes for a uop whose
  // completion a cancel may still drop.
  task automatic drive_wakes(bit flush_now[NumThreads], bit flush_all_now[NumThreads]);
    int lane = 0;
    late_valid = '0;
    late = '0;

    if ((flush_now[0] || flush_now[1]) && $urandom_range(99) < knob_stray) begin
      foreach (stray_q[i]) begin
        if (lane < NumLateLanes && needs_wake(stray_q[i]) && !stray_q[i].wake_sent) begin
          late_valid[lane] = 1'b1;
          late[lane] = '{thread: stray_q[i].thread, tag: stray_q[i].dst_tag.tag, age: stray_q[i].age};
          lane++;
        end
      end
    end

    for (int i = 0; i < 256; i++) begin
      for (int k = 0; k < NumThreads; k++) begin
        Uop u;
        if (i >= queue_q[k].size() || lane >= NumLateLanes) continue;
        u = queue_q[k][i];
        if (needs_wake(u) && !u.wake_sent && (u.poison == '0 || u.comp_sent) && cyc >= u.wake_plan
            && cyc >= u.disp_cycle + 7 && $urandom_range(99) < knob_complete) begin
          late_valid[lane] = 1'b1;
          late[lane] = '{thread: u.thread, tag: u.dst_tag.tag, age: u.age};
          lane++;
          if (!flush_all_now[k]) begin
            u.wake_sent = 1'b1;
            u.wake_vis  = cyc + 2;
            if (u.comp_sent) seen_comp_first++;
            else seen_wake_first++;
            if (u.comp_sent && cyc - u.done_vis >= 100) seen_long_wait++;
          end
        end
      end
    end
  endtask

  task automatic drive_resolutions(bit flush_now[NumThreads], bit flush_all_now[NumThreads]);
    resolve_lane.valid = '0;
    resolve_lane.res   = '0;
    for (int k = 0; k < NumThreads; k++) begin
      // A resolution of a uop squashed in this cycle is ignored
      if (flush_now[k] && !flush_all_now[k] && $urandom_range(99) < knob_stray) begin
        foreach (stray_q[i]) begin
          Uop u = stray_q[i];
          if (u.thread == k && u.needs_res && !u.res_sent) begin
            resolve_lane.valid[k] = 1'b1;
            resolve_lane.res[k].rob_id = u.rob_id;
            resolve_lane.res[k].age = u.age;
            resolve_lane.res[k].ckpt = u.ckpt;
            resolve_lane.res[k].mispredict = 1'b1;
            resolve_lane.res[k].target = u.target;
            break;
          end
        end
        if (resolve_lane.valid[k]) continue;
      end
      for (int i = 0; i < queue_q[k].size(); i++) begin
        Uop u = queue_q[k][i];
        if (u.needs_res && !u.res_sent && cyc >= u.res_plan && cyc >= u.disp_cycle + 4
            && $urandom_range(
                99
            ) < knob_resolve) begin
          resolve_lane.valid[k] = 1'b1;
          resolve_lane.res[k].rob_id = u.rob_id;
          resolve_lane.res[k].age = u.age;
          resolve_lane.res[k].ckpt = u.ckpt;
          resolve_lane.res[k].mispredict = u.mp_plan;
          resolve_lane.res[k].taken = u.mp_plan;
          resolve_lane.res[k].target = u.target;
          if (!flush_all_now[k]) begin
            u.res_sent = 1'b1;
            u.res_vis  = cyc + 2;
            if (flush_now[k]) seen_older_in_flush++;
            if (u.mp_plan) take_mispredict(k, u);
          end
          break;
        end
      end
    end
  endtask

  // An accepted mispredict flushes the younger uops next cycle, unless a full
  // flush of the thread is due then; a walk may recover it
  task automatic take_mispredict(int k, Uop u);
    if (exp_flush[k].exists(cyc + 1) && exp_flush[k][cyc+1].all) return;
    exp_flush[k][cyc+1]   = '{all: 1'b0, age: u.age + 1, pc: u.target, branch: u};
    seen_mispredict_flush = 1'b1;
    if (walk_busy && walk_thread == k) begin
      // An older branch restarts the walk, and the pause holds to its end
      walk_start_now = 1'b1;
      walk_branch = u;
      walk_done_cycle = cyc + 1000;
      seen_walk_restart++;
    end else if (!walk_busy && $urandom_range(99) < knob_walk) begin
      walk_busy = 1'b1;
      walk_thread = k;
      walk_start_now = 1'b1;
      walk_branch = u;
      walk_done_cycle = cyc + 1000;
      seen_walks++;
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit run_traffic;

  always @(posedge clk) cyc <= cyc + 1;

  always @(negedge clk) begin
    bit flush_now[NumThreads];
    bit flush_all_now[NumThreads];
    Uop flush_branch[NumThreads];
    bit first_cycle;
    bit pause_now[NumThreads];
    if (cyc > Watchdog) begin
      $display("FAIL tb_dsc_rob: watchdog after %0d cycles in %s", cyc, test_name);
      errors++;
      $finish;
    end
    for (int t = 0; t < NumThreads; t++) begin
      flush_now[t] = rst_n && exp_flush[t].exists(cyc);
      flush_all_now[t] = flush_now[t] && exp_flush[t][cyc].all;
      flush_branch[t] = flush_now[t] ? exp_flush[t][cyc].branch : null;
    end
    check_outputs();

    // Reset requests take effect here, so that the model and the unit agree
    first_cycle = (reset_cycles == 0) && !rst_n;
    rst_n = (reset_cycles == 0);
    if (reset_cycles > 0) reset_cycles--;
    if (!rst_n) begin
      flush_now = '{1'b0, 1'b0};
      flush_all_now = '{1'b0, 1'b0};
    end

    // Walk: start the cycle after the mispredict, commit paused to its end.
    // The first group shows two cycles after the start.
    if (walk_busy && cyc > walk_done_cycle) walk_busy = 1'b0;
    walk_bus.start  = 1'b0;
    walk_bus.thread = '0;
    walk_bus.last   = '0;
    if (rst_n && walk_start_now) begin
      walk_bus.start  = 1'b1;
      walk_bus.thread = thread_t'(walk_thread);
      walk_bus.last   = walk_branch.rob_id;
      plan_walk(walk_thread, walk_branch, cyc + 2);
      walk_start_now = 1'b0;
    end
    for (int t = 0; t < NumThreads; t++) begin
      pause_now[t] = ($urandom_range(99) < knob_pause) || (walk_busy && walk_thread == t);
      walk_bus.pause[t] = pause_now[t];
    end
    if (rst_n) model_commit(pause_now, flush_all_now);
    stray_q.delete();
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_all_now[t]) model_flush(t);
      else if (flush_now[t]) model_cut(t, flush_branch[t]);
    end

    if (run_traffic && rst_n) begin
      drive_dispatch(flush_now, first_cycle);
      if (first_cycle && rob_bus.valid) seen_first_dispatch++;
      drive_completions(flush_now, flush_all_now);
      drive_wakes(flush_now, flush_all_now);
      drive_resolutions(flush_now, flush_all_now);
    end else begin
      rob_bus.valid = 1'b0;
      rob_bus.lane_valid = '0;
      rob_bus.new_row_valid = '0;
      comp_valid = '0;
      late_valid = '0;
      resolve_lane.valid = '0;
      poison_bus.cancel = '0;
    end

    // A partial flush hands the squashed ages out again, as dispatch does
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_now[t] && !flush_all_now[t]) next_age[t] = flush_branch[t].age + 1;
    end
    if (!rst_n) reset_model();
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    run_traffic   = 1'b1;
    knob_dispatch = 0;
    while ((queue_q[0].size() != 0 || queue_q[1].size() != 0 || pending[0] || pending[1]
            || directed_q.size() != 0 || exp_flush[0].size() != 0 || exp_flush[1].size() != 0
            || walk_busy) && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(6);
    if (guard >= 4000) fail("drain did not finish");
  endtask

  task automatic set_defaults();
    knob_dispatch   = 60;
    knob_complete   = 50;
    knob_exception  = 4;
    knob_mispredict = 6;
    knob_serial     = 8;
    knob_cancel     = 5;
    knob_pause      = 0;
    knob_stray      = 0;
    knob_walk       = 0;
    knob_resolve    = 60;
    knob_miss       = 30;
    knob_min_lat    = 3;
    cap_rows[0]     = RobRows;
    cap_rows[1]     = RobRows;
    knob_enable[0]  = 1'b1;
    knob_enable[1]  = 1'b1;
  endtask

  function automatic bundle_t alu_bundle(int t, int count);
    bundle_t b;
    b.thread = thread_t'(t);
    b.count  = count;
    for (int i = 0; i < BundleWidth; i++) begin
      b.fu[i] = FuAlu;
      b.op[i] = '0;
      b.dst[i] = '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(i + 1)}};
      b.exc[i] = 1'b0;
      b.mp[i] = 1'b0;
      b.rvc[i] = 1'b0;
      b.latency[i] = 3;
      b.late[i] = 1'b0;
      b.wake_delay[i] = 7;
    end
    return b;
  endfunction

  // Reset with traffic flowing, then a dispatch in the first cycle after
  task automatic reset_mid_traffic();
    reset_cycles = 3;
    wait_cycles(4);
  endtask

  task automatic test_random(string name, int cycles);
    test_name   = name;
    run_traffic = 1'b1;
    wait_cycles(cycles);
    drain();
  endtask

  task automatic test_trap_positions();
    test_name = "trap at every group position";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    for (int pos = 0; pos < CommitWidth; pos++) begin
      for (int t = 0; t < NumThreads; t++) begin
        bundle_t b = alu_bundle(t, BundleWidth);
        b.exc[pos] = 1'b1;
        for (int i = 0; i < BundleWidth; i++) b.latency[i] = 5;
        drain();
        directed_q.push_back(b);
        drain();
      end
    end
  endtask

  task automatic test_bypass();
    bundle_t b;
    test_name = "release bypass inside a group";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    drain();
    b = alu_bundle(0, BundleWidth);
    b.dst[1].areg.num = 5'd1;
    b.dst[3].areg.num = 5'd1;
    b.fu[4] = FuFpu;
    b.fu[5] = FuFpu;
    b.dst[4].areg = '{fp: 1'b1, num: 5'd3};
    b.dst[5].areg = '{fp: 1'b1, num: 5'd3};
    for (int i = 0; i < BundleWidth; i++) b.latency[i] = 4;
    directed_q.push_back(b);
    drain();
  endtask

  task automatic test_serial();
    bundle_t b;
    test_name = "serializing uop flush";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    for (int variant = 0; variant < 4; variant++) begin
      drain();
      b = alu_bundle(variant % 2, BundleWidth);
      b.fu[2] = (variant == 0) ? FuCsr : FuSys;
      b.op[2] = (variant == 2) ? OpSysFenceI : (variant == 3) ? OpSysSfenceVma : OpSysFence;
      b.rvc[2] = variant == 1;
      directed_q.push_back(b);
      directed_q.push_back(alu_bundle(variant % 2, 4));
      drain();
    end
  endtask

  // Mispredicts at each position: the younger uops and rows go in cycle 1,
  // older uops keep committing
  task automatic test_partial();
    bundle_t b;
    test_name = "partial flush at resolution";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    for (int pos = 0; pos < BundleWidth; pos++) begin
      drain();
      b = alu_bundle(pos % 2, BundleWidth);
      b.fu[pos] = FuBr;
      b.dst[pos].valid = 1'b0;
      b.mp[pos] = 1'b1;
      b.latency[pos] = 6;
      directed_q.push_back(alu_bundle(pos % 2, 3));
      directed_q.push_back(b);
      directed_q.push_back(alu_bundle(pos % 2, 6));
      directed_q.push_back(alu_bundle(pos % 2, 5));
      drain();
    end
  endtask

  // A cut tail row returns once the head passes its dead columns, while its
  // thread dispatches nothing more
  task automatic test_cut_tail();
    bundle_t b;
    int seen_start;
    test_name = "cut tail row released without a next row";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    knob_resolve  = 100;
    seen_start    = seen_tail_skip;
    for (int pos = 0; pos < RobCols - 1; pos++) begin
      drain();
      b = alu_bundle(pos % 2, RobCols + 1);
      b.fu[pos] = FuBr;
      b.dst[pos].valid = 1'b0;
      b.mp[pos] = 1'b1;
      b.latency[pos] = 4;
      b.fu[RobCols-1] = FuLoad;
      directed_q.push_back(b);
      drain();
    end
    if (seen_tail_skip - seen_start < RobCols - 1) fail("cut tail row not passed");
  endtask

  // Two mispredicts: the younger resolves first, the older in its flush cycle
  task automatic test_older_in_flush();
    bundle_t b;
    int seen_start;
    test_name = "older resolution in the flush cycle";
    set_defaults();
    knob_cancel = 0;
    knob_complete = 100;
    knob_resolve = 100;
    seen_start = seen_older_in_flush;
    for (int pos = 0; pos < 4; pos++) begin
      drain();
      b = alu_bundle(pos % 2, BundleWidth);
      b.fu[pos] = FuBr;
      b.dst[pos].valid = 1'b0;
      b.mp[pos] = 1'b1;
      b.latency[pos] = 8;
      b.fu[pos+2] = FuBr;
      b.dst[pos+2].valid = 1'b0;
      b.mp[pos+2] = 1'b1;
      b.latency[pos+2] = 7;
      directed_q.push_back(b);
      directed_q.push_back(alu_bundle(pos % 2, 6));
      drain();
    end
    if (seen_older_in_flush - seen_start < 4) fail("older resolution in the flush cycle not seen");
  endtask

  // Walks of growing length, with the other thread running
  task automatic test_walk();
    bundle_t b;
    test_name = "walk read-out";
    set_defaults();
    knob_cancel     = 0;
    knob_complete   = 100;
    knob_walk       = 100;
    knob_mispredict = 0;
    knob_serial     = 0;
    knob_exception  = 0;
    for (int len = 1; len < 9; len++) begin
      drain();
      knob_complete = 0;
      for (int k = 0; k < len; k++) directed_q.push_back(alu_bundle(0, BundleWidth));
      b = alu_bundle(0, BundleWidth);
      b.fu[len%BundleWidth] = FuBr;
      b.dst[len%BundleWidth].valid = 1'b0;
      b.mp[len%BundleWidth] = 1'b1;
      b.latency[len%BundleWidth] = 3;
      directed_q.push_back(b);
      directed_q.push_back(alu_bundle(0, 4));
      for (int k = 0; k < 4; k++) directed_q.push_back(alu_bundle(1, BundleWidth));
      wait_cycles(12);
      knob_complete = 100;
      drain();
    end
  endtask

  // A divide and a missed load complete long before their wakeups, and hold
  // every younger uop of their thread until then
  task automatic test_late_wait();
    bundle_t b;
    int seen_start;
    test_name = "completion long before the late wakeup";
    set_defaults();
    knob_cancel   = 0;
    knob_complete = 100;
    seen_start    = seen_long_wait;
    for (int variant = 0; variant < 4; variant++) begin
      drain();
      b = alu_bundle(variant % 2, BundleWidth);
      b.fu[variant] = (variant < 2) ? FuDiv : FuLoad;
      b.late[variant] = 1'b1;
      b.latency[variant] = 3;
      b.wake_delay[variant] = 300;
      directed_q.push_back(b);
      directed_q.push_back(alu_bundle(variant % 2, BundleWidth));
      directed_q.push_back(alu_bundle(1 - variant % 2, BundleWidth));
      drain();
    end
    if (seen_long_wait - seen_start < 4) fail("completion before a late wakeup not seen");
  endtask

  task automatic test_alternation();
    test_name = "commit alternation";
    set_defaults();
    knob_cancel = 0;
    knob_complete = 100;
    knob_serial = 0;
    knob_exception = 0;
    knob_mispredict = 0;
    drain();
    seen_alternations = 0;
    knob_complete = 0;
    for (int k = 0; k < 20; k++) begin
      directed_q.push_back(alu_bundle(0, BundleWidth));
      directed_q.push_back(alu_bundle(1, BundleWidth));
    end
    wait_cycles(60);
    knob_complete = 100;
    drain();
    if (seen_alternations < 10)
      fail($sformatf("both threads ready only %0d times", seen_alternations));
  endtask

  task automatic test_full();
    test_name = "full ROB with partial rows";
    set_defaults();
    knob_dispatch = 100;
    knob_complete = 3;
    knob_serial = 0;
    knob_exception = 0;
    knob_mispredict = 0;
    run_traffic = 1'b1;
    seen_full = 1'b0;
    wait_cycles(100);
    knob_complete = 30;
    wait_cycles(400);
    drain();
    if (!seen_full) fail("ROB never full");
  endtask

  initial begin
    errors = 0;
    commits_total = 0;
    serial_count = 0;
    run_traffic = 1'b0;
    test_name = "reset";
    for (int t = 0; t < NumThreads; t++) begin
      next_age[t] = age_t'($urandom);
      next_pc[t]  = pc_t'(32'h8000_0000 + t * 32'h0100_0000);
    end
    set_defaults();
    foreach (seen_trap_at[i]) seen_trap_at[i] = 1'b0;
    reset_cycles = 4;
    comp_valid = '0;
    late_valid = '0;
    resolve_lane.valid = '0;
    poison_bus.cancel = '0;
    poison_bus.clear = '0;
    walk_bus.start = 1'b0;
    walk_bus.thread = '0;
    walk_bus.last = '0;
    walk_bus.pause = '0;
    reset_model();
    wait_cycles(6);

    // Directed cases
    test_trap_positions();
    test_bypass();
    test_serial();
    test_partial();
    test_cut_tail();
    test_older_in_flush();
    test_walk();
    test_late_wait();
    test_alternation();
    test_full();

    // Random on fixed seeds, then resets in mid-traffic
    set_defaults();
    test_random("random", 3000);
    set_defaults();
    knob_cap_low();
    test_random("random with caps and pause", 3000);
    set_defaults();
    knob_stray = 50;
    knob_exception = 30;
    knob_serial = 30;
    test_random("random with flushes and strays", 3000);
    set_defaults();
    knob_walk = 40;
    knob_mispredict = 15;
    knob_stray = 30;
    test_random("random with walks", 4000);
    set_defaults();
    knob_walk = 60;
    knob_mispredict = 20;
    knob_cap_low();
    test_random("random with walks, caps and cut rows", 3000);
    set_defaults();
    knob_walk = 40;
    knob_mispredict = 15;
    test_name = "rst_n in mid-traffic";
    run_traffic = 1'b1;
    for (int k = 0; k < 5; k++) begin
      wait_cycles(150 + 37 * k);
      reset_mid_traffic();
    end
    drain();

    // Observations
    for (int i = 0; i < CommitWidth; i++) begin
      if (!seen_trap_at[i]) fail($sformatf("no trap seen at group position %0d", i));
    end
    if (!seen_bypass) fail("release bypass not exercised");
    if (!seen_serial_flush || !seen_serial_rvc) fail("serializing flush not exercised");
    if (!seen_mispredict_flush) fail("mispredict flush not exercised");
    if (seen_partial < 50 || seen_skip < 5)
      fail($sformatf("partial flushes %0d, row skips %0d", seen_partial, seen_skip));
    if (seen_walks < 20 || seen_walk_restart < 1 || seen_walk_other_commit < 20)
      fail($sformatf(
           "walks %0d, restarts %0d, other-thread commits %0d",
           seen_walks,
           seen_walk_restart,
           seen_walk_other_commit
           ));
    if (!seen_invalidate) fail("invalidate not exercised");
    if (seen_first_dispatch < 5) fail("dispatch in the first cycle after reset not exercised");
    if (seen_comp_first < 20 || seen_wake_first < 20)
      fail($sformatf(
           "late wakeups after completion %0d, before completion %0d",
           seen_comp_first,
           seen_wake_first
           ));

    if (errors == 0)
      $display(
          "PASS tb_dsc_rob (%0d cycles, %0d commits, %0d partial flushes, %0d walks, %0d walk groups, %0d restarts, %0d late wakeups after completion, %0d before)",
          cyc,
          commits_total,
          seen_partial,
          seen_walks,
          seen_walk_groups,
          seen_walk_restart,
          seen_comp_first,
          seen_wake_first
      );
    else $display("FAIL tb_dsc_rob: %0d errors, first in the log above", errors);
    $finish;
  end

  task automatic knob_cap_low();
    cap_rows[0] = 6;
    cap_rows[1] = 12;
    knob_pause  = 10;
  endtask

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
