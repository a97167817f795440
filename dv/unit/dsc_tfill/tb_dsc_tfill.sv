// =============================================================================
// tb_dsc_tfill.sv : trace build testbench against a reference encoder
// =============================================================================

module tb_dsc_tfill;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int RobIds = RobRows * RobCols;

  // ===========================================================================
  // Clock, reset, ports
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                        fill_valid;
  thread_t                     fill_thread;
  pc_t                         fill_pc;
  ctx_t                        fill_ctx;
  logic [1:0]                  fill_branches;
  logic [TraceMaxBranches-1:0] fill_dirs;
  logic [4:0]                  fill_count;
  pc_t                         fill_next_pc;

  dsc_capture_if capture_if ();
  dsc_commit_if  commit_if ();
  dsc_flush_if   flush_if ();
  dsc_resolve_if resolve_if ();
  dsc_ctrl_if    ctrl_if ();
  dsc_fill_if    fill_if ();

  dsc_tfill dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_if   (capture_if),
      .commit_if    (commit_if),
      .flush_if     (flush_if),
      .resolve_if   (resolve_if),
      .ctrl_if      (ctrl_if),
      .fill_if      (fill_if),
      .fill_valid   (fill_valid),
      .fill_thread  (fill_thread),
      .fill_pc      (fill_pc),
      .fill_ctx     (fill_ctx),
      .fill_branches(fill_branches),
      .fill_dirs    (fill_dirs),
      .fill_count   (fill_count),
      .fill_next_pc (fill_next_pc)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int cycle = 0;

  task automatic fail(string msg);
    log_error(cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL tb_dsc_tfill: watchdog expired");
    $fatal(1);
  end

  // ===========================================================================
  // Reference encoder, from the trace format rules
  // ===========================================================================

  function automatic bit taken_transfer(uop_t u);
    return (u.fu == FuBr && u.pred_taken) || u.fu == FuJal;
  endfunction

  // Branch and jal immediates count halfwords
  function automatic pc_t target_of(uop_t u);
    return u.pc + pc_t'(signed'({u.imm.value, 1'b0}));
  endfunction

  function automatic bit same_reg(areg_ref_t a, areg_ref_t b);
    return is_renamed(a) && is_renamed(b) && a.areg == b.areg;
  endfunction

  function automatic void encode(uop_t u[$], thread_t thread, ctx_t ctx, output tline_t line,
                                 output ttag_t tag, output logic [TcSetWidth-1:0] set);
    int n = u.size();
    int seg = 0;
    int branches = 0;
    int exit_at[TraceExits];
    line = '0;
    line.head.seg_base[0] = u[0].pc;
    for (int i = 0; i < n; i++) begin
      tslot_t sl;
      sl = '0;
      if (i > 0 && taken_transfer(u[i-1])) begin
        seg++;
        line.head.seg_base[seg] = u[i].pc;
      end
      sl.segment = 2'(seg);
      sl.offset = 6'(u[i].pc - line.head.seg_base[seg]);
      sl.rvc = u[i].rvc;
      sl.fu = u[i].fu;
      sl.op = u[i].op;
      sl.dst = u[i].dst;
      sl.imm = u[i].imm;
      sl.pred_taken = u[i].pred_taken;
      for (int s = 0; s < NumSrcs; s++) begin
        int producer = -1;
        bit earlier_use = 0;
        if (!is_renamed(u[i].src[s])) begin
          sl.src[s].kind = SrcNone;
          sl.src[s].value = '0;
          continue;
        end
        for (int j = 0; j < i; j++) if (same_reg(u[j].dst, u[i].src[s])) producer = j;
        if (producer >= 0) begin
          sl.src[s].kind = SrcLocal;
          sl.src[s].value = 6'(producer);
          continue;
        end
        // A live-in read earlier in the trace, or by an earlier source of this uop
        for (int j = 0; j < i; j++)
          for (int r = 0; r < NumSrcs; r++) if (same_reg(u[j].src[r], u[i].src[s])) earlier_use = 1;
        for (int r = 0; r < s; r++) if (same_reg(u[i].src[r], u[i].src[s])) earlier_use = 1;
        sl.src[s].kind = earlier_use ? SrcLiveIn : SrcLiveFirst;
        sl.src[s].value = u[i].src[s].areg;
        if (!earlier_use) sl.first_uses++;
      end
      line.slot[i] = sl;
      if (u[i].fu == FuBr) begin
        line.head.exit_slot[branches] = slot_idx_t'(i);
        line.head.dirs[branches] = u[i].pred_taken;
        exit_at[branches] = i;
        branches++;
      end
    end
    for (int k = branches; k < TraceExits - 1; k++) exit_at[k] = -1;
    exit_at[TraceExits-1] = n - 1;

    // Last writer at or before each exit
    for (int i = 0; i < n; i++) begin
      if (!is_renamed(u[i].dst)) continue;
      for (int k = 0; k < TraceExits; k++) begin
        bit last;
        if (exit_at[k] < i) continue;
        last = 1;
        for (int j = i + 1; j <= exit_at[k]; j++) if (same_reg(u[j].dst, u[i].dst)) last = 0;
        line.slot[i].last_writer[k] = last;
      end
    end

    line.head.count = 5'(n);
    line.head.branches = 2'(branches);
    line.head.ends_indirect = u[n-1].fu == FuJalr;
    line.head.next_pc = taken_transfer(u[n-1]) ? target_of(u[n-1])
                                               : u[n-1].pc + (u[n-1].rvc ? 2 : 4);
    tag = '0;
    tag.valid = 1;
    tag.thread = thread;
    tag.pc_tag = u[0].pc[PcWidth-1:TcSetWidth+1];
    tag.ctx = ctx;
    tag.branches = 2'(branches);
    tag.dirs = line.head.dirs;
    tag.count = 5'(n);
    set = u[0].pc[TcSetWidth:1];
  endfunction

  // ===========================================================================
  // Program model: blocks, dispatched uops and their fate
  // ===========================================================================

  typedef struct {
    int        thread;
    uop_t      uops[$];
    ctx_t      ctx;
    bit        malformed;
    bit        dropped;
    bit        dispatched_all;
    bit        any_captured;
    int        committed;
    bit        installed;
    int        change_pos;
  } block_t;

  typedef struct {
    uop_t    uop;
    age_t    age;
    rob_id_t rob_id;
    int      block;
    int      cycle;
    bit      start;
    bit      finish;
  } flight_t;

  block_t  blocks[$];
  int      thread_blocks[NumThreads][$];
  flight_t inflight[NumThreads][$];
  int      rob_counter;
  age_t    next_age[NumThreads];

  // Block being dispatched per thread, or -1 on the trace path
  int      current[NumThreads];
  int      current_pos[NumThreads];
  pc_t     next_pc[NumThreads];
  ctx_t    thread_ctx[NumThreads];

  int n_installed, n_expected, n_dropped, n_malformed, n_flushes, n_mispredicts, n_invalidates;
  int n_fill_waits;

  int malformed_rate = 10;
  int block_len_min = 1;
  bit full_groups = 0;
  int commit_delay = 2;
  int trace_path_rate = 30;
  int capture_rate = 35;
  int commit_rate = 60;
  int flush_rate = 0;
  int mispredict_rate = 0;
  int invalidate_rate = 0;
  int disable_rate = 0;
  int disabled_left = 0;
  int n_disables;
  int n_presented_drops;
  int n_resident;
  int ready_rate = 80;
  int gate_rate = 0;
  int inflight_limit = 24;
  bit allow_overflow = 1;

  function automatic rob_id_t new_rob_id();
    rob_id_t id;
    id = rob_id_t'({6'(rob_counter / RobCols), 2'(rob_counter % RobCols)});
    rob_counter = (rob_counter + 1) % RobIds;
    return id;
  endfunction

  function automatic areg_ref_t random_reg();
    areg_ref_t r;
    r.valid = $urandom_range(0, 5) != 0;
    r.areg.fp = $urandom_range(0, 3) == 0;
    r.areg.num = 5'($urandom_range(0, 7));
    return r;
  endfunction

  function automatic uop_t random_uop(pc_t pc, fu_e fu);
    uop_t u = random_uop_bits();
    u.pc = pc;
    u.fu = fu;
    u.rvc = $urandom_range(0, 3) == 0;
    for (int s = 0; s < NumSrcs; s++) u.src[s] = random_reg();
    u.dst = random_reg();
    u.imm.upper = 0;
    u.imm.value = 20'(signed'($urandom_range(1, 60)) * ($urandom_range(0, 1) ? 1 : -1));
    if ($urandom_range(0, 7) == 0) u.imm.value = 20'($urandom);
    u.pred_taken = (fu == FuBr) ? $urandom_range(0, 1) : 1'b0;
    if (fu == FuJal || fu == FuJalr) u.pred_taken = 1;
    return u;
  endfunction

  function automatic pc_t after(uop_t u);
    return taken_transfer(u) ? target_of(u) : u.pc + (u.rvc ? 2 : 4);
  endfunction

  // A block that obeys the trace rule, or breaks it in one way
  function automatic int new_block(int t);
    block_t b;
    int len, branches, segments;
    int fault;
    pc_t pc;
    b.thread = t;
    b.ctx = thread_ctx[t];
    b.malformed = 0;
    b.dropped = 0;
    b.dispatched_all = 0;
    b.any_captured = 0;
    b.committed = 0;
    b.installed = 0;
    b.change_pos = -1;
    fault = ($urandom_range(0, 99) < malformed_rate) ? $urandom_range(1, 6) : 0;
    len = $urandom_range(block_len_min, 16);
    branches = 0;
    segments = 1;
    pc = next_pc[t];
    for (int i = 0; i < len; i++) begin
      fu_e fu;
      uop_t u;
      int pick = $urandom_range(0, 99);
      bit last = (i == len - 1);
      if (pick < 15) fu = FuBr;
      else if (pick < 22) fu = FuJal;
      else if (pick < 25) fu = FuJalr;
      else if (pick < 40) fu = FuLoad;
      else if (pick < 50) fu = FuStore;
      else if (pick < 58) fu = FuMul;
      else if (pick < 66) fu = FuFpu;
      else fu = FuAlu;
      // Keep to the rule: the third branch and an indirect jump end the block,
      // and a fifth segment never starts
      if (fu == FuJalr && !last) fu = FuAlu;
      if (fu == FuBr && branches == 2 && !last) fu = FuAlu;
      if (fu == FuBr && branches == 3) fu = FuAlu;
      u = random_uop(pc, fu);
      if (taken_transfer(u) && !last && segments == 4) begin
        u.fu = FuAlu;
        u.pred_taken = 0;
      end
      if (u.fu == FuBr) branches++;
      if (taken_transfer(u) && !last) segments++;
      b.uops.push_back(u);
      pc = after(u);
    end
    case (fault)
      1: begin  // seventeen uops
        while (b.uops.size() < 17) begin
          uop_t u = random_uop(pc, FuAlu);
          b.uops.push_back(u);
          pc = after(u);
        end
      end
      2: begin  // uop after an indirect jump
        b.uops[b.uops.size()-1] = random_uop(b.uops[b.uops.size()-1].pc, FuJalr);
        pc = after(b.uops[b.uops.size()-1]);
        b.uops.push_back(random_uop(pc, FuAlu));
        pc = after(b.uops[b.uops.size()-1]);
      end
      3: begin  // serializing uop inside
        b.uops[$urandom_range(0, b.uops.size() - 1)].fu = FuCsr;
      end
      4: begin  // fifth segment
        while (b.uops.size() < 6) begin
          uop_t u = random_uop(pc, FuAlu);
          b.uops.push_back(u);
          pc = after(u);
        end
        b.uops = b.uops[0:5];
        pc = b.uops[0].pc;
        for (int i = 0; i < 6; i++) begin
          b.uops[i] = random_uop(pc, i < 4 ? FuJal : FuAlu);
          pc = after(b.uops[i]);
        end
      end
      5: begin  // uop after a third branch
        while (b.uops.size() < 5) begin
          uop_t u = random_uop(pc, FuAlu);
          b.uops.push_back(u);
          pc = after(u);
        end
        b.uops = b.uops[0:4];
        pc = b.uops[0].pc;
        for (int i = 0; i < 5; i++) begin
          b.uops[i] = random_uop(pc, i < 3 ? FuBr : FuAlu);
          b.uops[i].pred_taken = 0;
          pc = after(b.uops[i]);
        end
      end
      6: begin  // context changes inside
        if (b.uops.size() < 2) b.uops.push_back(random_uop(pc, FuAlu));
        pc = after(b.uops[b.uops.size()-1]);
        b.change_pos = $urandom_range(1, b.uops.size() - 1);
      end
      default: ;
    endcase
    b.malformed = fault != 0;
    next_pc[t] = pc;
    blocks.push_back(b);
    thread_blocks[t].push_back(blocks.size() - 1);
    return blocks.size() - 1;
  endfunction

  // ===========================================================================
  // Scoreboard of installs
  // ===========================================================================

  function automatic bit installable(int id);
    return !blocks[id].malformed && !blocks[id].dropped && blocks[id].dispatched_all &&
           blocks[id].committed == blocks[id].uops.size();
  endfunction

  // Block the scoreboard matches to an install of the thread
  function automatic int presented_block(int t);
    for (int i = 0; i < thread_blocks[t].size(); i++) begin
      automatic int cand = thread_blocks[t][i];
      if (installable(cand) && !blocks[cand].installed) return cand;
      if (!blocks[cand].dropped && !blocks[cand].malformed && !blocks[cand].installed &&
          !(blocks[cand].dispatched_all && blocks[cand].committed == blocks[cand].uops.size()))
        return -1;
    end
    return -1;
  endfunction

  bit     notice_due;
  int     notice_block;

  always @(posedge clk) begin
    if (rst_n && check_en) begin
      // Notice one cycle after the write
      if (fill_valid !== notice_due) fail($sformatf("fill notice %0d want %0d", fill_valid, notice_due));
      if (notice_due && fill_valid) begin
        block_t b;
        tline_t line;
        ttag_t tag;
        logic [TcSetWidth-1:0] set;
        b = blocks[notice_block];
        encode(b.uops, thread_t'(b.thread), b.ctx, line, tag, set);
        if (fill_thread !== thread_t'(b.thread) || fill_pc !== b.uops[0].pc || fill_ctx !== b.ctx ||
            fill_branches !== line.head.branches || fill_dirs !== line.head.dirs ||
            fill_count !== line.head.count || fill_next_pc !== line.head.next_pc)
          fail("fill notice fields");
      end
      notice_due = 0;
      if (fill_if.valid && !fill_if.ready) n_fill_waits++;
      if (fill_if.valid && fill_if.ready && !flush_if.invalidate) begin
        automatic int t = int'(fill_if.tag.thread);
        automatic int id = -1;
        while (thread_blocks[t].size() > 0) begin
          automatic int cand = thread_blocks[t][0];
          if (installable(cand) && !blocks[cand].installed) begin
            id = cand;
            break;
          end
          if (!blocks[cand].dropped && !blocks[cand].malformed && !blocks[cand].installed &&
              !(blocks[cand].dispatched_all && blocks[cand].committed == blocks[cand].uops.size()))
            break;
          void'(thread_blocks[t].pop_front());
        end
        if (id < 0) fail($sformatf("install of thread %0d matches no retired block", t));
        else begin
          tline_t line;
          ttag_t tag;
          logic [TcSetWidth-1:0] set;
          encode(blocks[id].uops, thread_t'(t), blocks[id].ctx, line, tag, set);
          if (fill_if.set !== set) fail("install set");
          if (fill_if.tag !== tag) fail($sformatf("install tag %h want %h", fill_if.tag, tag));
          if (fill_if.line.head !== line.head) fail($sformatf("install header %h want %h", fill_if.line.head, line.head));
          for (int s = 0; s < TraceSlots; s++)
            if (fill_if.line.slot[s] !== line.slot[s])
              fail($sformatf("install slot %0d %h want %h", s, fill_if.line.slot[s], line.slot[s]));
          blocks[id].installed = 1;
          void'(thread_blocks[t].pop_front());
          n_installed++;
          notice_due = ctrl_if.trace_en && !fill_if.resident;
          if (fill_if.resident) n_resident++;
          notice_block = id;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus, one cycle at a time
  // ===========================================================================

  bit check_en = 0;
  int committed_now[$];
  int commit_thread_now;

  task automatic abandon(int t);
    if (current[t] >= 0) begin
      blocks[current[t]].dropped = 1;
      current[t] = -1;
    end
  endtask

  task automatic squash(int t, age_t from, bit inclusive);
    while (inflight[t].size() > 0) begin
      flight_t f = inflight[t][$];
      if (!(f.age == from && inclusive) && !age_younger(f.age, from)) break;
      if (f.block >= 0) blocks[f.block].dropped = 1;
      void'(inflight[t].pop_back());
    end
  endtask

  task automatic drive_cycle();
    int cap_thread;
    @(negedge clk);
    capture_if.valid = 0;
    capture_if.lane_valid = '0;
    commit_if.valid = '0;
    flush_if.valid = '0;
    flush_if.all = '0;
    flush_if.invalidate = 0;
    resolve_if.valid = '0;
    fill_if.ready = $urandom_range(0, 99) < ready_rate;
    ctrl_if.fill_clock_en = $urandom_range(0, 99) >= gate_rate;
    if (disabled_left == 0 && $urandom_range(0, 999) < disable_rate) begin
      disabled_left = $urandom_range(1, 12);
      n_disables++;
    end
    ctrl_if.trace_en = disabled_left == 0;
    if (disabled_left > 0) disabled_left--;

    // The trace cache writes no install while the trace path is disabled
    if (!ctrl_if.trace_en) fill_if.ready = 0;

    // Every tenth install finds its trace resident and gives no notice; the
    // count keeps the random stream of the other stimulus unchanged
    fill_if.resident = fill_if.ready && (n_installed % 10 == 9);

    // Dispatch of one thread: a decode group of a block, or trace-path uops
    cap_thread = $urandom_range(0, 1);
    if ($urandom_range(0, 99) < capture_rate && inflight[cap_thread].size() < inflight_limit) begin
      int t = cap_thread;
      if (current[t] < 0 && $urandom_range(0, 99) < trace_path_rate) begin
        int n = $urandom_range(1, 6);
        for (int k = 0; k < n; k++) begin
          flight_t f;
          f.uop = random_uop(next_pc[t], $urandom_range(0, 3) == 0 ? FuBr : FuAlu);
          f.age = next_age[t]++;
          f.rob_id = new_rob_id();
          f.block = -1;
          f.cycle = cycle;
          inflight[t].push_back(f);
        end
      end else begin
        int n = full_groups ? DecodeWidth : $urandom_range(1, DecodeWidth);
        if (current[t] < 0) begin
          current[t] = new_block(t);
          current_pos[t] = 0;
        end
        capture_if.valid = 1;
        capture_if.thread = thread_t'(t);
        capture_if.ctx = blocks[current[t]].ctx;
        if (blocks[current[t]].change_pos >= 0 && current_pos[t] >= blocks[current[t]].change_pos)
          capture_if.ctx = ~blocks[current[t]].ctx;
        for (int k = 0; k < n && current[t] >= 0; k++) begin
          automatic int id = current[t];
          automatic int pos = current_pos[t];
          flight_t f;
          capture_t c;
          if (k > 0 && pos == blocks[id].change_pos) break;
          f.uop = blocks[id].uops[pos];
          f.age = next_age[t]++;
          f.rob_id = new_rob_id();
          f.block = id;
          f.cycle = cycle;
          c.uop = f.uop;
          c.rob_id = f.rob_id;
          c.age = f.age;
          c.fetch_id = fetch_id_t'($urandom);
          c.block_start = pos == 0;
          c.block_end = pos == blocks[id].uops.size() - 1;
          capture_if.lane_valid[k] = 1;
          capture_if.lane[k] = c;
          inflight[t].push_back(f);
          blocks[id].any_captured = 1;
          if (!ctrl_if.fill_clock_en) blocks[id].dropped = 1;
          current_pos[t]++;
          if (c.block_end) begin
            blocks[id].dispatched_all = 1;
            current[t] = -1;
            if (full_groups && k + 1 < n) begin
              current[t] = new_block(t);
              current_pos[t] = 0;
            end
          end
        end
      end
    end

    // Commit of one thread, oldest first
    committed_now.delete();
    begin
      int t = $urandom_range(0, 1);
      int n = 0;
      commit_thread_now = t;
      commit_if.thread = thread_t'(t);
      if ($urandom_range(0, 99) < commit_rate) begin
        int want = $urandom_range(1, CommitWidth);
        while (n < want && inflight[t].size() > 0 && inflight[t][0].cycle < cycle - commit_delay) begin
          flight_t f = inflight[t].pop_front();
          commit_if.valid[n] = 1;
          commit_if.lane[n] = '0;
          commit_if.lane[n].rob_id = f.rob_id;
          commit_if.lane[n].pc = f.uop.pc;
          if (f.block >= 0) begin
            blocks[f.block].committed++;
            committed_now.push_back(f.block);
          end
          n++;
        end
      end
    end

    // Flush or mispredict of a thread, at an uncommitted uop
    for (int t = 0; t < NumThreads; t++) begin
      if (inflight[t].size() > 0 && $urandom_range(0, 999) < flush_rate) begin
        int at = $urandom_range(0, inflight[t].size() - 1);
        age_t age = inflight[t][at].age;
        flush_if.valid[t] = 1;
        flush_if.all[t] = $urandom_range(0, 3) == 0;
        flush_if.age[t] = flush_if.all[t] ? age_t'($urandom) : age;
        if (flush_if.all[t]) begin
          age = inflight[t][0].age;
        end
        squash(t, age, 1);
        abandon(t);
        next_age[t] = age;
        n_flushes++;
        // A full flush wins over a retirement of its thread in the same cycle
        if (flush_if.all[t] && commit_thread_now == t)
          foreach (committed_now[i]) blocks[committed_now[i]].dropped = 1;
      end else if (inflight[t].size() > 0 && $urandom_range(0, 999) < mispredict_rate) begin
        int at = $urandom_range(0, inflight[t].size() - 1);
        if (inflight[t][at].cycle < cycle - 2) begin
          flight_t f = inflight[t][at];
          resolve_if.valid[t] = 1;
          resolve_if.res[t] = '0;
          resolve_if.res[t].mispredict = 1;
          resolve_if.res[t].age = f.age;
          resolve_if.res[t].rob_id = f.rob_id;
          squash(t, f.age, 0);
          if (f.block >= 0) blocks[f.block].dropped = 1;
          abandon(t);
          next_age[t] = f.age + 1'b1;
          n_mispredicts++;
        end
      end
    end

    // A group captured with a flush or mispredict of its thread is not kept
    if (capture_if.valid && (flush_if.valid[capture_if.thread] || resolve_if.valid[capture_if.thread])) begin
      for (int i = 0; i < inflight[cap_thread].size(); i++)
        if (inflight[cap_thread][i].cycle == cycle && inflight[cap_thread][i].block >= 0)
          blocks[inflight[cap_thread][i].block].dropped = 1;
    end

    // Trace path disabled: everything captured goes, an install already
    // presented included
    if (!ctrl_if.trace_en) begin
      if (fill_if.valid && presented_block(int'(fill_if.tag.thread)) >= 0) n_presented_drops++;
      foreach (blocks[i]) if (blocks[i].any_captured && !blocks[i].installed) blocks[i].dropped = 1;
      abandon(0);
      abandon(1);
    end

    // fence.i or sfence.vma commit: everything captured and not installed goes
    if ($urandom_range(0, 9999) < invalidate_rate) begin
      flush_if.invalidate = 1;
      foreach (blocks[i]) if (blocks[i].any_captured && !blocks[i].installed) blocks[i].dropped = 1;
      abandon(0);
      abandon(1);
      n_invalidates++;
    end
  endtask

  // One process drives every cycle; the sequence below asks it for cycles
  int cycles_due = 0;

  initial begin
    forever begin
      wait (cycles_due > 0);
      drive_cycle();
      cycles_due--;
    end
  end

  task automatic run(int cycles);
    cycles_due = cycles;
    wait (cycles_due == 0);
  endtask

  task automatic idle_inputs();
    capture_if.valid = 0;
    capture_if.thread = 0;
    capture_if.ctx = '0;
    capture_if.lane_valid = '0;
    capture_if.lane = '0;
    commit_if.valid = '0;
    commit_if.thread = 0;
    commit_if.lane = '0;
    commit_if.trap_valid = 0;
    commit_if.trap = '0;
    flush_if.valid = '0;
    flush_if.all = '0;
    flush_if.age = '0;
    flush_if.invalidate = 0;
    flush_if.arch_map = '0;
    flush_if.oldest_valid = '0;
    flush_if.oldest_age = '0;
    resolve_if.valid = '0;
    resolve_if.res = '0;
    ctrl_if.trace_en = 1;
    ctrl_if.thread_en = 2'b11;
    ctrl_if.policy_rr = 0;
    ctrl_if.rob_cap = '0;
    ctrl_if.sched_cap = '0;
    ctrl_if.replay_threshold = '0;
    ctrl_if.replay_window = '0;
    ctrl_if.decode_hysteresis = '0;
    ctrl_if.decode_en = '0;
    ctrl_if.tc_clock_en = 1;
    ctrl_if.fill_clock_en = 1;
    fill_if.ready = 1;
    fill_if.resident = 0;
  endtask

  // Retire everything in flight and let the encoder finish
  task automatic drain();
    int saved_capture = capture_rate;
    int saved_flush = flush_rate, saved_mis = mispredict_rate, saved_inv = invalidate_rate;
    int saved_gate = gate_rate;
    int saved_disable = disable_rate;
    disable_rate = 0;
    capture_rate = 0;
    flush_rate = 0;
    mispredict_rate = 0;
    invalidate_rate = 0;
    gate_rate = 0;
    commit_rate = 100;
    run(400);
    capture_rate = saved_capture;
    flush_rate = saved_flush;
    mispredict_rate = saved_mis;
    invalidate_rate = saved_inv;
    gate_rate = saved_gate;
    disable_rate = saved_disable;
    commit_rate = 60;
  endtask

  // Every block that retired whole, rule-abiding and untouched was installed
  task automatic check_all_installed(string phase);
    foreach (blocks[i]) begin
      if (installable(i) && !blocks[i].installed)
        fail($sformatf("%s: block %0d of thread %0d (%0d uops) retired but not installed", phase, i,
                       blocks[i].thread, blocks[i].uops.size()));
    end
  endtask

  task automatic reset_model();
    for (int t = 0; t < NumThreads; t++) begin
      for (int i = 0; i < inflight[t].size(); i++)
        if (inflight[t][i].block >= 0) blocks[inflight[t][i].block].dropped = 1;
      inflight[t].delete();
      abandon(t);
    end
    foreach (blocks[i]) if (!blocks[i].installed) blocks[i].dropped = 1;
  endtask

  // A full capture buffer loses the group and the block being built; the
  // buffer's fill level depends on the encoder's pace, so the loss is taken
  // from the buffer and the expected installs follow it
  int n_overflows;

  always @(posedge clk) begin
    if (rst_n && check_en && !flush_if.invalidate) begin
      if (dut.g_buffer[0].u_buffer.overflow && dut.g_buffer[0].u_buffer.keep != 0 &&
          !dut.g_buffer[0].u_buffer.stage_lost)
        lost(0);
      if (dut.g_buffer[1].u_buffer.overflow && dut.g_buffer[1].u_buffer.keep != 0 &&
          !dut.g_buffer[1].u_buffer.stage_lost)
        lost(1);
    end
  end

  task automatic lost(int t);
    n_overflows++;
    if (!allow_overflow) fail("capture buffer overflowed in a run that must not");
    for (int i = 0; i < inflight[t].size(); i++)
      if (inflight[t][i].cycle == cycle - 1 && inflight[t][i].block >= 0) blocks[inflight[t][i].block].dropped = 1;
  endtask

  // ===========================================================================
  // Outputs in reset, also before the first clock edge
  // ===========================================================================

  task automatic check_reset_outputs(string when);
    if (fill_valid !== 1'b0) fail($sformatf("fill notice %b in reset (%s)", fill_valid, when));
    if (fill_if.valid !== 1'b0) fail($sformatf("install valid %b in reset (%s)", fill_if.valid, when));
  endtask

  initial begin
    #1;
    check_reset_outputs("time zero");
  end

  always @(negedge clk or negedge rst_n) begin
    #1;
    if (!rst_n) check_reset_outputs("rst_n low");
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    for (int t = 0; t < NumThreads; t++) begin
      current[t] = -1;
      next_pc[t] = pc_t'({$urandom, $urandom}) & ~pc_t'(1);
      next_age[t] = age_t'($urandom);
      thread_ctx[t] = ctx_t'($urandom);
    end
    rob_counter = 0;
    notice_due = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    check_en = 1;

    // Plain blocks, then faults, flushes, mispredicts, gating and invalidates
    malformed_rate = 0;
    allow_overflow = 0;
    run(3000);
    drain();
    check_all_installed("plain");
    allow_overflow = 1;

    malformed_rate = 25;
    run(3000);
    drain();
    check_all_installed("malformed");

    flush_rate = 15;
    mispredict_rate = 25;
    run(6000);
    drain();
    check_all_installed("flush and mispredict");

    ready_rate = 30;
    gate_rate = 5;
    invalidate_rate = 30;
    run(6000);
    drain();
    check_all_installed("invalidate and gating");

    // Frequent invalidates with slow installs: blocks held in the buffer,
    // being encoded or waiting to install when one comes are never installed,
    // also when their uops retire after it
    invalidate_rate = 300;
    ready_rate = 10;
    run(4000);
    drain();
    check_all_installed("invalidate storm");
    invalidate_rate = 30;
    ready_rate = 30;

    // Trace path switched off and on: nothing captured in or before an off
    // cycle is installed, and no notice is shown while it is off
    invalidate_rate = 0;
    disable_rate = 20;
    run(6000);
    drain();
    check_all_installed("trace path disabled");
    if (n_disables == 0) fail("trace path never disabled");
    if (n_presented_drops == 0) fail("trace path never disabled with an install presented");
    disable_rate = 0;
    invalidate_rate = 30;

    // Reset in mid-traffic, then traffic from the first cycle after it
    run(500);
    for (int i = 0; i < 500 && !fill_if.valid; i++) run(1);
    if (!fill_if.valid) fail("no install to meet the reset");
    // An install waiting when rst_n falls is not shown
    rst_n = 0;
    #1;
    check_reset_outputs("install waiting");
    reset_model();
    notice_due = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    run(3000);
    drain();
    check_all_installed("after reset");

    // Full buffers: captures are lost and capture resumes at a block start
    capture_rate = 90;
    inflight_limit = 60;
    commit_rate = 30;
    run(4000);
    drain();
    check_all_installed("full buffers");
    if (n_overflows == 0) fail("capture buffer never filled");

    // Capture recovers from an overflow: at a pace that never fills the
    // buffer, no group is lost again and every retired block is installed
    capture_rate = 35;
    inflight_limit = 24;
    commit_rate = 60;
    allow_overflow = 0;
    run(3000);
    drain();
    check_all_installed("after overflow");
    allow_overflow = 1;

    // Capture recovers from an overflow: at a pace that never fills the
    // buffer, no group is lost again and every retired block is installed
    capture_rate = 35;
    inflight_limit = 24;
    commit_rate = 60;
    allow_overflow = 0;
    run(3000);
    drain();
    check_all_installed("after overflow");
    allow_overflow = 1;

    // Full-size blocks delivered faster than the encoder drains: the buffer
    // stays at its limit, yet whole blocks are still captured and installed
    begin
      int installed_before, saved_malformed, saved_flush, saved_mis, saved_inv, saved_trace;
      installed_before = n_installed;
      saved_malformed = malformed_rate;
      saved_flush = flush_rate;
      saved_mis = mispredict_rate;
      saved_inv = invalidate_rate;
      saved_trace = trace_path_rate;
      malformed_rate = 0;
      flush_rate = 0;
      mispredict_rate = 0;
      invalidate_rate = 0;
      trace_path_rate = 0;
      block_len_min = 16;
      capture_rate = 100;
      inflight_limit = 60;
      commit_rate = 100;
      ready_rate = 100;
      gate_rate = 0;
      run(3000);
      $display("tb_dsc_tfill: %0d installs in the saturated run", n_installed - installed_before);
      if (n_installed - installed_before < 100)
        fail($sformatf("%0d installs in the saturated run", n_installed - installed_before));
      drain();
      check_all_installed("saturated");

      // The same with full decode groups that run on past a block end, so a
      // block can start in any lane
      installed_before = n_installed;
      full_groups = 1;
      commit_delay = 40;
      // Both threads together stay below the ROB's ids, which must not alias
      inflight_limit = 100;
      run(3000);
      $display("tb_dsc_tfill: %0d installs in the saturated run of full groups",
               n_installed - installed_before);
      if (n_installed - installed_before < 60)
        fail($sformatf("%0d installs in the saturated run of full groups",
                       n_installed - installed_before));
      full_groups = 0;
      commit_delay = 2;
      drain();
      check_all_installed("saturated, full groups");
      block_len_min = 1;
      malformed_rate = saved_malformed;
      flush_rate = saved_flush;
      mispredict_rate = saved_mis;
      invalidate_rate = saved_inv;
      trace_path_rate = saved_trace;
      capture_rate = 35;
      inflight_limit = 24;
      commit_rate = 60;
    end

    foreach (blocks[i]) begin
      if (blocks[i].malformed) n_malformed++;
      else if (installable(i)) n_expected++;
      else n_dropped++;
    end
    $display("tb_dsc_tfill: %0d blocks, %0d installed of %0d expected, %0d dropped, %0d malformed, %0d flushes, %0d mispredicts, %0d invalidates, %0d fill waits, %0d overflows",
             blocks.size(), n_installed, n_expected, n_dropped, n_malformed, n_flushes,
             n_mispredicts, n_invalidates, n_fill_waits, n_overflows);
    if (n_installed < 100) fail("too few installs to judge");
    if (n_resident == 0) fail("no install found resident");
    if (errors == 0) begin
      $display("PASS tb_dsc_tfill");
      $finish;
    end else begin
      $display("FAIL tb_dsc_tfill: %s", first_error);
      $fatal(1);
    end
  end

endmodule
