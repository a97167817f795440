// =============================================================================
// tb_dsc_tsel.sv : thread select testbench against a queue and select model
// =============================================================================

module tb_dsc_tsel;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  localparam int Entries = QueueLines;
  localparam int WatchdogCycles = 400000;

  // ===========================================================================
  // Clock, reset, ports
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [DecodeWidth-1:0]      dec_valid;
  thread_t                     dec_thread;
  ctx_t                        dec_ctx;
  uop_t [DecodeWidth-1:0]      dec_uop;
  fetch_id_t [DecodeWidth-1:0] dec_fetch_id;
  logic [DecodeWidth-1:0]      dec_block_start;
  logic [DecodeWidth-1:0]      dec_block_end;
  logic [NumThreads-1:0]       dec_ready;
  logic [NumThreads-1:0]       rename_hold;

  dsc_line_if    line_if ();
  dsc_bundle_if  bundle_if ();
  dsc_rename_if  rename_if ();
  dsc_flush_if   flush_if ();
  dsc_resolve_if resolve_if ();
  dsc_avail_if   avail_if ();
  dsc_ctrl_if    ctrl_if ();
  dsc_event_if   event_if ();

  dsc_tsel dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_valid      (dec_valid),
      .dec_thread     (dec_thread),
      .dec_ctx        (dec_ctx),
      .dec_uop        (dec_uop),
      .dec_fetch_id   (dec_fetch_id),
      .dec_block_start(dec_block_start),
      .dec_block_end  (dec_block_end),
      .dec_ready      (dec_ready),
      .rename_hold    (rename_hold),
      .line_if        (line_if),
      .bundle_if      (bundle_if),
      .rename_if      (rename_if),
      .flush_if       (flush_if),
      .resolve_if     (resolve_if),
      .avail_if       (avail_if),
      .ctrl_if        (ctrl_if),
      .event_if       (event_if)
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
    $display("FAIL tb_dsc_tsel: watchdog expired");
    $fatal(1);
  end

  // ===========================================================================
  // Reference model: queues as lists of lines and groups
  // ===========================================================================

  typedef struct {
    bit        trace;
    tline_t    line;
    uop_t      guop[DecodeWidth];
    fetch_id_t gfid[DecodeWidth];
    bit        gstart[DecodeWidth];
    bit        gend[DecodeWidth];
    int        count;
    int        used;
    bit        parity;
    fetch_id_t fetch_id;
    ctx_t      ctx;
  } item_t;

  typedef struct {
    int uops, int_dsts, fp_dsts, muldiv, control, alu, memory, fpu, loads, stores;
  } need_t;

  // The pipe's slots hold R1, R2 and R3 (one cycle), D and the cycle after D.
  // A squashed bundle stays in the pipe, dead, until it would have left it.
  typedef struct {
    bit    valid;
    bit    dead;
    int    thread;
    need_t need;
  } flight_t;

  item_t   mq[NumThreads][$];
  bit      m_parity[NumThreads];
  bit [1:0] m_window[NumThreads];
  int      m_last;
  flight_t m_flight[4];

  // Expected bundle register
  bit                             m_bvalid;
  int                             m_bthread;
  bit                             m_btrace;
  ctx_t                           m_bctx;
  bundle_lane_t                   m_blane[BundleWidth];
  int                             m_bcount;
  int                             m_bint, m_bfp;

  // Most live-ins a line uop may name, set by the stimulus
  int                             live_max = 3;

  // Statistics
  int n_short;
  int n_bundles, n_uops, n_cross, n_livein_stop, n_prio, n_bypass, n_decode;
  int n_flush_pick;
  int n_tail_cut;
  int n_ceiling;
  int n_dead_fit;
  int n_share_fit;
  int n_sum_fit;
  int n_prefix;
  int n_row_bound;
  int n_row_bound_late;
  int n_paired_rows;
  int n_bank_bound;
  int n_tag_bound;
  int n_uops_thread[NumThreads];
  int n_refused[NumThreads];

  function automatic bundle_lane_t trace_lane(item_t it, int s);
    bundle_lane_t lane;
    tslot_t sl;
    sl = it.line.slot[s];
    lane = '0;
    lane.valid = 1;
    lane.uop.pc = it.line.head.seg_base[sl.segment] + pc_t'(sl.offset);
    lane.uop.rvc = sl.rvc;
    lane.uop.fu = sl.fu;
    lane.uop.op = sl.op;
    lane.uop.dst = sl.dst;
    lane.uop.imm = sl.imm;
    lane.uop.pred_taken = sl.pred_taken;
    for (int i = 0; i < NumSrcs; i++) begin
      if (sl.src[i].kind == SrcLiveIn || sl.src[i].kind == SrcLiveFirst)
        lane.uop.src[i] = {1'b1, sl.src[i].value};
      else if (sl.src[i].kind == SrcLocal)
        lane.uop.src[i] = {1'b1, it.line.slot[sl.src[i].value[3:0]].dst.areg};
      else lane.uop.src[i] = '0;
    end
    lane.fetch_id = it.fetch_id;
    lane.tsrc = sl.src;
    lane.slot = slot_idx_t'(s);
    lane.line = it.parity;
    lane.trace_start = (s == 0);
    lane.trace_end = (s == it.count - 1);
    lane.block_start = lane.trace_start;
    lane.block_end = lane.trace_end;
    lane.last_writer = sl.last_writer;
    for (int k = 0; k < int'(it.line.head.branches); k++)
      if (int'(it.line.head.exit_slot[k]) == s) begin
        lane.exit_valid = 1;
        lane.exit = 2'(k);
      end
    if (lane.trace_end && it.line.head.ends_indirect) begin
      lane.exit_valid = 1;
      lane.exit = 2'd3;
    end
    return lane;
  endfunction

  function automatic bundle_lane_t group_lane(item_t it, int k);
    bundle_lane_t lane;
    lane = '0;
    lane.valid = 1;
    lane.uop = it.guop[k];
    lane.fetch_id = it.gfid[k];
    lane.slot = slot_idx_t'(k);
    lane.block_start = it.gstart[k];
    lane.block_end = it.gend[k];
    return lane;
  endfunction

  function automatic void add_need(ref need_t n, bundle_lane_t lane);
    n.uops++;
    if (is_renamed(lane.uop.dst)) begin
      if (lane.uop.dst.areg.fp) n.fp_dsts++;
      else n.int_dsts++;
    end
    case (lane.uop.fu)
      FuMul, FuDiv: n.muldiv++;
      FuBr, FuJal, FuJalr, FuCsr, FuSys: n.control++;
      FuLoad, FuStore, FuAmo: n.memory++;
      FuFpu, FuFdiv: n.fpu++;
      default: n.alu++;
    endcase
    if (lane.uop.fu inside {FuLoad, FuAmo}) n.loads++;
    if (lane.uop.fu inside {FuStore, FuAmo}) n.stores++;
  endfunction

  function automatic int rows_for(int uops, int tail);
    return (uops > tail) ? (uops - tail + 3) / 4 : 0;
  endfunction

  // Caps under the floors act as the floors
  function automatic int cap_floor(int cap, int floor);
    return (cap < floor) ? floor : cap;
  endfunction

  // A ROB cap over the pool less the other thread's floor acts as that ceiling
  function automatic int rob_cap(int t);
    int ceiling = RobRows - 3;
    int cap = cap_floor(int'(ctrl_if.rob_cap[t]), 3);
    return (cap > ceiling) ? ceiling : cap;
  endfunction

  // Bank room by the entries each thread holds, the other thread's uops in
  // flight counted with its own against its share, and never less than the
  // part of the thread's own share that it does not hold. With share_apart set
  // the other thread's uops in flight are counted past its share instead and
  // the own share is not kept, which only the count of picks that need the
  // share rules reads.
  int m_bank_count[NumBanks][NumThreads];

  function automatic bit bank_fits_held(int own_held, int other_held, int own, int other,
                                        bit share_apart);
    int held = other_held + (share_apart ? 0 : other);
    int limit = BankEntries - ((held > BankShare) ? held : BankShare);
    int kept = (own_held > BankShare) ? own_held : BankShare;
    if (!share_apart && limit < kept) limit = kept;
    return own_held + own + (share_apart ? other : 0) <= limit;
  endfunction

  function automatic bit bank_fits(int b, int t, int own, int other, bit share_apart);
    return bank_fits_held(m_bank_count[b][t], m_bank_count[b][1-t], own, other, share_apart);
  endfunction

  function automatic int bank_room(int own_held, int other_held);
    return BankEntries - own_held - ((other_held > BankShare) ? other_held : BankShare);
  endfunction

  // The rooms that dispatch shows for the counts held
  function automatic void show_bank_rooms();
    for (int b = 0; b < NumBanks; b++) begin
      for (int t = 0; t < NumThreads; t++) begin
        int other = m_bank_count[b][1-t];
        avail_if.bank_free[b][t] = 5'(BankEntries - m_bank_count[b][t] - ((other > BankShare) ? other : BankShare));
        avail_if.bank_held[b][t] = 5'(m_bank_count[b][t]);
      end
    end
  endfunction

  // Bound of the ROB rows that a repair leaves. Each exit of a checkpoint keeps
  // the thread's held rows, with the rows of the lanes up to the last one naming
  // it, whenever a bundle naming it is in D. A repair of cycle 0 registers the
  // smaller of that record and the held rows, and the pool with the rows beyond
  // that bound added back and the other thread's bundle in D taken out, and
  // again in cycle 1. In repair cycles 1 and 2 the cap and the pool pass by
  // either count. With
  // no_row_bound set the bound is not used, which only the count of picks that
  // need it reads.
  localparam int RecordNone = 2 ** (RobRowWidth + 1) - 1;

  int m_rows_record[NumThreads][CkptsPerThread][TraceExits];
  bit m_repair_q[NumThreads];
  bit m_rows_window[NumThreads];
  int repair_freed[NumThreads];
  int m_pool_paired[NumThreads];

  // With no_paired_rows set, the rows freed by the other thread's repair in the
  // same cycle are left out of the pool
  bit no_paired_rows;
  int m_rows_left[NumThreads];
  int m_pool_left[NumThreads];
  bit no_row_bound;

  // Bound of the bank entries that a repair leaves. Each checkpoint keeps
  // per bank the thread's held entries, with the lanes up to the last one
  // naming it counted in the banks that dispatch shows for them, whenever a
  // bundle naming it is in D, and is lowered to every later count of the
  // entries held. A repair of cycle 0 registers the smaller of that record
  // and the held entries, beside the other thread's entries with its bundle
  // in D. In repair cycle 1 the checks of banks 0 and 1, and of their sum,
  // pass by the counts held or by the bound, where a bound is used only when
  // both rooms that it gives are whole. With no_bank_bound set the bound is
  // not used.
  localparam int BankRecordNone = 2 ** BankIndexWidth - 1;
  localparam int BoundBanks = 2;

  int m_bank_record[NumThreads][CkptsPerThread][BoundBanks];
  int m_bank_left[NumThreads][BoundBanks];
  int m_other_held[NumThreads][BoundBanks];
  bit no_bank_bound;

  // With no_tag_bound set, a repair's tags are judged by the free counts alone
  bit no_tag_bound;

  function automatic bit bank_bound_usable(int t, int b);
    return bank_room(m_bank_left[t][b], m_other_held[t][b]) >= 0
        && bank_room(m_other_held[t][b], m_bank_left[t][b]) >= 0;
  endfunction

  function automatic bit bank_fits_bound(int b, int t, int own, int other, bit share_apart);
    if (b >= BoundBanks || !m_repair_q[t] || no_bank_bound || !bank_bound_usable(t, b)) return 0;
    return bank_fits_held(m_bank_left[t][b], m_other_held[t][b], own, other, share_apart);
  endfunction

  // The whole bundle must be covered, counting the live bundles in R1 to the
  // cycle after D and, for tags, the bundle in R1. With with_dead set the
  // squashed bundles count as well, which only the repair case reads.
  function automatic bit fits(int t, need_t n, bit with_dead = 0, bit share_apart = 0,
                             bit every_bank = 0);
    int o = 1 - t;
    need_t own, other;
    int r1_int, r1_fp, rows_own, rows_other, rows_open, rows_cut, tail_own, f0, f1;
    bit bound, cap_bound, pool_bound, pair_bound, tag_bound;
    int pair_own, pair_other;
    own = '{default: 0};
    other = '{default: 0};
    r1_int = 0;
    r1_fp = 0;
    for (int s = 0; s < 4; s++) begin
      if (!m_flight[s].valid || (m_flight[s].dead && !with_dead)) continue;
      if (m_flight[s].thread == t) begin
        own.uops += m_flight[s].need.uops;
        own.muldiv += m_flight[s].need.muldiv;
        own.control += m_flight[s].need.control;
        own.alu += m_flight[s].need.alu;
        own.memory += m_flight[s].need.memory;
        own.fpu += m_flight[s].need.fpu;
        own.loads += m_flight[s].need.loads;
        own.stores += m_flight[s].need.stores;
        if (s == 0) begin
          r1_int = m_flight[s].need.int_dsts;
          r1_fp = m_flight[s].need.fp_dsts;
        end
      end else begin
        other.uops += m_flight[s].need.uops;
        other.muldiv += m_flight[s].need.muldiv;
        other.control += m_flight[s].need.control;
        other.alu += m_flight[s].need.alu;
        other.memory += m_flight[s].need.memory;
        other.fpu += m_flight[s].need.fpu;
      end
    end
    // In repair cycle 1 the counts after the restore of the repair heads
    // also cover the tags
    tag_bound = m_repair_q[t] && !no_tag_bound;
    if (r1_int + n.int_dsts > int'(avail_if.int_free[t]) &&
        !(tag_bound && r1_int + n.int_dsts <= int'(avail_if.int_free_repair[t]))) return 0;
    if (r1_fp + n.fp_dsts > int'(avail_if.fp_free[t]) &&
        !(tag_bound && r1_fp + n.fp_dsts <= int'(avail_if.fp_free_repair[t]))) return 0;
    // Dispatch closes a thread's tail row at its flush, so a bundle picked in
    // the flush cycle starts a new row
    tail_own = flush_if.valid[t] ? 0 : int'(avail_if.tail_slots[t]);
    rows_own = rows_for(own.uops + n.uops, tail_own);
    rows_other = rows_for(other.uops, int'(avail_if.tail_slots[o]));
    rows_open = rows_for(own.uops + n.uops, int'(avail_if.tail_slots[t]));
    rows_cut = rows_for(own.uops + n.uops, 0);
    bound = m_rows_window[t] && !no_row_bound;
    cap_bound = bound && m_rows_left[t] + rows_cut <= rob_cap(t);
    pool_bound = bound &&
        rows_cut + rows_other <= m_pool_left[t] - (no_paired_rows ? m_pool_paired[t] : 0);
    if (int'(avail_if.rows_used[t]) + rows_own > rob_cap(t) && !cap_bound) begin
      if (int'(avail_if.rows_used[t]) + rows_own <= int'(ctrl_if.rob_cap[t])) n_ceiling++;
      return 0;
    end
    if (rows_own + rows_other > int'(avail_if.rows_free) && !pool_bound) begin
      if (rows_open + rows_other <= int'(avail_if.rows_free)) n_tail_cut++;
      return 0;
    end
    if (int'(avail_if.sched_used[t]) + own.uops + n.uops >
        cap_floor(int'(ctrl_if.sched_cap[t]), BundleWidth)) return 0;
    f0 = int'(avail_if.bank_free[0][t]);
    f1 = int'(avail_if.bank_free[1][t]);
    // ALU uops in flight may land in either integer bank, and new ones are
    // placed by the sum of the two
    if ((n.muldiv != 0 || every_bank) &&
        !bank_fits(0, t, own.muldiv + n.muldiv + own.alu, other.muldiv + other.alu, share_apart) &&
        !bank_fits_bound(0, t, own.muldiv + n.muldiv + own.alu, other.muldiv + other.alu, share_apart))
      return 0;
    if ((n.control != 0 || every_bank) &&
        !bank_fits(1, t, own.control + n.control + own.alu, other.control + other.alu, share_apart) &&
        !bank_fits_bound(1, t, own.control + n.control + own.alu, other.control + other.alu, share_apart))
      return 0;
    pair_own = own.muldiv + n.muldiv + own.control + n.control + own.alu + n.alu;
    pair_other = other.muldiv + other.control + other.alu;
    pair_bound = m_repair_q[t] && !no_bank_bound && bank_bound_usable(t, 0) && bank_bound_usable(t, 1)
        && pair_own + pair_other <=
           bank_room(m_bank_left[t][0], m_other_held[t][0]) + bank_room(m_bank_left[t][1], m_other_held[t][1]);
    if (pair_own + pair_other > f0 + f1 && !pair_bound) return 0;
    if (!bank_fits(2, t, own.memory + n.memory, other.memory, share_apart) &&
        !bank_fits_bound(2, t, own.memory + n.memory, other.memory, share_apart)) return 0;
    if (!bank_fits(3, t, own.fpu + n.fpu, other.fpu, share_apart) &&
        !bank_fits_bound(3, t, own.fpu + n.fpu, other.fpu, share_apart)) return 0;
    if (own.loads + n.loads > int'(avail_if.load_credits[t])) return 0;
    if (own.stores + n.stores > int'(avail_if.store_credits[t])) return 0;
    return 1;
  endfunction

  function automatic int occupancy(int t);
    int occ = int'(avail_if.sched_used[t]);
    for (int s = 0; s < 4; s++) if (m_flight[s].valid && !m_flight[s].dead && m_flight[s].thread == t)
      occ += m_flight[s].need.uops;
    return occ;
  endfunction

  // ===========================================================================
  // Cycle check and model step
  // ===========================================================================

  bit check_en = 0;
  item_t incoming;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        mq[t].delete();
        m_parity[t] = 0;
        m_window[t] = 0;
      end
      m_last = 1;
      m_bvalid = 0;
      for (int t = 0; t < NumThreads; t++) begin
        m_repair_q[t] = 0;
        m_rows_window[t] = 0;
        m_pool_paired[t] = 0;
        for (int c = 0; c < CkptsPerThread; c++) begin
          for (int e = 0; e < TraceExits; e++) m_rows_record[t][c][e] = RecordNone;
          for (int b = 0; b < BoundBanks; b++) m_bank_record[t][c][b] = BankRecordNone;
        end
      end
      for (int s = 0; s < 4; s++) m_flight[s].valid = 0;
      if (dec_ready != '0) fail("decode ready during reset");
    end else if (check_en) begin
      bit [1:0] clear, drop, redirect, line_in, group_in, has, eligible, favored;
      item_t list[NumThreads][$];
      bundle_lane_t cand[NumThreads][BundleWidth];
      int cand_n[NumThreads], whole_n[NumThreads], from_first[NumThreads];
      need_t need[NumThreads];
      bit sel;
      int pick;

      // Bundle register
      if (bundle_if.valid !== m_bvalid) fail($sformatf("bundle valid %0d want %0d", bundle_if.valid, m_bvalid));
      if (m_bvalid) begin
        if (bundle_if.thread !== thread_t'(m_bthread)) fail("bundle thread");
        if (bundle_if.trace !== m_btrace) fail("bundle trace flag");
        if (bundle_if.ctx !== m_bctx) fail("bundle ctx");
        if (int'(bundle_if.int_dsts) != m_bint || int'(bundle_if.fp_dsts) != m_bfp) fail("bundle destination counts");
        for (int k = 0; k < BundleWidth; k++) begin
          if (bundle_if.lane[k].valid !== (k < m_bcount)) fail($sformatf("lane %0d valid", k));
          else if (k < m_bcount && bundle_if.lane[k] !== m_blane[k])
            fail($sformatf("lane %0d content: got %h want %h", k, bundle_if.lane[k], m_blane[k]));
        end
        for (int t = 0; t < NumThreads; t++) begin
          if (int'(event_if.renamed[t]) != (m_bthread == t ? m_bcount : 0)) fail("renamed event");
          if (int'(event_if.trace_renamed[t]) != (m_bthread == t && m_btrace ? m_bcount : 0))
            fail("trace renamed event");
        end
      end else if (event_if.renamed != '0 || event_if.trace_renamed != '0) fail("idle events");

      for (int t = 0; t < NumThreads; t++) begin
        bit lf;
        redirect[t] = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict &&
                      !(flush_if.valid[t] && (flush_if.all[t] || !age_younger(flush_if.age[t], resolve_if.early_res[t].age)));
        clear[t] = flush_if.valid[t] || redirect[t];
        drop[t] = redirect[t] || (flush_if.valid[t] && flush_if.all[t]);
        if (flush_if.valid[t] && !flush_if.all[t] && mq[t].size() != 0) fail("queue not empty at a partial flush");
        lf = line_if.valid && line_if.thread == t;
        if (int'(line_if.lines_free[t]) != Entries - mq[t].size()) fail($sformatf("lines free[%0d] %0d want %0d", t, line_if.lines_free[t], Entries - mq[t].size()));
        if (dec_ready[t] !== (!clear[t] && (Entries - mq[t].size()) > int'(lf)))
          fail($sformatf("dec_ready[%0d]", t));
        // A partial flush keeps the line answering the resolution cycle's request
        line_in[t] = lf && !drop[t];
        if (line_in[t] && mq[t].size() >= Entries) fail("line sent into a full queue");
        group_in[t] = (dec_valid != 0) && dec_thread == t && dec_ready[t];
        if (line_if.block_done[t] !== (group_in[t] && ((dec_valid & dec_block_end) != 0)))
          fail("block done");
      end

      // Candidates
      for (int t = 0; t < NumThreads; t++) begin
        list[t] = mq[t];
        if (line_in[t]) begin
          item_t it;
          it = incoming;
          it.parity = m_parity[t];
          list[t].push_back(it);
        end
        cand_n[t] = 0;
        whole_n[t] = 0;
        from_first[t] = 0;
        need[t] = '{default: 0};
        has[t] = list[t].size() > 0;
        if (has[t]) begin
          if (!list[t][0].trace) begin
            for (int k = 0; k < list[t][0].count; k++) cand[t][k] = group_lane(list[t][0], k);
            cand_n[t] = list[t][0].count;
          end else begin
            automatic int live = 0;
            automatic int pos = list[t][0].used;
            automatic int which = 0;
            while (cand_n[t] < BundleWidth) begin
              int fu;
              if (which == 0 && pos >= list[t][0].count) begin
                if (list[t].size() < 2 || !list[t][1].trace) break;
                which = 1;
                pos = 0;
              end
              if (which == 1 && pos >= list[t][1].count) break;
              fu = int'(list[t][which].line.slot[pos].first_uses);
              if (live + fu > BundleMaxLiveIns) begin
                n_livein_stop++;
                break;
              end
              live += fu;
              cand[t][cand_n[t]] = trace_lane(list[t][which], pos);
              if (which == 0) from_first[t]++;
              cand_n[t]++;
              pos++;
            end
          end
          for (int k = 0; k < cand_n[t]; k++) add_need(need[t], cand[t][k]);

          // In its priority cycles a repairing thread takes the longest prefix of
          // its trace bundle that fits
          whole_n[t] = cand_n[t];
          if (m_window[t] != 0 && list[t][0].trace) begin
            while (cand_n[t] > 0 && !fits(t, need[t])) begin
              cand_n[t]--;
              need[t] = '{default: 0};
              for (int k = 0; k < cand_n[t]; k++) add_need(need[t], cand[t][k]);
            end
          end
        end
        if (ctrl_if.thread_en[t] && has[t] && cand_n[t] > 0 && !fits(t, need[t])) n_refused[t]++;
        eligible[t] = ctrl_if.thread_en[t] && has[t] && cand_n[t] > 0 && fits(t, need[t]) &&
                      !rename_hold[t] && !drop[t];
        favored[t] = eligible[t] && m_window[t] != 0;
      end

      // Choice
      sel = eligible != 0;
      pick = 1 - m_last;
      if (favored != 0) begin
        if (favored != 2'b11) pick = favored[1];
      end else if (eligible != 2'b11) pick = eligible[1];
      else if (!ctrl_if.policy_rr && occupancy(0) != occupancy(1))
        pick = (occupancy(1) < occupancy(0)) ? 1 : 0;

      // A repairing thread picked in its partial flush cycle that its dead
      // bundles would have kept out
      if (sel && flush_if.valid[pick] && !flush_if.all[pick] && !fits(pick, need[pick], 1))
        n_dead_fit++;

      // A pick that fits only because the other thread's uops in flight fill
      // the part of its bank share that it does not hold
      if (sel && !fits(pick, need[pick], 0, 1)) n_share_fit++;

      // A pick with no uop fixed to an integer bank whose ALU uops in flight,
      // counted against each integer bank, pass that bank's room
      if (sel && !fits(pick, need[pick], 0, 0, 1)) n_sum_fit++;

      // A repair pick that only the bound of its ROB rows lets through
      no_row_bound = 1;
      if (sel && !fits(pick, need[pick])) begin
        n_row_bound++;
        if (!m_repair_q[pick]) n_row_bound_late++;
      end
      no_row_bound = 0;

      // A repair pick that only the bound of its bank entries lets through
      no_bank_bound = 1;
      if (sel && !fits(pick, need[pick])) n_bank_bound++;
      no_bank_bound = 0;

      // A repair pick that only the rows freed by the other thread's repair let through
      no_paired_rows = 1;
      if (sel && !fits(pick, need[pick])) n_paired_rows++;
      no_paired_rows = 0;

      // A repair pick that only the tag counts after the restore let through
      no_tag_bound = 1;
      if (sel && !fits(pick, need[pick])) n_tag_bound++;
      no_tag_bound = 0;

      // Row bound of this cycle's repairs, then the records of the bundle in D.
      // A repair of the other thread in the same cycle adds the rows that its
      // own bound frees to the pool.
      for (int t = 0; t < NumThreads; t++) begin
        automatic int held = int'(avail_if.rows_used[t]);
        automatic int recorded =
            m_rows_record[t][resolve_if.early_res[t].ckpt.id][resolve_if.early_res[t].ckpt.exit];
        repair_freed[t] = 0;
        if (resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict &&
            resolve_if.early_res[t].ckpt.valid)
          repair_freed[t] = held - ((recorded < held) ? recorded : held);
      end
      for (int t = 0; t < NumThreads; t++) begin
        automatic int o = 1 - t;
        automatic int held = int'(avail_if.rows_used[t]);
        automatic int recorded;
        automatic int other_rows = 0;
        automatic bit repair_now = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict &&
                                   resolve_if.early_res[t].ckpt.valid;
        if (rename_if.valid && int'(rename_if.thread) == o)
          other_rows = rows_for($countones(rename_if.lane_valid), int'(avail_if.tail_slots[o]));
        if (m_repair_q[t] && !repair_now) m_pool_left[t] -= other_rows;
        m_rows_window[t] = m_repair_q[t] || repair_now;
        m_repair_q[t] = repair_now;
        if (m_repair_q[t]) begin
          recorded = m_rows_record[t][resolve_if.early_res[t].ckpt.id][resolve_if.early_res[t].ckpt.exit];
          m_rows_left[t] = (recorded < held) ? recorded : held;
          m_pool_left[t] = int'(avail_if.rows_free) + held - m_rows_left[t] - other_rows
              + repair_freed[o];
          m_pool_paired[t] = repair_freed[o];
          for (int b = 0; b < BoundBanks; b++) begin
            automatic int bank_recorded = m_bank_record[t][resolve_if.early_res[t].ckpt.id][b];
            automatic int bank_held = int'(avail_if.bank_held[b][t]);
            m_bank_left[t][b] = (bank_recorded < bank_held) ? bank_recorded : bank_held;
            m_other_held[t][b] = int'(avail_if.bank_held[b][o]);
            if (rename_if.valid && int'(rename_if.thread) == o)
              for (int k = 0; k < BundleWidth; k++)
                if (rename_if.lane_valid[k] && int'(avail_if.lane_bank[k]) == b) m_other_held[t][b]++;
          end
        end
      end
      for (int t = 0; t < NumThreads; t++)
        for (int c = 0; c < CkptsPerThread; c++)
          for (int b = 0; b < BoundBanks; b++)
            if (int'(avail_if.bank_held[b][t]) < m_bank_record[t][c][b])
              m_bank_record[t][c][b] = int'(avail_if.bank_held[b][t]);
      if (rename_if.valid) begin
        automatic int d = int'(rename_if.thread);
        for (int k = 0; k < BundleWidth; k++) begin
          if (rename_if.lane_valid[k] && rename_if.lane[k].ckpt.valid) begin
            m_rows_record[d][rename_if.lane[k].ckpt.id][rename_if.lane[k].ckpt.exit] =
                int'(avail_if.rows_used[d]) + rows_for(k + 1, int'(avail_if.tail_slots[d]));
            for (int b = 0; b < BoundBanks; b++) begin
              automatic int entries = int'(avail_if.bank_held[b][d]);
              for (int j = 0; j <= k; j++)
                if (rename_if.lane_valid[j] && int'(avail_if.lane_bank[j]) == b) entries++;
              m_bank_record[d][rename_if.lane[k].ckpt.id][b] = entries;
            end
          end
        end
      end

      // Step: a flush or the rename hold squashes the thread's bundles in R1 to D
      for (int s = 0; s < 3; s++) begin
        if (m_flight[s].valid && (flush_if.valid[m_flight[s].thread] || rename_hold[m_flight[s].thread]))
          m_flight[s].dead = 1;
      end
      for (int s = 3; s > 0; s--) m_flight[s] = m_flight[s-1];
      m_flight[0].valid = sel;
      m_flight[0].dead = 0;
      m_bvalid = sel;
      if (sel) begin
        automatic int t = pick;
        if (favored[t]) n_prio++;
        if (cand_n[t] < whole_n[t]) n_prefix++;
        m_flight[0].thread = t;
        m_flight[0].need = need[t];
        m_last = t;
        m_bthread = t;
        m_btrace = list[t][0].trace;
        m_bctx = list[t][0].ctx;
        m_bcount = cand_n[t];
        m_bint = need[t].int_dsts;
        m_bfp = need[t].fp_dsts;
        for (int k = 0; k < cand_n[t]; k++) m_blane[k] = cand[t][k];
        n_bundles++;
        n_uops += cand_n[t];
        n_uops_thread[t] += cand_n[t];
        if (!m_btrace) n_decode++;
        if (mq[t].size() == 0) n_bypass++;
        if (m_btrace && cand_n[t] > from_first[t]) n_cross++;
        if (m_btrace && cand_n[t] < BundleWidth && cand_n[t] == whole_n[t]) begin
          automatic int held;
          held = list[t][0].count - list[t][0].used;
          if (list[t].size() > 1 && list[t][1].trace) held += list[t][1].count;
          if (held >= BundleWidth && live_max * BundleWidth <= BundleMaxLiveIns) n_short++;
        end
        // Consume
        if (!list[t][0].trace) void'(list[t].pop_front());
        else begin
          automatic int left = list[t][0].count - list[t][0].used;
          if (cand_n[t] >= left) begin
            automatic int rest = cand_n[t] - left;
            void'(list[t].pop_front());
            if (rest > 0) begin
              list[t][0].used = rest;
              if (rest == list[t][0].count) void'(list[t].pop_front());
            end
          end else list[t][0].used += cand_n[t];
        end
      end
      for (int t = 0; t < NumThreads; t++) begin
        if (line_in[t]) m_parity[t] = !m_parity[t];
        if (drop[t]) begin
          mq[t].delete();
        end else begin
          mq[t] = list[t];
          if (group_in[t]) begin
            item_t g;
            g.trace = 0;
            g.count = $countones(dec_valid);
            g.used = 0;
            g.parity = 0;
            g.ctx = dec_ctx;
            g.fetch_id = dec_fetch_id[0];
            for (int k = 0; k < DecodeWidth; k++) begin
              g.guop[k] = dec_uop[k];
              g.gfid[k] = dec_fetch_id[k];
              g.gstart[k] = dec_block_start[k];
              g.gend[k] = dec_block_end[k];
            end
            mq[t].push_back(g);
          end
        end
        if ((flush_if.valid[t] && flush_if.all[t]) || (sel && pick == t)) m_window[t] = 0;
        if (sel && pick == t && flush_if.valid[t] && !flush_if.all[t]) n_flush_pick++;
        else m_window[t] = {m_window[t][0], redirect[t]};
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Front end model: one request a cycle, a line in the next cycle
  bit       f1_pending;
  int       f1_thread;
  int       line_len_min = 1, line_len_max = 16;
  int       first_rate = 25;
  bit [1:0] trace_mode = 2'b11;
  bit [1:0] decode_mode = 2'b00;
  int       request_rate = 80;
  int       decode_rate = 50;
  int       flush_rate = 0;
  int       resolve_rate = 0;
  int       hold_rate = 0;
  bit       tight = 0;
  bit       repair_rows = 0;
  bit       repair_banks = 0;
  bit       repair_tags = 0;
  bit       paired_rows = 0;

  function automatic tline_t random_line(int count);
    tline_t line;
    logic [$bits(tline_t)-1:0] bits;
    int slot_of[TraceMaxBranches];
    for (int i = 0; i < $bits(tline_t); i += 32) bits[i+:32] = $urandom;
    line = bits;
    line.head.count = 5'(count);
    line.head.branches = 2'($urandom_range(0, count < 3 ? count : 3));
    for (int k = 0; k < TraceMaxBranches; k++) line.head.exit_slot[k] = slot_idx_t'(k < int'(line.head.branches) ? 0 : $urandom);
    if (line.head.branches != 0) begin
      int next = 0;
      for (int k = 0; k < int'(line.head.branches); k++) begin
        next = $urandom_range(next, count - int'(line.head.branches) + k);
        line.head.exit_slot[k] = slot_idx_t'(next);
        next++;
      end
    end
    for (int s = 0; s < count; s++) begin
      int firsts = 0;
      for (int i = 0; i < NumSrcs; i++) begin
        src_kind_e kind;
        kind = src_kind_e'($urandom_range(0, 3));
        if (kind == SrcLiveFirst && $urandom_range(0, 99) >= first_rate) kind = SrcLiveIn;
        if ($urandom_range(0, 99) < first_rate - 25) kind = SrcLiveFirst;
        if (kind == SrcLocal && s == 0) kind = SrcLiveIn;
        if (kind == SrcLiveFirst && firsts >= live_max) kind = SrcLiveIn;
        line.slot[s].src[i].kind = kind;
        if (kind == SrcLocal) line.slot[s].src[i].value = 6'($urandom_range(0, s - 1));
        if (kind == SrcLiveFirst) firsts++;
      end
      line.slot[s].first_uses = 2'(firsts);
      line.slot[s].fu = fu_e'($urandom_range(0, 12));
    end
    return line;
  endfunction

  function automatic uop_t random_uop();
    uop_t u = random_uop_bits();
    u.fu = fu_e'($urandom_range(0, 12));
    return u;
  endfunction

  task automatic set_avail(bit plenty);
    for (int t = 0; t < NumThreads; t++) begin
      avail_if.int_free[t] = plenty ? 8'd97 : 8'($urandom_range(0, 12));
      avail_if.fp_free[t] = plenty ? 8'd64 : 8'($urandom_range(0, 8));
      avail_if.int_free_repair[t] = plenty ? 8'd97 : 8'($urandom_range(0, 12));
      avail_if.fp_free_repair[t] = plenty ? 8'd64 : 8'($urandom_range(0, 8));
      avail_if.rows_used[t] = plenty ? 6'd0 : 6'($urandom_range(0, 30));
      avail_if.tail_slots[t] = 3'($urandom_range(0, 4));
      avail_if.sched_used[t] = plenty ? 7'd0 : 7'($urandom_range(0, 50));
      avail_if.load_credits[t] = plenty ? 5'd24 : 5'($urandom_range(0, 8));
      avail_if.store_credits[t] = plenty ? 5'd16 : 5'($urandom_range(0, 6));
      for (int b = 0; b < NumBanks; b++)
        m_bank_count[b][t] = plenty ? 0 : $urandom_range(0, 18);
      ctrl_if.rob_cap[t] = plenty ? 6'd28 : 6'($urandom_range(0, 63));
      ctrl_if.sched_cap[t] = plenty ? 7'd48 : 7'($urandom_range(0, 60));
    end
    avail_if.rows_free = plenty ? 6'd56 : 6'($urandom_range(0, 20));
    for (int b = 0; b < NumBanks; b++)
      if (m_bank_count[b][0] + m_bank_count[b][1] > BankEntries)
        m_bank_count[b][1] = BankEntries - m_bank_count[b][0];
    show_bank_rooms();
  endtask

  task automatic idle_inputs();
    dec_valid = '0;
    dec_thread = 0;
    dec_ctx = '0;
    dec_uop = '0;
    dec_fetch_id = '0;
    dec_block_start = '0;
    dec_block_end = '0;
    rename_hold = '0;
    line_if.valid = 0;
    line_if.thread = 0;
    line_if.line = '0;
    line_if.fetch_id = '0;
    line_if.ctx = '0;
    flush_if.valid = '0;
    flush_if.all = '0;
    flush_if.age = '0;
    flush_if.invalidate = 0;
    flush_if.arch_map = '0;
    flush_if.oldest_valid = '0;
    flush_if.oldest_age = '0;
    resolve_if.early_valid = '0;
    resolve_if.early_res = '0;
    rename_if.valid = 0;
    rename_if.thread = 0;
    rename_if.lane_valid = '0;
    rename_if.lane = '0;
    avail_if.lane_bank = '0;
    ctrl_if.trace_en = 1;
    ctrl_if.thread_en = 2'b11;
    ctrl_if.policy_rr = 0;
    ctrl_if.replay_threshold = '0;
    ctrl_if.replay_window = '0;
    ctrl_if.decode_hysteresis = '0;
    ctrl_if.decode_en = 2'b11;
    ctrl_if.tc_clock_en = 1;
    ctrl_if.fill_clock_en = 1;
    set_avail(1);
    f1_pending = 0;
  endtask

  // One cycle of stimulus, set at the falling edge
  bit group_hold;
  bit stim_d_valid;
  int stim_d_thread;
  int stim_d_lanes[BoundBanks];
  bit [1:0] stim_cut;
  age_t stim_cut_age[NumThreads];

  task automatic drive_cycle();
    bit [1:0] redirect, ok;
    @(negedge clk);

    // Events of this cycle
    // A partial flush follows an accepted mispredict by one cycle, as the
    // reorder buffer shows it
    for (int t = 0; t < NumThreads; t++) begin
      flush_if.valid[t] = stim_cut[t] || $urandom_range(0, 999) < flush_rate;
      flush_if.all[t] = !stim_cut[t] || $urandom_range(0, 3) == 0;
      flush_if.age[t] = stim_cut[t] ? stim_cut_age[t] : age_t'($urandom);
    end
    resolve_if.early_res[0].age = age_t'($urandom);
    resolve_if.early_res[1].age = age_t'($urandom);
    resolve_if.early_valid = {$urandom_range(0, 999) < resolve_rate, $urandom_range(0, 999) < resolve_rate};
    resolve_if.early_res[0].mispredict = $urandom_range(0, 3) != 0;
    resolve_if.early_res[1].mispredict = $urandom_range(0, 3) != 0;
    // The early lane comes filtered against this cycle's flush
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_if.valid[t] && (flush_if.all[t] || !age_younger(flush_if.age[t],
          resolve_if.early_res[t].age))) begin
        resolve_if.early_valid[t] = 1'b0;
      end
    end
    rename_hold = {$urandom_range(0, 99) < hold_rate, $urandom_range(0, 99) < hold_rate};
    if (tight && $urandom_range(0, 3) == 0) set_avail($urandom_range(0, 2) == 0);

    // Checkpoints of resolutions and of the bundle in D, few of them so that
    // records are read, and held rows that move against a short pool
    if (repair_rows) begin
      for (int t = 0; t < NumThreads; t++) begin
        avail_if.rows_used[t] = 6'((paired_rows && t == 0) ? 2 : $urandom_range(2, 24));
        avail_if.tail_slots[t] = 3'($urandom_range(0, 4));
      end
      avail_if.rows_free = paired_rows ? 6'd0 : 6'($urandom_range(0, 2));
    end
    // Few tags free against more once the repair heads are restored
    if (repair_tags) begin
      for (int t = 0; t < NumThreads; t++) begin
        avail_if.int_free[t] = 8'($urandom_range(0, 2));
        avail_if.fp_free[t] = 8'($urandom_range(0, 2));
        avail_if.int_free_repair[t] = 8'($urandom_range(0, 12));
        avail_if.fp_free_repair[t] = 8'($urandom_range(0, 8));
      end
    end
    if (repair_rows || repair_banks || repair_tags) begin
      for (int t = 0; t < NumThreads; t++) begin
        resolve_if.early_res[t].ckpt.valid = $urandom_range(0, 3) != 0;
        resolve_if.early_res[t].ckpt.id = ckpt_id_t'($urandom_range(0, 3));
        resolve_if.early_res[t].ckpt.exit = 2'($urandom_range(0, 3));
      end
      // Paired, thread 1 repairs whenever thread 0 resolves
      if (paired_rows && resolve_if.early_valid[0] && !flush_if.valid[1]) begin
        resolve_if.early_valid[1] = 1'b1;
        resolve_if.early_res[1].mispredict = 1'b1;
        resolve_if.early_res[1].ckpt.valid = 1'b1;
      end
      rename_if.valid = 1'($urandom_range(0, 1));
      rename_if.thread = thread_t'($urandom_range(0, 1));
      rename_if.lane_valid = BundleWidth'((1 << $urandom_range(1, BundleWidth)) - 1);
      for (int k = 0; k < BundleWidth; k++) begin
        rename_if.lane[k].ckpt.valid = 1'($urandom_range(0, 1));
        rename_if.lane[k].ckpt.id = ckpt_id_t'($urandom_range(0, 3));
        rename_if.lane[k].ckpt.exit = 2'($urandom_range(0, 3));
        avail_if.lane_bank[k] = 2'($urandom_range(0, NumBanks - 1));
      end
    end

    // Held entries of the integer banks that take the lanes of last cycle's
    // bundle in D and lose at most one a cycle, against full banks, so that
    // both a record's lanes and its later counts bound a repair, and that jump
    // now and then, so that a bound below the held count can let a bundle
    // through
    if (repair_banks) begin
      for (int b = 0; b < BoundBanks; b++) begin
        if ($urandom_range(0, 15) == 0) begin
          m_bank_count[b][0] = $urandom_range(8, 18);
          m_bank_count[b][1] = $urandom_range(0, BankEntries - m_bank_count[b][0]);
        end else begin
          for (int t = 0; t < NumThreads; t++) begin
            if (stim_d_valid && stim_d_thread == t) m_bank_count[b][t] += stim_d_lanes[b];
            m_bank_count[b][t] -= $urandom_range(0, 1);
            if (m_bank_count[b][t] < 0) m_bank_count[b][t] = 0;
            if (m_bank_count[b][t] > 18) m_bank_count[b][t] = 18;
          end
          if (m_bank_count[b][0] + m_bank_count[b][1] > BankEntries)
            m_bank_count[b][1] = BankEntries - m_bank_count[b][0];
        end
      end
      stim_d_valid = rename_if.valid;
      stim_d_thread = int'(rename_if.thread);
      for (int b = 0; b < BoundBanks; b++) begin
        stim_d_lanes[b] = 0;
        for (int k = 0; k < BundleWidth; k++)
          if (rename_if.lane_valid[k] && int'(avail_if.lane_bank[k]) == b) stim_d_lanes[b]++;
      end
      show_bank_rooms();
    end

    // F2: the line requested last cycle
    line_if.valid = f1_pending;
    if (f1_pending) begin
      line_if.thread = thread_t'(f1_thread);
      line_if.line = random_line($urandom_range(line_len_min, line_len_max));
      line_if.fetch_id = fetch_id_t'($urandom);
      line_if.ctx = ctx_t'($urandom);
      incoming.trace = 1;
      incoming.line = line_if.line;
      incoming.count = int'(line_if.line.head.count);
      incoming.used = 0;
      incoming.fetch_id = line_if.fetch_id;
      incoming.ctx = line_if.ctx;
    end

    // F1: a request is taken under the rule of the trace cache
    for (int t = 0; t < NumThreads; t++) begin
      redirect[t] = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict &&
                    !(flush_if.valid[t] && (flush_if.all[t] || !age_younger(flush_if.age[t], resolve_if.early_res[t].age)));
      stim_cut[t] = redirect[t];
      stim_cut_age[t] = resolve_if.early_res[t].age + age_t'(1);
    end
    // The rename hold rises with an accepted mispredict, as the checkpoints raise it
    rename_hold = rename_hold | redirect;
    #1;
    for (int t = 0; t < NumThreads; t++) begin
      bit f2_line;
      f2_line = line_if.valid && line_if.thread == t;
      ok[t] = trace_mode[t] && !flush_if.valid[t] &&
              (redirect[t] || (int'(line_if.lines_free[t]) > int'(f2_line) && !redirect[1-t] &&
                               !(group_hold && dec_valid != '0 && int'(dec_thread) == t)));
    end
    f1_pending = 0;
    if (ok != 0 && $urandom_range(0, 99) < request_rate) begin
      f1_pending = 1;
      f1_thread = (ok == 2'b11) ? $urandom_range(0, 1) : ok[1];
    end

    // Decode group, held until taken
    if (!group_hold) begin
      dec_valid = '0;
      if (decode_mode != 0 && $urandom_range(0, 99) < decode_rate) begin
        automatic int n = $urandom_range(1, DecodeWidth);
        dec_thread = (decode_mode == 2'b11) ? thread_t'($urandom_range(0, 1)) : thread_t'(decode_mode[1]);
        dec_ctx = ctx_t'($urandom);
        for (int k = 0; k < DecodeWidth; k++) begin
          dec_valid[k] = k < n;
          dec_uop[k] = random_uop();
          dec_fetch_id[k] = fetch_id_t'($urandom);
          dec_block_start[k] = $urandom_range(0, 3) == 0;
          dec_block_end[k] = $urandom_range(0, 3) == 0;
        end
        group_hold = 1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (dec_valid != 0 && dec_ready[dec_thread]) group_hold <= 0;
  end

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

  task automatic drain();
    int saved_rate = request_rate;
    request_rate = 0;
    decode_rate = 0;
    run(20);
    request_rate = saved_rate;
  endtask

  // ===========================================================================
  // Outputs in reset, also before the first clock edge
  // ===========================================================================

  task automatic check_reset_outputs(string when);
    if (bundle_if.valid !== 1'b0) fail($sformatf("bundle valid %b in reset (%s)", bundle_if.valid, when));
    if (dec_ready !== '0) fail($sformatf("decode ready %b in reset (%s)", dec_ready, when));
    if (line_if.block_done !== '0) fail($sformatf("block done %b in reset (%s)", line_if.block_done, when));
    if (event_if.renamed !== '0 || event_if.trace_renamed !== '0)
      fail($sformatf("rename event in reset (%s)", when));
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
  // Directed cases
  // ===========================================================================

  // Sixteen-uop lines with one live-in each, requested every cycle, no decode
  task automatic full_lines(bit [1:0] threads);
    trace_mode = threads;
    decode_mode = 2'b00;
    line_len_min = 16;
    line_len_max = 16;
    live_max = 1;
    request_rate = 100;
  endtask

  // Resolutions off, plenty of everything, pipe drained
  task automatic end_case();
    resolve_rate = 0;
    set_avail(1);
    drain();
  endtask

  task automatic case_throughput();
    int start_uops, start_cycle, refused;
    full_lines(2'b01);
    run(10);
    start_uops = n_uops;
    start_cycle = cycle;
    refused = n_refused[0];
    n_short = 0;
    run(300);
    refused = n_refused[0] - refused;
    if (n_short != 0) fail($sformatf("%0d bundles under six uops with six held", n_short));
    if (n_uops - start_uops < BundleWidth * (300 - refused))
      fail($sformatf("one thread renamed %0d uops in 300 cycles, %0d of them refused for resources",
                     n_uops - start_uops, refused));
    $display("throughput 16-uop lines: %0.2f uops a cycle, %0d cycles refused for resources",
             real'(n_uops - start_uops) / 300.0, refused);
    // Nine-uop lines need bundles across a line boundary
    line_len_min = 9;
    line_len_max = 9;
    start_uops = n_uops;
    start_cycle = n_cross;
    run(300);
    if (n_cross == start_cycle) fail("no bundle crossed a line boundary");
    if (n_short != 0) fail($sformatf("%0d bundles under six uops with six held", n_short));
    $display("throughput 9-uop lines: %0.2f uops a cycle", real'(n_uops - start_uops) / 300.0);
    drain();
  endtask

  task automatic case_live_ins();
    int stops;
    trace_mode = 2'b11;
    line_len_min = 16;
    line_len_max = 16;
    live_max = 3;
    first_rate = 100;
    stops = n_livein_stop;
    run(300);
    first_rate = 25;
    if (n_livein_stop == stops) fail("no bundle ended at the live-in limit");
    drain();
  endtask

  // A repairing thread's first line bypasses an empty queue and wins R1, picked
  // in the cycle of the partial flush so that it enters R1 in repair cycle 2
  task automatic case_repair_priority();
    int prio;
    int flush_picks;
    trace_mode = 2'b11;
    line_len_min = 4;
    line_len_max = 16;
    resolve_rate = 30;
    prio = n_prio;
    flush_picks = n_flush_pick;
    run(2000);
    resolve_rate = 0;
    if (n_prio == prio) fail("repair priority never applied");
    if (n_flush_pick == flush_picks) fail("no thread picked in the cycle of its partial flush");
    drain();
  endtask

  // A thread at the smallest caps, its tail row held with one free slot and its
  // uops drained, still takes full bundles
  task automatic case_minimum_caps();
    int start_uops;
    full_lines(2'b01);
    set_avail(1);
    avail_if.rows_used[0] = 6'd1;
    avail_if.tail_slots[0] = 3'd1;
    start_uops = n_uops_thread[0];
    for (int cap = 0; cap <= 2; cap++) begin
      ctrl_if.rob_cap[0] = 6'(cap);
      ctrl_if.sched_cap[0] = 7'(cap * 3);
      run(100);
    end
    if (n_uops_thread[0] - start_uops < 300)
      fail($sformatf("thread 0 at the smallest caps renamed %0d uops in 300 cycles",
                     n_uops_thread[0] - start_uops));
    end_case();
  endtask

  // A thread whose ROB cap is the register maximum stops at the ceiling, which
  // leaves the other thread the rows of a full bundle beside its tail row
  task automatic case_full_cap();
    int start_uops[NumThreads];
    int held;
    int beyond;
    full_lines(2'b11);
    set_avail(1);
    ctrl_if.rob_cap[0] = '1;
    ctrl_if.sched_cap[0] = '1;
    held = n_ceiling;
    for (int t = 0; t < NumThreads; t++) start_uops[t] = n_uops_thread[t];
    for (int used = RobRows - 8; used <= RobRows - 3; used++) begin
      avail_if.rows_used[0] = 6'(used);
      avail_if.rows_used[1] = 6'd1;
      avail_if.tail_slots[0] = 3'd0;
      avail_if.tail_slots[1] = 3'd1;
      avail_if.rows_free = 6'(RobRows - used - 1);
      run(50);
    end
    beyond = n_uops_thread[0];
    run(50);
    if (n_uops_thread[0] != beyond)
      fail($sformatf("thread 0 renamed %0d uops holding the ceiling's rows", n_uops_thread[0] - beyond));
    if (n_ceiling == held) fail("no bundle of thread 0 held at the ROB cap ceiling");
    if (n_uops_thread[1] - start_uops[1] < 6 * 30)
      fail($sformatf("thread 1 renamed %0d uops in 350 cycles beside a thread at the full ROB cap",
                     n_uops_thread[1] - start_uops[1]));
    $display("full cap: thread 0 %0d uops, thread 1 %0d uops, %0d held at the ceiling",
             n_uops_thread[0] - start_uops[0], n_uops_thread[1] - start_uops[1], n_ceiling - held);
    end_case();
  endtask

  // A repairing thread with one free row beside a three-slot tail row is
  // refused a bundle of five or six uops in the cycle of its partial flush
  task automatic case_flush_tail();
    int cuts;
    full_lines(2'b01);
    resolve_rate = 30;
    set_avail(1);
    avail_if.rows_free = 6'd1;
    avail_if.tail_slots[0] = 3'd3;
    cuts = n_tail_cut;
    run(3000);
    if (n_tail_cut == cuts) fail("no bundle met a tail row closed by its partial flush");
    end_case();
  endtask

  // A repairing thread whose squashed bundles would fill its bank room is
  // still picked in the cycle of its partial flush, since they no longer count
  task automatic case_repair_dead_bundles();
    int dead_fits;
    full_lines(2'b01);
    resolve_rate = 30;
    set_avail(1);
    m_bank_count[0][0] = 10;
    m_bank_count[1][0] = 10;
    show_bank_rooms();
    dead_fits = n_dead_fit;
    run(3000);
    if (n_dead_fit == dead_fits) fail("no repair pick that squashed bundles would have refused");
    end_case();
  endtask

  // A repairing thread short of room for its whole trace bundle takes the
  // part that fits and leaves the rest in its queue. One free ROB row holds
  // four of the six uops.
  task automatic case_repair_prefix();
    int prefixes;
    full_lines(2'b01);
    resolve_rate = 30;
    set_avail(1);
    avail_if.rows_free = 6'd1;
    avail_if.tail_slots[0] = 3'd0;
    prefixes = n_prefix;
    run(3000);
    if (n_prefix == prefixes) fail("no repair bundle cut to the room");
    end_case();
  endtask

  // A repairing thread whose held rows fill the pool is picked in repair
  // cycle 1 or 2 when the record of its branch's exit leaves room for the
  // bundle. Paired, thread 0 holds as few rows as its records and the pool is
  // empty, so that only the rows freed by a repair of thread 1 in the same
  // cycle can cover the bundle.
  task automatic case_repair_rows(bit paired);
    int bound_fits;
    int late_fits;
    int paired_fits;
    full_lines(2'b01);
    paired_rows = paired;
    resolve_rate = 30;
    set_avail(1);
    repair_rows = 1;
    bound_fits = n_row_bound;
    late_fits = n_row_bound_late;
    paired_fits = n_paired_rows;
    run(3000);
    repair_rows = 0;
    paired_rows = 0;
    rename_if.valid = 0;
    resolve_if.early_res = '0;
    if (paired && n_paired_rows == paired_fits)
      fail("no pick that only the rows freed by the other thread's repair let through");
    if (n_row_bound == bound_fits) fail("no repair pick that only the bound of its ROB rows let through");
    if (n_row_bound_late == late_fits) fail("no pick in repair cycle 2 that only the bound of its ROB rows let through");
    $display("repair rows: %0d picks by the bound, %0d of them in cycle 2, %0d by the other thread's rows",
             n_row_bound - bound_fits, n_row_bound_late - late_fits, n_paired_rows - paired_fits);
    end_case();
  endtask

  // A repairing thread whose held entries fill its banks is picked in repair
  // cycle 1 when the record of its checkpoint leaves room for the bundle
  task automatic case_repair_banks();
    int bound_fits;
    full_lines(2'b01);
    resolve_rate = 30;
    set_avail(1);
    repair_banks = 1;
    bound_fits = n_bank_bound;
    run(20000);
    repair_banks = 0;
    rename_if.valid = 0;
    resolve_if.early_res = '0;
    set_avail(1);
    if (n_bank_bound == bound_fits) fail("no repair pick that only the bound of its bank entries let through");
    $display("repair banks: %0d picks by the bound", n_bank_bound - bound_fits);
    end_case();
  endtask

  // A repairing thread short of free tags is picked in repair cycle 1 when
  // the counts after the restore of its repair heads cover the bundle
  task automatic case_repair_tags();
    int bound_fits;
    full_lines(2'b01);
    resolve_rate = 30;
    set_avail(1);
    repair_tags = 1;
    bound_fits = n_tag_bound;
    run(3000);
    repair_tags = 0;
    rename_if.valid = 0;
    resolve_if.early_res = '0;
    set_avail(1);
    if (n_tag_bound == bound_fits) fail("no repair pick that only the tag counts after the restore let through");
    $display("repair tags: %0d picks by the counts after the restore", n_tag_bound - bound_fits);
    end_case();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    group_hold = 0;
    idle_inputs();
    repeat (4) @(negedge clk);
    check_en = 1;
    rst_n = 1;

    // Access in the first cycle after reset
    dec_valid = 4'b0011;
    dec_thread = 0;
    dec_block_start = 4'b0001;
    dec_block_end = 4'b0010;
    dec_uop[0] = random_uop();
    dec_uop[1] = random_uop();
    group_hold = 1;
    @(posedge clk);
    if (!dec_ready[0]) fail("decode not ready in the first cycle after reset");

    case_throughput();
    case_live_ins();
    case_repair_priority();
    case_minimum_caps();
    case_full_cap();
    case_flush_tail();
    case_repair_dead_bundles();
    case_repair_prefix();
    case_repair_rows(0);
    case_repair_rows(1);
    case_repair_banks();
    case_repair_tags();

    // Random mixes
    for (int phase = 0; phase < 8; phase++) begin
      trace_mode = 2'($urandom_range(0, 3));
      decode_mode = ~trace_mode;
      line_len_min = 1;
      line_len_max = 16;
      live_max = 3;
      request_rate = $urandom_range(30, 100);
      decode_rate = $urandom_range(30, 100);
      flush_rate = $urandom_range(0, 20);
      resolve_rate = $urandom_range(0, 30);
      hold_rate = $urandom_range(0, 20);
      tight = phase % 2;
      ctrl_if.policy_rr = phase[1];
      ctrl_if.thread_en = (phase == 5) ? 2'b01 : 2'b11;
      if (!tight) set_avail(1);
      run(3000);
      drain();
      if (phase == 3) begin
        // Reset in mid-traffic
        request_rate = 90;
        decode_rate = 90;
        run(50);
        for (int i = 0; i < 200 && !m_bvalid; i++) run(1);
        if (!m_bvalid) fail("no bundle in R1 to meet the reset");
        // A bundle in R1 when rst_n falls is not shown
        rst_n = 0;
        #1;
        check_reset_outputs("bundle in R1");
        repeat (3) @(negedge clk);
        rst_n = 1;
        f1_pending = 0;
        run(50);
        drain();
      end
    end

    // Flushes and resolutions in most cycles, so that lines meet partial flushes and
    // resolutions of squashed uops
    trace_mode = 2'b11;
    decode_mode = 2'b00;
    request_rate = 100;
    flush_rate = 300;
    resolve_rate = 300;
    hold_rate = 10;
    tight = 0;
    set_avail(1);
    ctrl_if.thread_en = 2'b11;
    run(3000);
    flush_rate = 0;
    resolve_rate = 0;
    drain();

    if (n_share_fit == 0) fail("no pick that needed the bank share rules");
    if (n_sum_fit == 0) fail("no pick past an integer bank overdrawn by ALU uops in flight");
    $display("tb_dsc_tsel: %0d bundles, %0d uops (%0d/%0d), %0d across lines, %0d live-in stops, %0d priority, %0d bypass, %0d decode, %0d closed tails, %0d at the ROB ceiling, %0d repairs past dead bundles, %0d repair prefixes, %0d by the bank share rules, %0d past an overdrawn integer bank",
             n_bundles, n_uops, n_uops_thread[0], n_uops_thread[1], n_cross, n_livein_stop, n_prio,
             n_bypass, n_decode, n_tail_cut, n_ceiling, n_dead_fit, n_prefix, n_share_fit, n_sum_fit);
    if (errors == 0) begin
      $display("PASS tb_dsc_tsel");
      $finish;
    end else begin
      $display("FAIL tb_dsc_tsel: %s", first_error);
      $fatal(1);
    end
  end

endmodule
