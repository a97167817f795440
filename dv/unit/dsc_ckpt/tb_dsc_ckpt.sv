// =============================================================================
// tb_dsc_ckpt.sv : checkpoint allocation and freeing against a model
// =============================================================================

module tb_dsc_ckpt;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  localparam int WatchdogCycles = 100000;

  // A resolution names a branch whose bundle has left R3, as dispatch lies
  // behind it
  localparam int ResolveAfterRename = 3;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  dsc_bundle_if bundle ();
  dsc_ckpt_if ckpt ();
  dsc_head_if heads ();
  dsc_resolve_if resolve ();
  dsc_resolve_if resolve_lane ();

  // The unit sees each lane registered, after the filter that drops a
  // resolution squashed by the flush of its own cycle
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      resolve.early_valid[t] = rst_n && resolve_lane.valid[t] && !(flush.valid[t] && (flush.all[t]
          || !age_younger(flush.age[t], resolve_lane.res[t].age)));
    end
  end

  assign resolve.early_res = resolve_lane.res;

  always_ff @(posedge clk) begin
    resolve.valid <= resolve.early_valid;
    resolve.res   <= resolve.early_res;
  end
  dsc_flush_if flush ();
  dsc_walk_if walk ();
  dsc_event_if events ();

  dsc_ckpt dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .bundle (bundle),
      .ckpt   (ckpt),
      .heads  (heads),
      .resolve(resolve),
      .flush  (flush),
      .walk   (walk),
      .events (events)
  );


  // Free entries per thread as the unit holds them
  logic [NumThreads-1:0][4:0] free_count;

  for (genvar t = 0; t < NumThreads; t++) begin : g_count
    assign free_count[t] = 5'($countones(~dut.used_q[t]));
  end

  // ===========================================================================
  // Random numbers and failures
  // ===========================================================================


  string test_name = "dsc_ckpt";
  int errors = 0;

  function automatic void fail(string reason);
    if (errors == 0) begin
      $display("FAIL %s: %s", test_name, reason);
    end
    errors++;
  endfunction

  // ===========================================================================
  // Work: trace lines and decode groups
  // ===========================================================================

  class work_item;
    bit is_trace;
    int count;
    int position;
    bundle_lane_t lanes[TraceSlots];
  endclass

  work_item work[NumThreads][$];
  bit line_parity[NumThreads];

  int branch_percent = 20;
  int indirect_percent = 30;

  function automatic bundle_lane_t plain_lane(fu_e fu);
    bundle_lane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.uop.fu = fu;
    lane.uop.pc = pc_t'(rnd());
    if (fu inside {FuAlu, FuJalr} && chance(80)) begin
      lane.uop.dst = '{valid: 1'b1, areg: '{fp: 1'(chance(20)), num: 5'(rnd_range(1, 31))}};
    end
    return lane;
  endfunction

  function automatic work_item new_trace(int t);
    work_item item;
    int branches;
    item = new();
    item.is_trace = 1'b1;
    item.count = rnd_range(1, TraceSlots);
    item.position = 0;
    branches = 0;
    for (int i = 0; i < item.count; i++) begin
      bundle_lane_t lane;
      if (i == item.count - 1 && chance(indirect_percent)) begin
        lane = plain_lane(FuJalr);
        lane.exit_valid = 1'b1;
        lane.exit = 2'd3;
      end else if (branches < TraceMaxBranches && chance(branch_percent)) begin
        lane = plain_lane(FuBr);
        lane.exit_valid = 1'b1;
        lane.exit = 2'(branches);
        branches++;
      end else begin
        lane = plain_lane(FuAlu);
        if (i == item.count - 1) begin
          lane.exit_valid = 1'b1;
          lane.exit = 2'd3;
        end
      end
      lane.slot        = slot_idx_t'(i);
      lane.line        = line_parity[t];
      lane.trace_start = (i == 0);
      lane.trace_end   = (i == item.count - 1);
      lane.last_writer = '0;
      item.lanes[i]    = lane;
    end
    line_parity[t] = !line_parity[t];
    set_last_writers(item);
    return item;
  endfunction

  // Bit k of a slot marks the last write of its register at or before exit k
  function automatic void set_last_writers(work_item item);
    int exit_position[TraceExits];
    for (int k = 0; k < TraceExits; k++) begin
      exit_position[k] = -1;
    end
    for (int i = 0; i < item.count; i++) begin
      if (item.lanes[i].exit_valid) begin
        exit_position[item.lanes[i].exit] = i;
      end
    end
    for (int k = 0; k < TraceExits; k++) begin
      for (int i = 0; i <= exit_position[k]; i++) begin
        bit last;
        last = is_renamed(item.lanes[i].uop.dst);
        for (int j = i + 1; j <= exit_position[k]; j++) begin
          if (is_renamed(
                  item.lanes[j].uop.dst
              ) && item.lanes[j].uop.dst.areg == item.lanes[i].uop.dst.areg) begin
            last = 1'b0;
          end
        end
        item.lanes[i].last_writer[k] = last;
      end
    end
  endfunction

  function automatic work_item new_group();
    work_item item;
    item = new();
    item.is_trace = 1'b0;
    item.count = rnd_range(1, DecodeWidth);
    item.position = 0;
    for (int i = 0; i < item.count; i++) begin
      item.lanes[i] = plain_lane(FuAlu);
    end
    if (chance(60)) begin
      int pick;
      pick = rnd_range(0, 2);
      item.lanes[item.count-1] = plain_lane(pick == 0 ? FuBr : pick == 1 ? FuJalr : FuJal);
    end
    return item;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  // A checkpoint as the model sees it; its id is learnt from the first
  // covered lane that carries it
  class ckpt_obj;
    bit open;
    bit [TraceExits-1:0] pending;
    int id = -1;
    bit trace;
    map_t snap;
    heads_t heads;
    bit slot_valid[TraceSlots];
    areg_t slot_areg[TraceSlots];
    ptag_t slot_tag[TraceSlots];
    bit [TraceExits-1:0] slot_last_writer[TraceSlots];
    int exit_slot[TraceExits];
    age_t age_first;
  endclass

  // Renamed uop as the reorder buffer holds it
  class rob_entry;
    age_t age;
    rob_id_t id;
    map_write_t write;
    bit covered;
    ckpt_ref_t ref_;
    bit resolved;
    bit mispredict;
  endclass

  // Outstanding branch with the checkpoint it names
  class res_item;
    bit mispredict;
    ckpt_ref_t ref_;
    ckpt_obj obj;
    rob_entry entry;
    int renamed;
  endclass

  ckpt_obj live[NumThreads][$];
  ckpt_obj by_id[NumThreads][CkptsPerThread];

  // Checkpoints taken in the last R1, whose maps the next cycle brings
  ckpt_obj snap_due[$];
  int snap_due_index[$];
  ckpt_obj line_ref[NumThreads][2];

  res_item res_pool[NumThreads][$];

  // Repair in its second cycle
  bit repair_second[NumThreads];
  ckpt_obj repair_obj[NumThreads];
  int repair_exit[NumThreads];
  age_t repair_age[NumThreads];

  // Walk: second cycle, waiting for the port, and the port
  bit walk_second[NumThreads];
  bit walk_waiting[NumThreads];

  // Resolution accepted last cycle, which the unit applies this cycle
  ckpt_obj res_obj_q[NumThreads];
  int res_exit_q[NumThreads];
  bit res_mispredict_q[NumThreads];
  res_item walk_branch[NumThreads];
  bit port_active;
  int port_thread;
  int port_served;
  heads_t port_head;

  // Reorder buffer model: uops in program order, commit heads, arch maps
  rob_entry rob_list[NumThreads][$];
  age_t next_age[NumThreads];
  int next_id[NumThreads];
  heads_t commit_heads[NumThreads];
  map_t arch[NumThreads];

  // Walk read-out as the reorder buffer gives it, one cycle after the read
  bit rd_active;
  int rd_thread;
  int rd_index;
  int rd_left;
  bit lane_valid_next[WalkWidth];
  map_write_t lane_next[WalkWidth];
  bit done_next;
  logic [CkptsPerThread-1:0] keep_next;

  function automatic void model_reset();
    for (int t = 0; t < NumThreads; t++) begin
      model_flush(t);
      work[t].delete();
      line_parity[t] = 1'b0;
      commit_heads[t].int_ptr = 8'(rnd_range(0, IntPregsPerThr - 1));
      commit_heads[t].fp_ptr = 8'(rnd_range(0, FpPregsPerThr - 1));
      arch[t] = {NumArchRegs{9'(rnd())}};
      next_age[t] = age_t'(rnd());
    end
    snap_due.delete();
    snap_due_index.delete();
    port_active = 1'b0;
    port_served = 0;
    rd_active   = 1'b0;
    done_next   = 1'b0;
    keep_next   = '0;
    foreach (lane_valid_next[i]) lane_valid_next[i] = 1'b0;
  endfunction

  // Squash every uop younger than age, as a partial flush does
  function automatic void model_cut(int t, age_t age);
    // Dispatch hands the squashed ages out again, so that the ages in flight
    // stay within the compare window
    next_age[t] = age + age_t'(1);
    for (int i = 0; i < rob_list[t].size(); i++) begin
      if (rob_list[t][i].age == age) next_id[t] = (int'(rob_list[t][i].id) + 1) % 256;
    end
    while (rob_list[t].size() != 0 && age_younger(
        rob_list[t][rob_list[t].size()-1].age, age
    )) begin
      void'(rob_list[t].pop_back());
    end
    for (int i = res_pool[t].size() - 1; i >= 0; i--) begin
      if (age_younger(res_pool[t][i].entry.age, age)) res_pool[t].delete(i);
    end
    line_ref[t][0] = null;
    line_ref[t][1] = null;
  endfunction

  function automatic void model_flush(int t);
    live[t].delete();
    for (int c = 0; c < CkptsPerThread; c++) begin
      by_id[t][c] = null;
    end
    line_ref[t][0] = null;
    line_ref[t][1] = null;
    res_pool[t].delete();
    work[t].delete();
    repair_second[t] = 1'b0;
    repair_obj[t] = null;
    walk_second[t] = 1'b0;
    walk_waiting[t] = 1'b0;
    res_obj_q[t] = null;
    rob_list[t].delete();
  endfunction

  function automatic int position(int t, ckpt_obj obj);
    for (int i = 0; i < live[t].size(); i++) begin
      if (live[t][i] == obj) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A checkpoint taken after the repaired one, or a later exit of it
  function automatic bit squashed_by_repair(int t, ckpt_obj obj, int exit);
    if (!repair_second[t] || obj == null) begin
      return 1'b0;
    end
    if (obj == repair_obj[t]) begin
      return exit > repair_exit[t];
    end
    return position(t, obj) > position(t, repair_obj[t]);
  endfunction

  function automatic logic [7:0] advance(logic [7:0] ptr, int step, int share);
    return 8'((int'(ptr) + step) % share);
  endfunction

  function automatic int model_free(int t);
    return CkptsPerThread - live[t].size();
  endfunction

  function automatic void release_obj(int t, ckpt_obj obj);
    for (int i = 0; i < live[t].size(); i++) begin
      if (live[t][i] == obj) begin
        live[t].delete(i);
        break;
      end
    end
    if (obj.id >= 0 && by_id[t][obj.id] == obj) begin
      by_id[t][obj.id] = null;
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  int cycle = 0;
  bit running = 1'b0;
  int reset_left = 0;
  bit after_reset = 1'b0;
  bit in_reset;

  int idle_percent = 15;
  int resolve_percent = 40;
  int mispredict_percent = 0;
  int walk_percent = 0;
  int commit_percent = 50;
  int flush_per_mille = 0;
  bit thread_enable[NumThreads] = '{1'b1, 1'b1};
  bit finish_lines = 1'b0;

  int bundle_thread;
  int lane_count;
  bit flush_thread[NumThreads];
  res_item res_sent[NumThreads];
  bit res_valid[NumThreads];

  longint taken = 0;
  longint refused = 0;
  longint resolved = 0;
  longint out_of_order = 0;
  longint repairs = 0;
  longint walks = 0;
  longint walk_groups = 0;
  longint walk_queued = 0;
  longint restarts = 0;
  longint cut_waiting = 0;
  longint cut_running = 0;
  longint flush_cuts = 0;
  bit cut_walks = 1'b0;
  bit partial_now[NumThreads];
  age_t partial_age[NumThreads];

  function automatic void drive_idle();
    bundle.valid    = 1'b0;
    bundle.thread   = '0;
    bundle.trace    = 1'b0;
    bundle.ctx      = '0;
    bundle.lane     = '0;
    bundle.int_dsts = '0;
    bundle.fp_dsts  = '0;
    ckpt.snap       = {2{map_t'({NumArchRegs{9'(rnd())}})}};
    ckpt.new_tag    = '0;
    for (int t = 0; t < NumThreads; t++) begin
      heads.head[t].int_ptr = 8'(rnd_range(0, IntPregsPerThr - 1));
      heads.head[t].fp_ptr  = 8'(rnd_range(0, FpPregsPerThr - 1));
    end
    resolve_lane.valid = '0;
    resolve_lane.res   = '0;
    flush.valid      = '0;
    flush.all        = '0;
    flush.age        = '0;
    flush.invalidate = 1'b0;
    flush.arch_map   = '0;
  endfunction

  // Commit of a thread that is not paused, up to six uops, never past an
  // unresolved branch and stopping after a mispredicted one
  function automatic void rob_commit();
    for (int t = 0; t < NumThreads; t++) begin
      if (!walk.pause[t] && chance(commit_percent)) begin
        int n = rnd_range(1, CommitWidth);
        while (n > 0 && rob_list[t].size() != 0) begin
          rob_entry e = rob_list[t][0];
          if (e.covered && !e.resolved) break;
          void'(rob_list[t].pop_front());
          n--;
          if (e.write.valid) begin
            if (e.write.areg.fp) begin
              commit_heads[t].fp_ptr = advance(commit_heads[t].fp_ptr, 1, FpPregsPerThr);
            end else begin
              commit_heads[t].int_ptr = advance(commit_heads[t].int_ptr, 1, IntPregsPerThr);
            end
            arch[t][map_index(e.write.areg)] = e.write.tag;
          end
          if (e.mispredict) break;
        end
      end
      walk.commit_head[t] = commit_heads[t];
      flush.arch_map[t]   = arch[t];
    end
  endfunction

  // Walk read-out: lanes read in one cycle are shown in the next
  function automatic void rob_walk_read();
    bit go;
    for (int i = 0; i < WalkWidth; i++) begin
      walk.lane_valid[i] = lane_valid_next[i];
      walk.lane[i] = lane_next[i];
    end
    walk.done = done_next;
    walk.keep = keep_next;
    if (walk.start) begin
      int index = -1;
      rd_thread = int'(walk.thread);
      for (int i = 0; i < rob_list[rd_thread].size(); i++) begin
        if (rob_list[rd_thread][i].id == walk.last && index < 0) index = i;
      end
      if (index < 0) fail($sformatf("cycle %0d: walk of a branch not held", cycle));
      rd_index = 0;
      rd_left = index + 1;
      go = index >= 0;
    end else begin
      go = rd_active && walk.pause[rd_thread] && !flush.valid[rd_thread];
    end
    keep_next = '0;
    for (int i = 0; i < WalkWidth; i++) begin
      lane_valid_next[i] = 1'b0;
      lane_next[i] = '0;
      if (go && i < rd_left) begin
        rob_entry e = rob_list[rd_thread][rd_index+i];
        lane_valid_next[i] = 1'b1;
        lane_next[i] = e.write;
        if (e.covered && e.ref_.valid && !e.resolved) keep_next[e.ref_.id] = 1'b1;
      end
    end
    done_next = go && rd_left <= WalkWidth;
    rd_active = go && !done_next;
    rd_index += WalkWidth;
    rd_left -= WalkWidth;
  endfunction

  function automatic void cycle_inputs();
    drive_idle();
    lane_count = 0;
    for (int t = 0; t < NumThreads; t++) begin
      flush_thread[t] = 1'b0;
      res_valid[t]    = 1'b0;
      while (thread_enable[t] && work[t].size() < 3) begin
        work[t].push_back(chance(60) ? new_trace(t) : new_group());
      end
    end
    if (in_reset) begin
      bundle.valid   = 1'(rnd());
      bundle.lane[0] = plain_lane(FuBr);
      return;
    end

    // Partial flush in cycle 1 of a repair or walk, as the reorder buffer
    // gives it; a full flush at random wins
    for (int t = 0; t < NumThreads; t++) begin
      partial_now[t] = repair_second[t] || walk_second[t];
      partial_age[t] = '0;
      if (partial_now[t]) begin
        partial_age[t] = (repair_second[t] ? repair_age[t] : walk_branch[t].entry.age) + age_t'(1);
        flush.valid[t] = 1'b1;
        flush.age[t]   = partial_age[t];
      end
      if (int'(rnd() % 1000) < flush_per_mille) begin
        flush_thread[t] = 1'b1;
        partial_now[t]  = 1'b0;
        flush.valid[t]  = 1'b1;
        flush.all[t]    = 1'b1;
      end
    end

    rob_commit();
    rob_walk_read();

    // One bundle across at most one line boundary
    bundle_thread = rnd_range(0, NumThreads - 1);
    if (work[bundle_thread].size() == 0) begin
      bundle_thread = 1 - bundle_thread;
    end
    // The reorder buffer holds at most RobEntries uops of a thread
    if ((after_reset || !chance(
            idle_percent
        )) && work[bundle_thread].size() > 0 &&
            rob_list[bundle_thread].size() <= RobEntries - BundleWidth) begin
      work_item item;
      bit crossed;
      int index;
      int position;
      item = work[bundle_thread][0];
      bundle.valid = 1'b1;
      bundle.thread = thread_t'(bundle_thread);
      bundle.trace = item.is_trace;
      if (!item.is_trace) begin
        for (int i = 0; i < item.count; i++) begin
          bundle.lane[i] = item.lanes[i];
        end
        lane_count = item.count;
      end else begin
        crossed  = 1'b0;
        index    = 0;
        position = item.position;
        while (lane_count < BundleWidth && index < work[bundle_thread].size() &&
               work[bundle_thread][index].is_trace) begin
          bundle.lane[lane_count] = work[bundle_thread][index].lanes[position];
          lane_count++;
          position++;
          if (position == work[bundle_thread][index].count) begin
            if (crossed) begin
              break;
            end
            crossed = 1'b1;
            index++;
            position = 0;
          end
        end
      end
      for (int l = 0; l < lane_count; l++) begin
        ckpt.new_tag[l] = '{
            valid: is_renamed(bundle.lane[l].uop.dst),
            tag: '{fp: bundle.lane[l].uop.dst.areg.fp, idx: preg_idx_t'(rnd())}
        };
        if (is_renamed(bundle.lane[l].uop.dst)) begin
          if (bundle.lane[l].uop.dst.areg.fp) begin
            bundle.fp_dsts++;
          end else begin
            bundle.int_dsts++;
          end
        end
      end
    end

    // Resolutions in random order over the outstanding branches
    for (int t = 0; t < NumThreads; t++) begin
      int pick;
      pick = (res_pool[t].size() > 0) ? rnd_range(0, res_pool[t].size() - 1) : 0;
      if (cut_walks) begin
        if (cut_walk_pick(t)) continue;
        if (res_pool[t].size() > 0 && walk_candidate(t, pick)) continue;
      end
      // A branch resolves only after its bundle has left R3
      if (!flush_thread[t] && res_pool[t].size() > 0 && chance(resolve_percent) &&
          cycle - res_pool[t][pick].renamed >= ResolveAfterRename) begin
        if (pick != 0) begin
          out_of_order++;
        end
        res_sent[t]  = res_pool[t][pick];
        res_valid[t] = 1'b1;
        res_pool[t].delete(pick);
        resolve_lane.valid[t]          = 1'b1;
        resolve_lane.res[t].ckpt       = res_sent[t].ref_;
        resolve_lane.res[t].mispredict = res_sent[t].mispredict;
        resolve_lane.res[t].rob_id     = res_sent[t].entry.id;
        resolve_lane.res[t].age        = res_sent[t].entry.age;
      end
    end

    // An idle bundle carries stale lanes, which must take nothing
    if (!bundle.valid) begin
      bundle.thread              = thread_t'(rnd());
      bundle.lane[0]             = plain_lane(FuBr);
      bundle.lane[0].trace_start = 1'b1;
    end
  endfunction

  // Walks cut by repairs: a mispredict without a checkpoint starts a walk of
  // the thread, then an older branch with a held checkpoint mispredicts while
  // that walk waits for the port or runs
  function automatic bit walk_live(int t);
    return walk_second[t] || walk_waiting[t] || (port_active && port_thread == t);
  endfunction

  function automatic void send_resolution(int t, int index, bit mispredict);
    res_sent[t] = res_pool[t][index];
    res_sent[t].mispredict = mispredict;
    res_valid[t] = 1'b1;
    res_pool[t].delete(index);
    resolve_lane.valid[t]          = 1'b1;
    resolve_lane.res[t].ckpt       = res_sent[t].ref_;
    resolve_lane.res[t].mispredict = mispredict;
    resolve_lane.res[t].rob_id     = res_sent[t].entry.id;
    resolve_lane.res[t].age        = res_sent[t].entry.age;
  endfunction

  // A branch without a checkpoint behind one with a held checkpoint is kept
  // for a walk
  function automatic bit walk_candidate(int t, int index);
    if (res_pool[t][index].obj != null) return 1'b0;
    for (int i = 0; i < index; i++) begin
      if (res_pool[t][i].obj != null) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit cut_walk_pick(int t);
    int choices[$];
    if (flush_thread[t]) return 1'b0;

    // A running walk is left long enough for the other thread's walk to queue
    if (walk_live(t)) begin
      if (!chance((port_active && port_thread == t) ? 8 : 60)) return 1'b0;
      foreach (res_pool[t][i]) begin
        if (res_pool[t][i].obj != null && cycle - res_pool[t][i].renamed >= ResolveAfterRename &&
            age_younger(walk_branch[t].entry.age, res_pool[t][i].entry.age)) begin
          choices.push_back(i);
        end
      end
      if (choices.size() == 0) return 1'b0;
      send_resolution(t, choices[rnd_range(0, choices.size() - 1)], 1'b1);
      return 1'b1;
    end

    if (repair_second[t] || !chance(walk_live(1 - t) ? 100 : 35)) return 1'b0;
    foreach (res_pool[t][i]) begin
      if (walk_candidate(t, i) && cycle - res_pool[t][i].renamed >= ResolveAfterRename) begin
        choices.push_back(i);
      end
    end
    if (choices.size() == 0) return 1'b0;
    send_resolution(t, choices[rnd_range(0, choices.size() - 1)], 1'b1);
    return 1'b1;
  endfunction

  // Expected references of the bundle's lanes, and the model's R1 step
  function automatic void cycle_model();
    int t;
    ckpt_obj releasing[NumThreads][$];
    ckpt_obj resolving[NumThreads];
    bit repair_start[NumThreads];
    bit walk_request[NumThreads];
    bit kill[NumThreads];
    bit start_kill[NumThreads];
    bit repair_now[NumThreads];
    bit walk_now[NumThreads];
    bit waiting[NumThreads];
    bit hold[NumThreads];
    bit pause[NumThreads];
    bit start;
    int pick;
    rob_entry lane_entry[BundleWidth];
    age_t group_age;

    // Maps of the checkpoints taken one cycle ago
    foreach (snap_due[i]) begin
      snap_due[i].snap = ckpt.snap[snap_due_index[i]];
    end
    snap_due.delete();
    snap_due_index.delete();

    // Checkpoints that nothing holds are freed at this edge
    for (int th = 0; th < NumThreads; th++) begin
      for (int i = 0; i < live[th].size(); i++) begin
        if (!live[th][i].open && live[th][i].pending == '0) begin
          releasing[th].push_back(live[th][i]);
        end
      end
    end

    // A resolution acts on the checkpoint its id named as the cycle began,
    // unless this cycle's flush squashes the branch. A mispredict without a
    // held checkpoint starts a walk.
    for (int th = 0; th < NumThreads; th++) begin
      bit taken_now;
      resolving[th] = null;
      taken_now = res_valid[th] && !flush_thread[th] &&
          !(partial_now[th] && !age_younger(partial_age[th], res_sent[th].entry.age));
      if (taken_now && res_sent[th].ref_.valid) begin
        resolving[th] = by_id[th][res_sent[th].ref_.id];
        if (resolving[th] != res_sent[th].obj) fail("resolution of a checkpoint no longer held");
      end
      if (res_valid[th] && !taken_now && !squashed_by_repair(
              th, res_sent[th].obj, int'(res_sent[th].ref_.exit)
          ) && !flush_thread[th] && repair_second[th] && res_sent[th].obj != null) begin
        fail("resolution squashed by age but not by checkpoint order");
      end
      repair_start[th] = resolving[th] != null && res_sent[th].mispredict;
      walk_request[th] = taken_now && resolving[th] == null && res_sent[th].mispredict;
      if (taken_now) begin
        res_sent[th].entry.resolved   = 1'b1;
        res_sent[th].entry.mispredict = res_sent[th].mispredict;
        if (res_sent[th].mispredict && (walk_waiting[th] || walk_second[th] ||
                                        (port_active && port_thread == th)))
          restarts++;
      end
      // The unit repairs or walks in the cycle after the resolution, unless a
      // full flush of that cycle squashes it, and holds rename only for a walk.
      // A repair or full flush that ends the thread's walk drops the hold in
      // its own cycle, while commit stays paused through that cycle.
      repair_now[th] = repair_second[th] && !flush_thread[th];
      walk_now[th]   = walk_second[th] && !flush_thread[th];
      waiting[th]    = walk_waiting[th] || walk_now[th];
      kill[th]       = repair_now[th] || walk_now[th] || flush_thread[th];
      start_kill[th] = repair_now[th] || flush_thread[th];
      pause[th]      = waiting[th] || (port_active && port_thread == th);
      hold[th]       = pause[th] && !start_kill[th];

      // Repair or full flush in a walk's wait or run
      if (start_kill[th] && (walk_waiting[th] || (port_active && port_thread == th))) begin
        if (repair_now[th] && walk_waiting[th]) cut_waiting++;
        if (repair_now[th] && !walk_waiting[th]) cut_running++;
        if (flush_thread[th]) flush_cuts++;
        if (ckpt.hold[th] !== 1'b0) begin
          string recovery;
          string state;
          recovery = "full flush";
          state = "running";
          if (repair_now[th]) recovery = "repair";
          if (walk_waiting[th]) state = "waiting";
          fail($sformatf("cycle %0d thread %0d: rename held in cycle 1 of a %s that ends a %s walk",
                         cycle, th, recovery, state));
        end
      end
      if (ckpt.hold[th] != hold[th]) begin
        fail($sformatf(
             "cycle %0d thread %0d: hold %0d, model %0d", cycle, th, ckpt.hold[th], hold[th]));
      end
      if (walk.pause[th] != pause[th]) begin
        fail($sformatf(
             "cycle %0d thread %0d: pause %0d, model %0d", cycle, th, walk.pause[th], pause[th]));
      end
    end

    // The port: a waiting thread starts when no walk runs, alternating
    start = !port_active && (waiting[0] || waiting[1]);
    pick  = (waiting[0] && waiting[1]) ? 1 - port_served : int'(waiting[1]);
    if (walk.start != start) begin
      fail($sformatf("cycle %0d: walk start %0d, model %0d", cycle, walk.start, start));
    end else if (start && (int'(walk.thread) != pick || walk.last != walk_branch[pick].entry.id)) begin
      fail($sformatf("cycle %0d: walk of thread %0d, model %0d", cycle, walk.thread, pick));
    end
    for (int th = 0; th < NumThreads; th++) begin
      if (waiting[th] && port_active && port_thread != th) walk_queued++;
    end
    if (ckpt.walk != port_active) begin
      fail($sformatf("cycle %0d: walk writes %0d, model %0d", cycle, ckpt.walk, port_active));
    end else if (port_active) begin
      check_walk_writes(!(repair_now[port_thread] || walk_now[port_thread]));
    end

    t = bundle_thread;
    if (bundle.valid && !flush_thread[t] && !partial_now[t] && !hold[t]) begin
      int starts;
      int below  [2];
      starts = 0;
      below  = '{0, 0};
      if ($test$plusargs("trace")) begin
        for (int l = 0; l < lane_count; l++) begin
          $display(
              "cycle %0d t%0d lane %0d fu %0d line %0d start %0d end %0d exit %0d/%0d ref %0d/%0d",
              cycle, t, l, bundle.lane[l].uop.fu, bundle.lane[l].line, bundle.lane[l].trace_start,
              bundle.lane[l].trace_end, bundle.lane[l].exit_valid, bundle.lane[l].exit,
              ckpt.lane_ckpt[l].valid, ckpt.lane_ckpt[l].id);
        end
      end
      // Each uop taken gets its age and its reorder buffer entry
      group_age = next_age[t];
      for (int l = 0; l < lane_count; l++) begin
        rob_entry e = new();
        e.age = next_age[t];
        e.id = rob_id_t'(next_id[t]);
        next_age[t] = next_age[t] + age_t'(1);
        next_id[t] = (next_id[t] + 1) % 256;
        e.write = '{
            valid: ckpt.new_tag[l].valid,
            areg: bundle.lane[l].uop.dst.areg,
            tag: ckpt.new_tag[l].tag
        };
        e.covered = (bundle.lane[l].uop.fu inside {FuBr, FuJalr}) &&
            (!bundle.trace || bundle.lane[l].exit_valid);
        e.ref_ = ckpt.lane_ckpt[l];
        lane_entry[l] = e;
        rob_list[t].push_back(e);
      end
      for (int l = 0; l < lane_count; l++) begin
        bundle_lane_t lane;
        bit is_covered;
        ckpt_obj obj;
        lane = bundle.lane[l];
        is_covered = (lane.uop.fu inside {FuBr, FuJalr}) && (!bundle.trace || lane.exit_valid);
        obj = null;

        // A new checkpoint at a trace start or at a covered decode-group
        // control transfer, only while one is free
        if ((bundle.trace && lane.trace_start) || (!bundle.trace && is_covered)) begin
          if (live[t].size() < CkptsPerThread) begin
            int ints;
            int fps;
            int last;
            obj = new();
            obj.open    = bundle.trace;
            obj.pending = '0;
            obj.trace   = bundle.trace;
            snap_due.push_back(obj);
            snap_due_index.push_back(bundle.trace ? starts : 0);
            obj.age_first = bundle.trace ? lane_entry[l].age : group_age;
            ints = 0;
            fps  = 0;
            last = bundle.trace ? l : lane_count;
            for (int j = 0; j < last; j++) begin
              if (ckpt.new_tag[j].valid) begin
                if (bundle.lane[j].uop.dst.areg.fp) begin
                  fps++;
                end else begin
                  ints++;
                end
              end
            end
            obj.heads.int_ptr = advance(heads.head[t].int_ptr, ints, IntPregsPerThr);
            obj.heads.fp_ptr  = advance(heads.head[t].fp_ptr, fps, FpPregsPerThr);
            for (int k = 0; k < TraceExits; k++) begin
              obj.exit_slot[k] = -1;
            end
            live[t].push_back(obj);
            taken++;
          end else begin
            refused++;
          end
          if (bundle.trace) begin
            line_ref[t][lane.line] = obj;
            starts++;
          end
        end else if (bundle.trace) begin
          obj = line_ref[t][lane.line];
          if (obj != null && !obj.open) begin
            obj = null;
          end
        end

        // Slot record of the trace
        if (bundle.trace && obj != null) begin
          obj.slot_valid[lane.slot]       = ckpt.new_tag[l].valid;
          obj.slot_areg[lane.slot]        = lane.uop.dst.areg;
          obj.slot_tag[lane.slot]         = ckpt.new_tag[l].tag;
          obj.slot_last_writer[lane.slot] = lane.last_writer;
          if (lane.exit_valid) begin
            obj.exit_slot[lane.exit] = int'(lane.slot);
          end
        end

        if (is_covered) begin
          ckpt_ref_t seen;
          seen = ckpt.lane_ckpt[l];
          if (seen.valid != (obj != null)) begin
            fail($sformatf(
                 "cycle %0d thread %0d lane %0d: reference valid %0d, model %0d",
                 cycle,
                 t,
                 l,
                 seen.valid,
                 obj != null
                 ));
          end else if (obj != null) begin
            res_item item;
            if (obj.id < 0) begin
              if (by_id[t][seen.id] != null) begin
                fail($sformatf(
                     "cycle %0d thread %0d lane %0d: id %0d already held", cycle, t, l, seen.id));
              end
              obj.id = int'(seen.id);
              by_id[t][seen.id] = obj;
            end else if (int'(seen.id) != obj.id) begin
              fail($sformatf(
                   "cycle %0d thread %0d lane %0d: id %0d, model %0d", cycle, t, l, seen.id, obj.id
                   ));
            end
            if (seen.exit != (bundle.trace ? lane.exit : 2'd0)) begin
              fail($sformatf("cycle %0d lane %0d: exit %0d", cycle, l, seen.exit));
            end
            obj.pending[bundle.trace?lane.exit : 2'd0] = 1'b1;
            item = new();
            item.mispredict = chance(mispredict_percent);
            item.ref_ = seen;
            item.obj = obj;
            item.entry = lane_entry[l];
            item.renamed = cycle;
            res_pool[t].push_back(item);
          end else begin
            // No checkpoint: a mispredict of this branch is walked
            res_item item;
            item = new();
            item.mispredict = chance(walk_percent);
            item.ref_ = seen;
            item.obj = null;
            item.entry = lane_entry[l];
            item.renamed = cycle;
            res_pool[t].push_back(item);
          end
        end else if (ckpt.lane_ckpt[l].valid) begin
          fail($sformatf("cycle %0d lane %0d: reference on an uncovered uop", cycle, l));
        end

        // A line's end closes its checkpoint
        if (bundle.trace && lane.trace_end) begin
          if (obj != null) begin
            obj.open = 1'b0;
          end
          line_ref[t][lane.line] = null;
        end
      end

      // Consume the lanes
      for (int n = lane_count; n > 0;) begin
        int left;
        left = work[t][0].count - work[t][0].position;
        if (n >= left) begin
          n -= left;
          void'(work[t].pop_front());
        end else begin
          work[t][0].position += n;
          n = 0;
        end
      end
    end

    // Resolutions: the exit resolves, a mispredict drops the later exits
    for (int th = 0; th < NumThreads; th++) begin
      if (res_valid[th] && !flush_thread[th]) begin
        resolved++;
        if ($test$plusargs("trace")) begin
          $display("cycle %0d t%0d resolve id %0d exit %0d mispredict %0d%s", cycle, th,
                   res_sent[th].ref_.id, res_sent[th].ref_.exit, res_sent[th].mispredict,
                   resolving[th] == null ? " ignored" : "");
        end
      end
      if (resolving[th] != null && !res_sent[th].mispredict && !res_sent[th].ref_.valid) begin
        fail("model: correct resolution without a checkpoint");
      end
      if (res_obj_q[th] != null && !flush_thread[th]) begin
        res_obj_q[th].pending[res_exit_q[th]] = 1'b0;
        if (res_mispredict_q[th]) begin
          for (int k = res_exit_q[th] + 1; k < TraceExits; k++) begin
            res_obj_q[th].pending[k] = 1'b0;
          end
          res_obj_q[th].open = 1'b0;
        end
      end
      res_obj_q[th] = resolving[th];
      if (resolving[th] != null) begin
        res_exit_q[th]       = int'(res_sent[th].ref_.exit);
        res_mispredict_q[th] = res_sent[th].mispredict;
      end
    end

    for (int th = 0; th < NumThreads; th++) begin
      // Second repair cycle: merged map and heads, younger checkpoints freed.
      // A walk loads the architectural map and commit heads, then advances
      // the heads over the entries it reads.
      if (ckpt.restore[th] != (repair_now[th] || walk_now[th]) ||
          heads.restore[th] != (repair_now[th] || walk_now[th] ||
                                (port_active && port_thread == th))) begin
        fail($sformatf(
             "cycle %0d thread %0d: restore %0d/%0d, model %0d",
             cycle,
             th,
             ckpt.restore[th],
             heads.restore[th],
             repair_second[th]
             ));
      end
      if (walk_now[th]) begin
        if (ckpt.restore_map[th] != flush.arch_map[th]) fail("walk: map not from the arch map");
        if (heads.restore_head[th] != walk.commit_head[th])
          fail("walk: heads not the commit heads");
        model_cut(th, walk_branch[th].entry.age);
        walks++;
      end
      if (repair_now[th]) begin
        check_restore(th, repair_obj[th], repair_exit[th]);
        model_cut(th, repair_age[th]);
        for (int i = live[th].size() - 1; i >= 0; i--) begin
          if (position(th, live[th][i]) > position(th, repair_obj[th])) begin
            release_obj(th, live[th][i]);
          end
        end
        line_ref[th][0] = null;
        line_ref[th][1] = null;
        for (int i = res_pool[th].size() - 1; i >= 0; i--) begin
          if (res_pool[th][i].obj != repair_obj[th] && position(th, res_pool[th][i].obj) < 0) begin
            res_pool[th].delete(i);
          end else if (res_pool[th][i].obj == repair_obj[th] &&
                       int'(res_pool[th][i].ref_.exit) > repair_exit[th]) begin
            res_pool[th].delete(i);
          end
        end
        repairs++;
      end
      for (int i = 0; i < releasing[th].size(); i++) begin
        release_obj(th, releasing[th][i]);
        for (int p = 0; p < 2; p++) begin
          if (line_ref[th][p] == releasing[th][i]) begin
            line_ref[th][p] = null;
          end
        end
      end
      repair_second[th] = repair_start[th];
      walk_second[th]   = walk_request[th];
      if (repair_start[th]) begin
        repair_obj[th]   = resolving[th];
        repair_exit[th]  = int'(res_sent[th].ref_.exit);
        repair_age[th]   = res_sent[th].entry.age;
        work[th].delete();
      end
      if (walk_request[th]) begin
        walk_branch[th] = res_sent[th];
        work[th].delete();
      end
    end

    // Port update; the walk's end frees every checkpoint taken after the branch
    if (start) begin
      port_active = !start_kill[pick];
      port_thread = pick;
      port_served = pick;
      port_head = walk.commit_head[pick];
      walk_waiting[pick] = 1'b0;
    end else if (port_active) begin
      walk_groups++;
      if (walk.done && !kill[port_thread] && $test$plusargs("walktrace")) begin
        $display("cycle %0d walk end t%0d b age %0d keep %h", cycle, port_thread,
                 walk_branch[port_thread].entry.age, dut.walk_keep);
        for (int i = 0; i < live[port_thread].size(); i++)
        $display(
            "   live id %0d age %0d open %0d pending %b",
            live[port_thread][i].id,
            live[port_thread][i].age_first,
            live[port_thread][i].open,
            live[port_thread][i].pending
        );
        for (int i = 0; i < rob_list[port_thread].size(); i++)
        if (rob_list[port_thread][i].covered)
          $display(
              "   rob age %0d ref %0d/%0d resolved %0d",
              rob_list[port_thread][i].age,
              rob_list[port_thread][i].ref_.valid,
              rob_list[port_thread][i].ref_.id,
              rob_list[port_thread][i].resolved
          );
      end
      if (walk.done && !kill[port_thread]) begin
        for (int i = live[port_thread].size() - 1; i >= 0; i--) begin
          if (age_younger(live[port_thread][i].age_first, walk_branch[port_thread].entry.age)) begin
            release_obj(port_thread, live[port_thread][i]);
          end
        end
      end
      if (walk.done || kill[port_thread]) port_active = 1'b0;
      port_head = walk_heads_after(port_head);
    end
    for (int th = 0; th < NumThreads; th++) begin
      if (!(start && pick == th)) begin
        if (walk_now[th]) begin
          walk_waiting[th] = 1'b1;
        end else if (repair_now[th]) begin
          walk_waiting[th] = 1'b0;
        end
      end
      if (flush_thread[th]) begin
        model_flush(th);
      end
    end
  endfunction

  // Heads after the writes shown on the walk port this cycle
  function automatic heads_t walk_heads_after(heads_t from);
    heads_t h = from;
    for (int i = 0; i < WalkWidth; i++) begin
      if (walk.lane_valid[i] && walk.lane[i].valid) begin
        if (walk.lane[i].areg.fp) h.fp_ptr = advance(h.fp_ptr, 1, FpPregsPerThr);
        else h.int_ptr = advance(h.int_ptr, 1, IntPregsPerThr);
      end
    end
    return h;
  endfunction

  function automatic void check_walk_writes(bit heads_due);
    for (int i = 0; i < WalkWidth; i++) begin
      bit want = walk.lane_valid[i] && walk.lane[i].valid;
      if (ckpt.walk_write[i].valid != want ||
          (want && (ckpt.walk_write[i].areg != walk.lane[i].areg ||
                    ckpt.walk_write[i].tag != walk.lane[i].tag))) begin
        fail($sformatf("cycle %0d: walk write %0d differs", cycle, i));
      end
    end
    if (int'(ckpt.walk_thread) != port_thread) fail("walk thread");
    // A repair or walk of the walking thread in this cycle restores other heads
    if (heads_due && heads.restore_head[port_thread] != walk_heads_after(port_head)) begin
      fail($sformatf(
           "cycle %0d: walk heads %0h, model %0h",
           cycle,
           heads.restore_head[port_thread],
           walk_heads_after(
               port_head
           )
           ));
    end
  endfunction

  // Merged map: the checkpoint's map with, for each register, the slot at or
  // before the exit that last writes it; heads past the slots up to the exit
  function automatic void check_restore(int t, ckpt_obj obj, int exit);
    map_t expected;
    heads_t expected_heads;
    int ints;
    int fps;
    expected = obj.snap;
    expected_heads = obj.heads;
    ints = 0;
    fps = 0;
    if (obj.trace) begin
      for (int k = 0; k <= obj.exit_slot[exit]; k++) begin
        if (obj.slot_valid[k]) begin
          if (obj.slot_last_writer[k][exit]) begin
            expected[map_index(obj.slot_areg[k])] = obj.slot_tag[k];
          end
          if (obj.slot_areg[k].fp) begin
            fps++;
          end else begin
            ints++;
          end
        end
      end
      expected_heads.int_ptr = advance(obj.heads.int_ptr, ints, IntPregsPerThr);
      expected_heads.fp_ptr  = advance(obj.heads.fp_ptr, fps, FpPregsPerThr);
    end
    if (ckpt.restore_map[t] != expected) begin
      fail($sformatf("cycle %0d thread %0d: restored map differs at exit %0d", cycle, t, exit));
    end
    if (heads.restore_head[t] != expected_heads) begin
      fail($sformatf(
           "cycle %0d thread %0d: restored heads %0h, model %0h",
           cycle,
           t,
           heads.restore_head[t],
           expected_heads
           ));
    end
    // The free lists count a repair's tags from these heads in the same cycle
    if (heads.repair_head[t] != expected_heads) begin
      fail($sformatf(
           "cycle %0d thread %0d: repair heads %0h, model %0h",
           cycle,
           t,
           heads.repair_head[t],
           expected_heads
           ));
    end
  endfunction

  always @(negedge clk) begin
    if (running) begin
      in_reset = reset_left > 0;
      if (in_reset) begin
        reset_left--;
        after_reset = 1'b1;
      end else if (after_reset) begin
        model_reset();
      end
      rst_n = !in_reset;
      cycle_inputs();
      #1;
      if (!in_reset) begin
        for (int t = 0; t < NumThreads; t++) begin
          if (int'(free_count[t]) != model_free(t)) begin
            if (errors == 0) begin
              for (int c = 0; c < CkptsPerThread; c++) begin
                $display("  entry %0d used %0d open %0d pending %b", c, dut.used_q[t][c],
                         dut.open_q[t][c], dut.pending_q[t][c]);
              end
              for (int i = 0; i < live[t].size(); i++) begin
                $display("  model id %0d open %0d pending %b", live[t][i].id, live[t][i].open,
                         live[t][i].pending);
              end
            end
            fail($sformatf(
                 "cycle %0d thread %0d: %0d free, model %0d", cycle, t, free_count[t], model_free(t)
                 ));
          end
        end
        cycle_model();
      end
      if (!in_reset && after_reset) begin
        after_reset = 1'b0;
        if (!bundle.valid) begin
          fail("no bundle in the first cycle after reset");
        end
      end
      cycle++;
    end
  end

  task automatic apply_reset(int length);
    reset_left = length;
    do begin
      @(posedge clk);
    end while (reset_left != 0 || after_reset);
  endtask

  // Stop new lines, finish the open ones, resolve every branch; the thread
  // then holds no checkpoint
  task automatic drain();
    int guard;
    thread_enable = '{1'b0, 1'b0};
    resolve_percent = 60;
    guard = 0;
    while ((work[0].size() + work[1].size() + res_pool[0].size() + res_pool[1].size()) != 0
           || port_active || walk_waiting[0] || walk_waiting[1] || walk_second[0] || walk_second[1]) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        fail("drain did not finish");
        break;
      end
    end
    repeat (3) @(posedge clk);
    for (int t = 0; t < NumThreads; t++) begin
      for (int i = 0; i < live[t].size(); i++) begin
        fail($sformatf(
             "cycle %0d thread %0d: checkpoint %0d open %0d pending %b after draining",
             cycle,
             t,
             live[t][i].id,
             live[t][i].open,
             live[t][i].pending
             ));
      end
    end
    resolve_percent = 40;
  endtask

  // The free count returns to the full set once a thread has drained
  bit drained = 1'b0;

  for (genvar t = 0; t < NumThreads; t++) begin : g_drained
    a_free_after_drain :
    assert property (@(posedge clk) drained |-> free_count[t] == 5'(CkptsPerThread))
    else
      fail(
          $sformatf(
          "thread %0d holds %0d checkpoints after draining", t, CkptsPerThread - int'(free_count[t])
          ));
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(32'h68e31da4 ^ 32'(seed));
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    running = 1'b1;
    apply_reset(2);

    // Exits resolving out of order, no mispredicts
    repeat (3000) @(posedge clk);
    drain();
    drained = 1'b1;
    repeat (5) @(posedge clk);
    drained = 1'b0;
    thread_enable = '{1'b1, 1'b1};

    // Slow resolution: checkpoints run out and rename goes on without
    resolve_percent = 5;
    branch_percent = 40;
    repeat (2000) @(posedge clk);
    resolve_percent = 40;
    branch_percent  = 20;
    drain();
    drained = 1'b1;
    repeat (5) @(posedge clk);
    drained = 1'b0;
    thread_enable = '{1'b1, 1'b1};

    // Mispredicts repaired from their checkpoints
    mispredict_percent = 10;
    flush_per_mille = 3;
    repeat (3000) @(posedge clk);
    mispredict_percent = 0;
    flush_per_mille = 0;
    drain();
    drained = 1'b1;
    repeat (5) @(posedge clk);
    drained = 1'b0;
    thread_enable = '{1'b1, 1'b1};

    // Checkpoints exhausted: mispredicts repaired or walked, both threads
    resolve_percent = 15;
    branch_percent = 40;
    mispredict_percent = 8;
    walk_percent = 30;
    flush_per_mille = 2;
    repeat (2000) @(posedge clk);

    // Long walks, so that both threads meet on the walk port
    commit_percent = 5;
    walk_percent   = 50;
    repeat (2000) @(posedge clk);
    commit_percent = 50;
    resolve_percent = 40;
    branch_percent = 20;
    mispredict_percent = 0;
    walk_percent = 0;
    flush_per_mille = 0;
    drain();
    drained = 1'b1;
    repeat (5) @(posedge clk);
    drained = 1'b0;
    thread_enable = '{1'b1, 1'b1};

    // Walks ended by repairs of older branches, waiting and running
    begin
      longint waiting_before;
      longint running_before;
      waiting_before = cut_waiting;
      running_before = cut_running;
      resolve_percent = 10;
      branch_percent = 40;
      commit_percent = 30;
      cut_walks = 1'b1;
      repeat (3000) @(posedge clk);
      cut_walks = 1'b0;
      commit_percent = 50;
      resolve_percent = 40;
      branch_percent = 20;
      drain();
      drained = 1'b1;
      repeat (5) @(posedge clk);
      drained = 1'b0;
      thread_enable = '{1'b1, 1'b1};
      if (cut_waiting - waiting_before < 3 || cut_running - running_before < 3) begin
        fail($sformatf("walks cut by a repair: %0d waiting, %0d running, wanted 3 of each",
                       cut_waiting - waiting_before, cut_running - running_before));
      end
    end

    // Reset in mid-traffic
    resolve_percent = 10;
    repeat (500) @(posedge clk);
    apply_reset(1);
    resolve_percent = 40;
    repeat (1000) @(posedge clk);
    drain();
    drained = 1'b1;
    repeat (5) @(posedge clk);
    drained = 1'b0;
    thread_enable = '{1'b1, 1'b1};

    if (refused == 0 || out_of_order < 100 || repairs < 50 || walks < 30 || walk_queued < 1
        || restarts < 5) begin
      fail($sformatf(
           "coverage short: %0d refused, %0d out of order, %0d repairs, %0d walks, %0d queued, %0d restarts",
           refused,
           out_of_order,
           repairs,
           walks,
           walk_queued,
           restarts
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS %s (seed %0d, %0d taken, %0d refused, %0d resolved, %0d out of order, %0d repairs, %0d walks, %0d walk cycles, %0d queued, %0d restarts, walks cut by %0d/%0d repairs waiting/running and %0d full flushes)",
          test_name, seed, taken, refused, resolved, out_of_order, repairs, walks, walk_groups,
          walk_queued, restarts, cut_waiting, cut_running, flush_cuts);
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
