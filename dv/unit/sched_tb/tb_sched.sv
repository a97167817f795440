// =============================================================================
// tb_sched.sv : dispatch, select and replay against a wakeup model
// =============================================================================

`timescale 1ns / 1ps

module tb_sched;
  import dsc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MaxUops      = 65536;
  localparam int PcBase       = 'h1000;
  localparam int ReissueLimit = 2 * BankEntries;
  localparam int QuarantineCycles = 12;
  localparam int NoCycle      = -1000000;

  localparam int OutcomeHit      = 0;
  localparam int OutcomeMiss     = 1;
  localparam int OutcomeConflict = 2;

  string test_name;
  int    seed;
  int    max_cycles;
  int    errors;
  int    cyc;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dsc_rename_if  rename_if ();
  dsc_rob_if     rob_if ();
  dsc_sched_if   sched_if ();
  dsc_wake_if    wake_if ();
  dsc_poison_if  poison_if ();
  dsc_capture_if capture_if ();
  dsc_avail_if   avail_if ();
  dsc_flush_if   flush_if ();
  dsc_event_if   event_if ();
  dsc_ctrl_if    ctrl_if ();
  dsc_resolve_if resolve_if ();

  logic          [NumIssuePorts-1:0]   iss_valid;
  issue_t        [NumIssuePorts-1:0]   iss;
  logic          [ NumLateLanes-1:0]   late_valid;
  late_wake_t    [ NumLateLanes-1:0]   late;
  logic          [  BundleWidth-1:0]   lsq_alloc_valid;
  lsq_alloc_t    [  BundleWidth-1:0]   lsq_alloc;
  logic          [   NumThreads-1:0][1:0] lsq_load_credit_return;
  logic          [   NumThreads-1:0]   lsq_store_credit_return;
  logic          [ NumLoadPorts-1:0]   ld_resp_valid;
  load_outcome_e [ NumLoadPorts-1:0]   ld_resp;
  logic          [   NumThreads-1:0]   res_valid;
  resolve_t      [   NumThreads-1:0]   res;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  dsc_disp u_disp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rename_if              (rename_if),
      .rob_if                 (rob_if),
      .sched_if               (sched_if),
      .wake_if                (wake_if),
      .poison_if              (poison_if),
      .capture_if             (capture_if),
      .avail_if               (avail_if),
      .flush_if               (flush_if),
      .lsq_alloc_valid        (lsq_alloc_valid),
      .lsq_alloc              (lsq_alloc),
      .lsq_load_credit_return (lsq_load_credit_return),
      .lsq_store_credit_return(lsq_store_credit_return)
  );

  dsc_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .sched_if  (sched_if),
      .wake_if   (wake_if),
      .poison_if (poison_if),
      .flush_if  (flush_if),
      .event_if  (event_if),
      .iss_valid (iss_valid),
      .iss       (iss),
      .late_valid(late_valid),
      .late      (late)
  );

  dsc_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .poison_if    (poison_if),
      .resolve_if   (resolve_if),
      .flush_if     (flush_if),
      .ctrl_if      (ctrl_if),
      .event_if     (event_if),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp      (ld_resp),
      .res_valid    (res_valid),
      .res          (res),
      .poison_clear (),
      .poison_cancel()
  );

  // ===========================================================================
  // Uop records
  // ===========================================================================

  typedef struct {
    fu_e       fu;
    op_t       op;
    areg_ref_t dst;
    areg_ref_t src0;
    areg_ref_t src1;
    areg_ref_t src2;
    int        outcome;
    int        late_delay;
    int        seq;
  } spec_t;

  class Rec;
    int        seq;
    int        thread;
    ren_uop_t  ren;
    int        outcome;
    int        late_delay;
    int        present_cycle = NoCycle;
    bit        seen_rob;
    rob_id_t   rob_id;
    age_t      age;
    int        disp_cycle = NoCycle;
    int        bank = -1;
    bit        in_sched;
    bit        waiting;
    bit        squashed;
    int        squash_cycle = NoCycle;
    bit        committed;
    bit [2:0]  op_ready;
    int        op_ready_at[3];
    poison_t   op_poison[3];
    int        ready_since = NoCycle;
    bit        stuck_reported;
    int        issue_cycle = NoCycle;
    int        issue_port = -1;
    int        issues;
    int        cancels;
    poison_t   poison;
    poison_t   issue_poison;
    int        load_bit = -1;
    int        outcome_cycle = NoCycle;
    bit        outcome_acted;
    bit        missed;
    int        bcast_cycle = NoCycle;
    bit        bcast_killed;
    int        late_due = NoCycle;
    bit        late_done;
    int        late_cycle = NoCycle;
    int        res_due = NoCycle;
    int        done_cycle = NoCycle;
  endclass

  Rec rec[int];
  int next_seq;
  int seq_of_pc[longint];

  // Per-thread program order of uops seen on the ROB interface
  int order_q[NumThreads][$];

  // ===========================================================================
  // Model state
  // ===========================================================================

  bit      tbl_ready[NumTags];
  poison_t tbl_poison[NumTags];

  // Port reservations, keyed by cycle * 16 + port
  int      bc_res[longint];
  int      comp_res[longint];

  // Loads by select cycle and port, keyed like the reservations
  int      ld_issue[longint];

  // Poison bits: owner sequence number or -1
  int      bit_owner[PoisonWidth];
  int      exp_owner[PoisonWidth];

  // Finished uops, dropped from the records some cycles later
  int      retired_seq[$];
  int      retired_cycle[$];
  int      rob_owner[int];

  // Bits acting this cycle and next cycle
  poison_t cur_clear;
  poison_t cur_cancel;
  poison_t exp_clear_next;
  poison_t exp_cancel_next;
  poison_t dontcare_next;

  // Renamer per thread
  ptag_t   spec_map[NumThreads][NumArchRegs];
  ptag_t   arch_map[NumThreads][NumArchRegs];
  ptag_t   free_int[NumThreads][$];
  ptag_t   free_fp[NumThreads][$];
  ptag_t   held_tag[$];
  int      held_until[$];
  int      held_thread[$];

  // ROB rows seen per row: columns written and uops still live
  bit [RobCols-1:0] row_cols[RobRows];
  int      row_live[RobRows];
  int      row_thread[RobRows];
  bit [RobRows-1:0] release_next;

  // Credits owed back to the LSQ
  int      load_owed[NumThreads];
  int      store_owed[NumThreads];

  // Resolutions presented and expected on the replay output
  resolve_t res_exp[NumThreads][$];
  int       res_exp_cycle[NumThreads][$];

  // Stimulus state
  spec_t   pending_q[NumThreads][$];
  int      pending_thread_q[$];
  int      pending_count_q[$];
  bit      random_traffic;
  int      random_flush_rate;
  int      random_miss_rate;
  int      random_serial;
  int      dispatch_rate;
  int      last_need_uops;
  int      last_need_thread;
  bit      ahead_valid;
  // Source tags that the bundle announced in R3 will carry, for dispatch's early table read
  ptag_ref_t [BundleWidth-1:0][NumSrcs-1:0] ahead_src_tag;
  int      ahead_thread;
  int      ahead_count;
  bit      flush_now;
  int      flush_thread;
  bit      flush_all_now;
  age_t    flush_age_now;
  int      flush_req_seq;
  bit      flush_req_all;
  bit      flush_req;
  int      flush_req_thread;

  // Coverage of the directed cases
  int      count_issue;
  int      count_bcast_meet;
  int      count_clears;
  int      count_cancels;
  int      count_flushes;
  int      count_collide_masked;
  bit      debug;
  int      lsq_misplaced;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Helpers that read nothing but their arguments are kept out of line. Each
  // inlined call was a copy in the one cycle process, which grew to 5 MB of C++.

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR  cycle %0d  %s", cyc, text);
  endfunction

  function automatic int ti(ptag_t tag);
    /*verilator no_inline_task*/
    return int'(tag_index(tag));
  endfunction

  function automatic bit port_takes(int port, fu_e fu);
    /*verilator no_inline_task*/
    case (port)
      0: return fu inside {FuAlu, FuMul};
      1: return fu inside {FuAlu, FuDiv};
      2: return fu == FuAlu;
      3: return fu inside {FuAlu, FuBr, FuJal, FuJalr, FuCsr, FuSys};
      4, 5: return fu == FuLoad;
      6: return fu inside {FuStore, FuAmo};
      7: return fu == FuFpu;
      default: return fu inside {FuFpu, FuFdiv};
    endcase
  endfunction

  function automatic int port_bank(int port);
    /*verilator no_inline_task*/
    if (port < 2) return 0;
    if (port < 4) return 1;
    if (port < 7) return 2;
    return 3;
  endfunction

  function automatic bit bank_takes(int bank, fu_e fu);
    /*verilator no_inline_task*/
    case (fu)
      FuAlu: return bank < 2;
      FuMul, FuDiv: return bank == 0;
      FuBr, FuJal, FuJalr, FuCsr, FuSys: return bank == 1;
      FuLoad, FuStore, FuAmo: return bank == 2;
      default: return bank == 3;
    endcase
  endfunction

  // Broadcast offset, or -1 for uops that use the late-wakeup port
  function automatic int bc_off(fu_e fu);
    int offset;
    lat_class_e lat;
    lat = lat_class(fu);
    offset = lat == LatClassLate ? -1 : bcast_offset(lat);
    return offset;
  endfunction

  function automatic int comp_off(fu_e fu);
    int offset;
    lat_class_e lat;
    lat = lat_class(fu);
    offset = lat == LatClassLate ? -1 : comp_offset(lat);
    return offset;
  endfunction

  function automatic longint key(int cycle, int port);
    /*verilator no_inline_task*/
    return longint'(cycle) * 16 + port;
  endfunction

  // A serializing uop issues from the cycle after the first cycle in which it
  // is the oldest uncommitted uop of its thread
  int      oldest_seq_now[NumThreads] = '{-1, -1};
  int      oldest_seq_prev[NumThreads] = '{-1, -1};

  function automatic bit serial_due(Rec r);
    if (!is_serializing(r.ren.uop.fu)) return 1'b1;
    return oldest_seq_now[r.thread] == r.seq && oldest_seq_prev[r.thread] == r.seq;
  endfunction

  function automatic bit serial_ok(Rec r);
    if (!is_serializing(r.ren.uop.fu)) return 1'b1;
    return flush_if.oldest_valid[r.thread] && flush_if.oldest_age[r.thread] == r.age;
  endfunction

  function automatic bit operands_ready(Rec r, int cycle);
    /*verilator no_inline_task*/
    for (int k = 0; k < NumSrcs; k++) begin
      if (!r.ren.src_tag[k].valid) continue;
      if (!r.op_ready[k] || r.op_ready_at[k] > cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic poison_t operand_poison(Rec r);
    /*verilator no_inline_task*/
    poison_t p = '0;
    for (int k = 0; k < NumSrcs; k++) if (r.ren.src_tag[k].valid) p |= r.op_poison[k];
    return p;
  endfunction

  // A load's broadcast carries its own bit beside its source poison
  function automatic poison_t bc_poison(Rec r);
    /*verilator no_inline_task*/
    poison_t p = r.poison;
    if (r.ren.uop.fu == FuLoad && r.load_bit >= 0) p[r.load_bit] = 1'b1;
    return p;
  endfunction

  // A conflicted load returns to waiting in the cycle its cancel acts and can be
  // selected again in that cycle, before the model's end of cycle marks it
  function automatic bit conflict_rewait(Rec r);
    if (r.ren.uop.fu != FuLoad || !r.in_sched || r.waiting || r.squashed || r.outcome == OutcomeMiss) return 1'b0;
    return r.load_bit >= 0 && cur_cancel[r.load_bit] && bit_owner[r.load_bit] == r.seq;
  endfunction

  function automatic bit pending_squash(Rec r);
    if (!flush_now || r.thread != flush_thread) return 1'b0;
    return flush_all_now || !age_younger(flush_age_now, r.age);
  endfunction

  // ===========================================================================
  // Renamer
  // ===========================================================================

  function automatic void renamer_reset();
    for (int t = 0; t < NumThreads; t++) begin
      int ibase = t * IntPregsPerThr;
      int fbase = t * FpPregsPerThr;
      free_int[t].delete();
      free_fp[t].delete();
      for (int r = 0; r < 31; r++) spec_map[t][r] = '{fp: 1'b0, idx: preg_idx_t'(ibase + r)};
      for (int r = 0; r < 32; r++) spec_map[t][31+r] = '{fp: 1'b1, idx: preg_idx_t'(fbase + r)};
      for (int i = 31; i < IntPregsPerThr; i++) free_int[t].push_back('{fp: 1'b0, idx: preg_idx_t'(ibase + i)});
      for (int i = 32; i < FpPregsPerThr; i++) free_fp[t].push_back('{fp: 1'b1, idx: preg_idx_t'(fbase + i)});
      arch_map[t] = spec_map[t];
    end
    held_tag.delete();
    held_until.delete();
    held_thread.delete();
  endfunction

  function automatic void hold_tag(int t, ptag_t tag, int release_cycle);
    held_tag.push_back(tag);
    held_until.push_back(release_cycle);
    held_thread.push_back(t);
  endfunction

  function automatic void release_held(int cycle);
    for (int i = held_tag.size() - 1; i >= 0; i--) begin
      if (held_until[i] > cycle) continue;
      if (held_tag[i].fp) free_fp[held_thread[i]].push_back(held_tag[i]);
      else free_int[held_thread[i]].push_back(held_tag[i]);
      held_tag.delete(i);
      held_until.delete(i);
      held_thread.delete(i);
    end
  endfunction

  function automatic ren_uop_t rename_spec(int t, spec_t s);
    ren_uop_t  ru;
    areg_ref_t srcs[3];
    ru = '0;
    srcs[0] = s.src0;
    srcs[1] = s.src1;
    srcs[2] = s.src2;
    ru.uop.pc = pc_t'(PcBase + 4 * s.seq);
    ru.uop.rvc = 1'b0;
    ru.uop.fu = s.fu;
    ru.uop.op = s.op;
    ru.uop.src[0] = s.src0;
    ru.uop.src[1] = s.src1;
    ru.uop.src[2] = s.src2;
    ru.uop.dst = s.dst;
    ru.uop.imm = uimm_t'($urandom);
    ru.uop.pred_taken = $urandom_range(0, 1);
    ru.fetch_id = fetch_id_t'(s.seq);
    ru.trace = 1'b0;
    for (int k = 0; k < NumSrcs; k++) begin
      if (is_renamed(srcs[k])) begin
        ru.src_tag[k].valid = 1'b1;
        ru.src_tag[k].tag = spec_map[t][map_index(srcs[k].areg)];
      end
    end
    if (is_renamed(s.dst)) begin
      ptag_t fresh;
      fresh = s.dst.areg.fp ? free_fp[t].pop_front() : free_int[t].pop_front();
      ru.dst_tag.valid = 1'b1;
      ru.dst_tag.tag = fresh;
      ru.prev_tag = spec_map[t][map_index(s.dst.areg)];
      spec_map[t][map_index(s.dst.areg)] = fresh;
    end
    if (s.fu inside {FuBr, FuJalr}) ru.ckpt = '{valid: 1'b1, id: ckpt_id_t'($urandom), exit: 2'($urandom)};
    return ru;
  endfunction

  // The source tags that rename_spec will give a bundle, without taking its tags
  function automatic void peek_src_tags(int t, spec_t specs[$],
                                        output ptag_ref_t [BundleWidth-1:0][NumSrcs-1:0] tags);
    ptag_t map[NumArchRegs];
    int    ints;
    int    fps;
    map  = spec_map[t];
    ints = 0;
    fps  = 0;
    tags = '0;
    foreach (specs[i]) begin
      areg_ref_t srcs[3];
      srcs[0] = specs[i].src0;
      srcs[1] = specs[i].src1;
      srcs[2] = specs[i].src2;
      for (int k = 0; k < NumSrcs; k++) begin
        if (is_renamed(srcs[k])) tags[i][k] = '{valid: 1'b1, tag: map[map_index(srcs[k].areg)]};
      end
      if (is_renamed(specs[i].dst)) begin
        if (specs[i].dst.areg.fp) begin
          map[map_index(specs[i].dst.areg)] = free_fp[t][fps];
          fps++;
        end else begin
          map[map_index(specs[i].dst.areg)] = free_int[t][ints];
          ints++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Uop specs
  // ===========================================================================

  function automatic areg_ref_t xreg(int num);
    /*verilator no_inline_task*/
    return '{valid: 1'b1, areg: '{fp: 1'b0, num: 5'(num)}};
  endfunction

  function automatic areg_ref_t freg(int num);
    /*verilator no_inline_task*/
    return '{valid: 1'b1, areg: '{fp: 1'b1, num: 5'(num)}};
  endfunction

  function automatic spec_t mk(fu_e fu, areg_ref_t dst, areg_ref_t src0 = '0, areg_ref_t src1 = '0,
                               areg_ref_t src2 = '0);
    /*verilator no_inline_task*/
    spec_t s;
    s.fu = fu;
    s.op = op_t'(fu == FuSys ? OpSysFence : $urandom_range(0, 255));
    s.dst = dst;
    s.src0 = src0;
    s.src1 = src1;
    s.src2 = src2;
    s.outcome = OutcomeHit;
    s.late_delay = 0;
    s.seq = -1;
    return s;
  endfunction

  function automatic areg_ref_t pick_x();
    /*verilator no_inline_task*/
    return xreg($urandom_range(1, 10));
  endfunction

  function automatic areg_ref_t pick_f();
    return freg($urandom_range(0, 7));
  endfunction

  function automatic spec_t random_spec();
    int w = $urandom_range(0, 99);
    spec_t s;
    if (w < 34) s = mk(FuAlu, ($urandom_range(0, 15) == 0) ? xreg(0) : pick_x(), pick_x(),
                       ($urandom_range(0, 1) != 0) ? pick_x() : '0);
    else if (w < 42) s = mk(FuMul, pick_x(), pick_x(), pick_x());
    else if (w < 45) s = mk(FuDiv, pick_x(), pick_x(), pick_x());
    else if (w < 52) s = mk(FuBr, '0, pick_x(), pick_x());
    else if (w < 54) s = mk(FuJal, xreg(1));
    else if (w < 56) s = mk(FuJalr, xreg(1), pick_x());
    else if (w < 70) s = mk(FuLoad, ($urandom_range(0, 3) == 0) ? pick_f() : pick_x(), pick_x());
    else if (w < 78) s = mk(FuStore, '0, pick_x(), ($urandom_range(0, 3) == 0) ? pick_f() : pick_x());
    else if (w < 90) s = mk(FuFpu, pick_f(), pick_f(), pick_f(), ($urandom_range(0, 3) == 0) ? pick_f() : '0);
    else if (w < 93) s = mk(FuFdiv, pick_f(), pick_f(), pick_f());
    else if (w < 96 || random_serial == 0) s = mk(FuAlu, pick_x(), pick_x());
    else if (w < 98) s = mk(FuCsr, pick_x(), pick_x());
    else if (w < 99) s = mk(FuSys, '0);
    else s = mk(FuAmo, pick_x(), pick_x(), pick_x());
    if (s.fu == FuLoad && $urandom_range(0, 99) < random_miss_rate)
      s.outcome = ($urandom_range(0, 1) != 0) ? OutcomeMiss : OutcomeConflict;
    return s;
  endfunction

  // Queue a bundle for dispatch; returns the first sequence number
  function automatic int queue_bundle(int t, spec_t specs[$]);
    int first = next_seq;
    foreach (specs[i]) begin
      specs[i].seq = next_seq++;
      pending_q[t].push_back(specs[i]);
    end
    pending_thread_q.push_back(t);
    pending_count_q.push_back(specs.size());
    return first;
  endfunction

  // ===========================================================================
  // Stimulus, applied after each rising edge
  // ===========================================================================

  function automatic bit bundle_fits(int t, spec_t specs[$]);
    int need_bank[NumBanks];
    int alu = 0;
    int loads = 0;
    int stores = 0;
    int ints = 0;
    int fps = 0;
    int rows_avail;
    int margin;
    foreach (need_bank[b]) need_bank[b] = 0;
    foreach (specs[i]) begin
      if (specs[i].fu == FuAlu) alu++;
      else if (specs[i].fu inside {FuMul, FuDiv}) need_bank[0]++;
      else if (specs[i].fu inside {FuBr, FuJal, FuJalr, FuCsr, FuSys}) need_bank[1]++;
      else if (specs[i].fu inside {FuLoad, FuStore, FuAmo}) need_bank[2]++;
      else need_bank[3]++;
      if (specs[i].fu == FuLoad) loads++;
      if (specs[i].fu inside {FuStore, FuAmo}) stores++;
      if (is_renamed(specs[i].dst)) begin
        if (specs[i].dst.areg.fp) fps++;
        else ints++;
      end
    end
    need_bank[0] += alu;
    need_bank[1] += alu;
    // The bundle in D is not yet in the bank counts, and it takes entries from both threads'
    // room because the banks place the next bundle beside it
    for (int b = 0; b < NumBanks; b++)
      if (int'(avail_if.bank_free[b][t]) - last_need_uops < need_bank[b]) return 1'b0;
    margin = (last_need_thread == t) ? last_need_uops : 0;
    // A bundle in D of the other thread takes whole rows from the pool once its tail row is full
    if (last_need_thread == t) begin
      rows_avail = int'(avail_if.tail_slots[t]) + RobCols * int'(avail_if.rows_free) - last_need_uops;
    end else begin
      int overflow;
      overflow = (last_need_thread < 0) ? 0
          : last_need_uops - int'(avail_if.tail_slots[last_need_thread]);
      if (overflow < 0) overflow = 0;
      rows_avail = int'(avail_if.tail_slots[t])
          + RobCols * (int'(avail_if.rows_free) - (overflow + RobCols - 1) / RobCols);
    end
    if (rows_avail < specs.size()) return 1'b0;
    if (int'(avail_if.load_credits[t]) - margin < loads) return 1'b0;
    if (int'(avail_if.store_credits[t]) - margin < stores) return 1'b0;
    if (free_int[t].size() < ints || free_fp[t].size() < fps) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void drive_idle();
    rename_if.valid = 1'b0;
    rename_if.thread = '0;
    rename_if.trace = 1'b0;
    rename_if.ctx = '0;
    rename_if.lane_valid = '0;
    rename_if.lane = '0;
    rename_if.block_start = '0;
    rename_if.block_end = '0;
    rename_if.next_valid = 1'b0;
    rename_if.next_thread = '0;
    rename_if.next_steer = '0;
    rename_if.next_src_tag = '0;
    rob_if.row_release = '0;
    rob_if.rows_held = '0;
    rob_if.uops_held = '0;
    rob_if.head_valid = '0;
    rob_if.head_age = '0;
    flush_if.valid = '0;
    flush_if.all = '0;
    flush_if.age = '0;
    flush_if.invalidate = 1'b0;
    flush_if.oldest_valid = '0;
    flush_if.oldest_age = '0;
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < NumArchRegs; r++) flush_if.arch_map[t][r] = arch_map[t][r];
    end
    ctrl_if.trace_en = 1'b1;
    ctrl_if.thread_en = '1;
    ctrl_if.policy_rr = 1'b0;
    ctrl_if.rob_cap = '{default: 6'(RobCapReset)};
    ctrl_if.sched_cap = '{default: 7'(SchedCapReset)};
    ctrl_if.replay_threshold = 16'(ReplayThrReset);
    ctrl_if.replay_window = 16'(ReplayWinReset);
    ctrl_if.decode_hysteresis = 8'(DecodeHystReset);
    ctrl_if.decode_en = '1;
    ctrl_if.tc_clock_en = 1'b1;
    ctrl_if.fill_clock_en = 1'b1;
    late_valid = '0;
    late = '0;
    lsq_load_credit_return = '0;
    lsq_store_credit_return = '0;
    ld_resp_valid = '0;
    ld_resp = '{default: LoadHit};
    res_valid = '0;
    res = '0;
  endfunction

  function automatic int oldest_live(int t);
    for (int i = 0; i < order_q[t].size(); i++) begin
      Rec r = rec[order_q[t][i]];
      if (!r.committed && !r.squashed) return r.seq;
    end
    return -1;
  endfunction

  function automatic void apply_stimulus(int c);
    int lanes_used;
    drive_idle();

    // Flush, decided first so that reports can leave squashed uops out
    flush_now = 1'b0;
    if (flush_req) begin
      flush_req = 1'b0;
      flush_now = 1'b1;
      flush_thread = flush_req_thread;
      flush_all_now = flush_req_all;
      flush_age_now = flush_req_all ? age_t'(0) : rec[flush_req_seq].age;
    end else if (random_traffic && random_flush_rate > 0 && $urandom_range(0, 999) < random_flush_rate) begin
      int t = $urandom_range(0, NumThreads - 1);
      int live[$];
      for (int i = 0; i < order_q[t].size(); i++) begin
        Rec r = rec[order_q[t][i]];
        if (!r.committed && !r.squashed) live.push_back(r.seq);
      end
      if (live.size() > 0) begin
        flush_now = 1'b1;
        flush_thread = t;
        flush_all_now = ($urandom_range(0, 3) == 0);
        flush_age_now = flush_all_now ? age_t'(0) : rec[live[$urandom_range(0, live.size() - 1)]].age;
      end
    end
    if (flush_now) begin
      flush_if.valid[flush_thread] = 1'b1;
      flush_if.all[flush_thread] = flush_all_now;
      flush_if.age[flush_thread] = flush_age_now;
      count_flushes++;
    end

    if (debug && flush_now)
      $display("DEBUG  cycle %0d  flush thread %0d all %0d age %0d", c, flush_thread, flush_all_now, flush_age_now);

    // ROB view: oldest uop, occupancy and released rows
    for (int t = 0; t < NumThreads; t++) begin
      int s = oldest_live(t);
      int held = 0;
      oldest_seq_prev[t] = oldest_seq_now[t];
      oldest_seq_now[t] = s;
      if (s >= 0) begin
        flush_if.oldest_valid[t] = 1'b1;
        flush_if.oldest_age[t] = rec[s].age;
        rob_if.head_valid[t] = 1'b1;
        rob_if.head_age[t] = rec[s].age;
      end
      for (int i = 0; i < order_q[t].size(); i++)
        if (!rec[order_q[t][i]].committed && !rec[order_q[t][i]].squashed) held++;
      rob_if.uops_held[t] = 8'(held);
    end
    for (int row = 0; row < RobRows; row++)
      if (row_cols[row] != '0 && row_thread[row] >= 0)
        rob_if.rows_held[row_thread[row]] = rob_if.rows_held[row_thread[row]] + 1'b1;
    rob_if.row_release = release_next;
    release_next = '0;

    // Credits
    for (int t = 0; t < NumThreads; t++) begin
      int l = (load_owed[t] > 2) ? 2 : load_owed[t];
      lsq_load_credit_return[t] = 2'(l);
      load_owed[t] -= l;
      if (store_owed[t] > 0) begin
        lsq_store_credit_return[t] = 1'b1;
        store_owed[t]--;
      end
    end

    // Late wakeups, two lanes, distinct tags
    lanes_used = 0;
    foreach (rec[s]) begin
      Rec r = rec[s];
      if (lanes_used == NumLateLanes) break;
      if (r.late_due == NoCycle || r.late_done || r.late_due > c || r.squashed || pending_squash(r)) continue;
      if (lanes_used == 1 && late[0].tag == r.ren.dst_tag.tag) continue;
      late_valid[lanes_used] = 1'b1;
      late[lanes_used] = '{thread: thread_t'(r.thread), tag: r.ren.dst_tag.tag, age: r.age};
      r.late_done = 1'b1;
      r.late_cycle = c;
      if (c - r.issue_cycle < LateWakeMinLat) fail($sformatf("tb late wakeup of seq %0d too early", s));
      lanes_used++;
    end

    // Load outcomes, five cycles after select
    for (int k = 0; k < NumLoadPorts; k++) begin
      if (!ld_issue.exists(key(c - LoadOutcomeLat, 4 + k))) continue;
      if (!rec.exists(ld_issue[key(c - LoadOutcomeLat, 4 + k)])) continue;
      begin
        Rec r = rec[ld_issue[key(c - LoadOutcomeLat, 4 + k)]];
        if (r.squashed || r.waiting || r.issue_cycle != c - LoadOutcomeLat) continue;
        if (pending_squash(r) && $urandom_range(0, 1) == 0) continue;
        ld_resp_valid[k] = 1'b1;
        ld_resp[k] = (r.outcome == OutcomeMiss && r.issues == 1) ? LoadMiss :
                     (r.outcome == OutcomeConflict && r.issues == 1) ? LoadConflict : LoadHit;
        r.outcome_cycle = c;
      end
    end

    // Resolutions, one lane per thread
    foreach (rec[s]) begin
      Rec r = rec[s];
      if (r.res_due == NoCycle || r.res_due > c || r.squashed || pending_squash(r)) continue;
      if (res_valid[r.thread]) continue;
      res_valid[r.thread] = 1'b1;
      res[r.thread] = '{rob_id: r.rob_id, age: r.age, poison: r.poison, ckpt: r.ren.ckpt, mispredict: 1'b0,
                        taken: r.ren.uop.pred_taken, target: pc_t'(r.ren.uop.pc + 4)};
      r.res_due = NoCycle;
    end

    // Dispatch takes the bundle announced in R3 last cycle, unless its thread is flushed now,
    // which leaves it queued for a later announcement
    last_need_uops = 0;
    last_need_thread = -1;
    if (ahead_valid) begin
      int t = ahead_thread;
      int n = ahead_count;
      ahead_valid = 1'b0;
      last_need_uops = n;
      last_need_thread = t;
      if (!(flush_now && flush_thread == t)) begin
        void'(pending_thread_q.pop_front());
        void'(pending_count_q.pop_front());
        rename_if.valid = 1'b1;
        rename_if.thread = thread_t'(t);
        for (int i = 0; i < n; i++) begin
          spec_t s = pending_q[t].pop_front();
          Rec r = new();
          r.seq = s.seq;
          r.thread = t;
          r.ren = rename_spec(t, s);
          r.outcome = s.outcome;
          r.late_delay = s.late_delay;
          r.present_cycle = c;
          rec[s.seq] = r;
          seq_of_pc[longint'(r.ren.uop.pc)] = s.seq;
          if (r.ren.src_tag != ahead_src_tag[i]) fail($sformatf("lane %0d source tags moved after R3", i));
          rename_if.lane_valid[i] = 1'b1;
          rename_if.lane[i] = r.ren;
          rename_if.block_start[i] = (i == 0);
          rename_if.block_end[i] = (i == n - 1);
        end
      end
    end

    if (random_traffic && pending_thread_q.size() == 0 && $urandom_range(0, 99) < dispatch_rate) begin
      int t = $urandom_range(0, NumThreads - 1);
      spec_t specs[$];
      int n = $urandom_range(1, BundleWidth);
      for (int i = 0; i < n; i++) specs.push_back(random_spec());
      if (!(flush_now && flush_thread == t) && bundle_fits(t, specs)) void'(queue_bundle(t, specs));
    end

    // Next bundle into R3, checked against the resources with the bundle in D counted
    if (pending_thread_q.size() > 0) begin
      int t = pending_thread_q[0];
      int n = pending_count_q[0];
      spec_t specs[$];
      for (int i = 0; i < n; i++) specs.push_back(pending_q[t][i]);
      if (!(flush_now && flush_thread == t) && bundle_fits(t, specs)) begin
        ahead_valid = 1'b1;
        ahead_thread = t;
        ahead_count = n;
        rename_if.next_valid = 1'b1;
        rename_if.next_thread = thread_t'(t);
        begin
          logic [BundleWidth-1:0] next_lanes;
          fu_e  [BundleWidth-1:0] next_fu;
          next_lanes = '0;
          next_fu = '{default: FuAlu};
          for (int i = 0; i < n; i++) begin
            next_lanes[i] = 1'b1;
            next_fu[i] = specs[i].fu;
          end
          rename_if.next_steer = steer_of(next_lanes, next_fu);
        end
        peek_src_tags(t, specs, ahead_src_tag);
        rename_if.next_src_tag = ahead_src_tag;
      end
    end
  endfunction

  // ===========================================================================
  // Model step, at the falling edge of each cycle
  // ===========================================================================

  // Dispatch hands over the table read, and the bank matches an open source against the buses
  // of the write cycle. A source that meets a bus is written ready and takes the bus poison in
  // the next cycle, so the bus poison of this cycle counts as written.
  function automatic bit written_on_bus(int lane, int k, output poison_t bus_poison);
    ptag_t tag = sched_if.entry[lane].payload.src_tag[k].tag;
    bit on_bus = 1'b0;
    bus_poison = '0;
    for (int b = 0; b < NumWakeBuses; b++) begin
      if (wake_if.valid[b] && wake_if.tag[b] == tag) begin
        on_bus = 1'b1;
        bus_poison |= wake_if.poison[b];
      end
    end
    return sched_if.src_open[lane][k] && on_bus;
  endfunction

  function automatic bit written_ready(int lane, int k);
    poison_t bus_poison;
    return written_on_bus(lane, k, bus_poison) || sched_if.entry[lane].src_ready[k];
  endfunction

  function automatic poison_t written_poison(int lane, int k);
    poison_t bus_poison;
    return written_on_bus(lane, k, bus_poison) ? bus_poison : sched_if.entry[lane].src_poison[k];
  endfunction

  function automatic void check_counts();
    int held[NumBanks][NumThreads];
    foreach (held[b, t]) held[b][t] = 0;
    foreach (rec[s]) if (rec[s].in_sched) held[rec[s].bank][rec[s].thread]++;
    for (int b = 0; b < NumBanks; b++)
      for (int t = 0; t < NumThreads; t++)
        if (int'(sched_if.count[b][t]) != held[b][t])
          fail($sformatf("bank %0d thread %0d count %0d, model holds %0d", b, t, sched_if.count[b][t], held[b][t]));
  endfunction

  function automatic void observe_rob(int c);
    if (!rob_if.valid) return;
    for (int i = 0; i < BundleWidth; i++) begin
      rob_write_t e;
      int s;
      if (!rob_if.lane_valid[i]) continue;
      e = rob_if.entry[i];
      if (!seq_of_pc.exists(longint'(e.pc))) begin
        fail($sformatf("ROB write of unknown pc %h", e.pc));
        continue;
      end
      s = seq_of_pc[longint'(e.pc)];
      begin
        Rec r = rec[s];
        int row = int'(e.rob_id[RobIdWidth-1:RobColWidth]);
        int col = int'(e.rob_id[RobColWidth-1:0]);
        if (r.seen_rob) fail($sformatf("seq %0d written to the ROB twice", s));
        if (r.present_cycle != c) fail($sformatf("seq %0d ROB write %0d cycles after D", s, c - r.present_cycle));
        if (int'(rob_if.thread) != r.thread) fail($sformatf("seq %0d ROB write of thread %0d", s, rob_if.thread));
        if (e.dst_tag != r.ren.dst_tag || e.dst != r.ren.uop.dst || e.fu != r.ren.uop.fu)
          fail($sformatf("seq %0d ROB write fields differ from the bundle", s));
        if (row >= RobRows) fail($sformatf("seq %0d ROB row %0d out of range", s, row));
        else begin
          if (rob_owner.exists(int'(e.rob_id)))
            fail($sformatf("ROB id %h of seq %0d still held by seq %0d", e.rob_id, s, rob_owner[int'(e.rob_id)]));
          rob_owner[int'(e.rob_id)] = s;
          if (row_cols[row] != '0 && row_thread[row] != r.thread && row_live[row] > 0)
            fail($sformatf("ROB row %0d shared by both threads", row));
          row_cols[row][col] = 1'b1;
          row_live[row]++;
          row_thread[row] = r.thread;
        end
        if (order_q[r.thread].size() > 0) begin
          Rec p = rec[order_q[r.thread][$]];
          if (!p.squashed && !p.committed && !age_younger(e.age, p.age))
            fail($sformatf("seq %0d age %0d not younger than seq %0d age %0d", s, e.age, p.seq, p.age));
        end
        r.seen_rob = 1'b1;
        r.rob_id = e.rob_id;
        r.age = e.age;
        order_q[r.thread].push_back(s);
      end
    end
  endfunction

  // A source read at dispatch: ready table, this cycle's broadcasts and late wakeups
  function automatic void read_source(int c, ptag_t tag, output bit ready, output poison_t poison);
    int idx = ti(tag);
    ready = tbl_ready[idx];
    poison = tbl_poison[idx];
    for (int p = 0; p < NumIssuePorts; p++) begin
      if (!bc_res.exists(key(c, p)) || !rec.exists(bc_res[key(c, p)])) continue;
      begin
        Rec q = rec[bc_res[key(c, p)]];
        if (q.squashed || q.bcast_killed || q.ren.dst_tag.tag != tag) continue;
        ready = 1'b1;
        poison = bc_poison(q);
        count_bcast_meet++;
      end
    end
    for (int k = 0; k < NumLateLanes; k++)
      if (late_valid[k] && late[k].tag == tag) begin
        ready = 1'b1;
        poison = '0;
      end
    if (ready && (poison & cur_cancel) != '0) ready = 1'b0;
  endfunction

  function automatic void observe_dispatch(int c);
    ptag_t bundle_dst[$];
    for (int i = 0; i < BundleWidth; i++) begin
      issue_t pl;
      int s;
      if (!sched_if.valid[i]) continue;
      pl = sched_if.entry[i].payload;
      if (!seq_of_pc.exists(longint'(pl.uop.pc))) begin
        fail($sformatf("scheduler write of unknown pc %h", pl.uop.pc));
        continue;
      end
      s = seq_of_pc[longint'(pl.uop.pc)];
      begin
        Rec r = rec[s];
        if (r.disp_cycle != NoCycle) fail($sformatf("seq %0d written to the scheduler twice", s));
        if (r.present_cycle != c) fail($sformatf("seq %0d scheduler write %0d cycles after D", s, c - r.present_cycle));
        if (!bank_takes(int'(sched_if.bank[i]), r.ren.uop.fu))
          fail($sformatf("seq %0d fu %s steered to bank %0d", s, r.ren.uop.fu.name(), sched_if.bank[i]));
        if (pl.uop != r.ren.uop || pl.src_tag != r.ren.src_tag || pl.dst_tag != r.ren.dst_tag)
          fail($sformatf("seq %0d scheduler payload differs from the bundle", s));
        r.disp_cycle = c;
        r.bank = int'(sched_if.bank[i]);
        r.in_sched = 1'b1;
        r.waiting = 1'b1;
        for (int k = 0; k < NumSrcs; k++) begin
          bit      ready;
          poison_t poison;
          r.op_ready[k] = 1'b0;
          r.op_poison[k] = '0;
          r.op_ready_at[k] = NoCycle;
          if (!r.ren.src_tag[k].valid) continue;
          read_source(c, r.ren.src_tag[k].tag, ready, poison);
          foreach (bundle_dst[j]) if (bundle_dst[j] == r.ren.src_tag[k].tag) ready = 1'b0;
          if (!ready) poison = '0;
          if (written_ready(i, k) != ready)
            fail($sformatf("seq %0d source %0d tag %0d written ready=%0d, model %0d", s, k,
                           ti(r.ren.src_tag[k].tag), written_ready(i, k), ready));
          else if (ready && ((written_poison(i, k) ^ poison) & ~cur_clear) != '0)
            fail($sformatf("seq %0d source %0d written poison %h, model %h", s, k,
                           written_poison(i, k), poison));
          r.op_ready[k] = ready;
          r.op_poison[k] = poison & ~cur_clear;
          r.op_ready_at[k] = ready ? c + 1 : NoCycle;
        end
        if (r.ren.dst_tag.valid) bundle_dst.push_back(r.ren.dst_tag.tag);
      end
    end
  endfunction

  function automatic void check_poison_port(int c);
    dontcare_next = '0;
    for (int b = 0; b < PoisonWidth; b++)
      if ((exp_clear_next[b] || exp_cancel_next[b]) && rec.exists(exp_owner[b]) && pending_squash(rec[exp_owner[b]]))
        dontcare_next[b] = 1'b1;
    if (((poison_if.clear ^ exp_clear_next) & ~dontcare_next) != '0)
      fail($sformatf("poison clear %h, model %h", poison_if.clear, exp_clear_next));
    if (((poison_if.cancel ^ exp_cancel_next) & ~dontcare_next) != '0)
      fail($sformatf("poison cancel %h, model %h", poison_if.cancel, exp_cancel_next));
    cur_clear = exp_clear_next;
    cur_cancel = exp_cancel_next;
  endfunction

  function automatic void check_wake(int c);
    for (int p = 0; p < NumIssuePorts; p++) begin
      bit      exp_valid = 1'b0;
      bit      dont_care = 1'b0;
      ptag_t   exp_tag = '0;
      poison_t exp_poison = '0;
      if (bc_res.exists(key(c, p)) && rec.exists(bc_res[key(c, p)])) begin
        Rec q = rec[bc_res[key(c, p)]];
        exp_valid = !q.bcast_killed;
        exp_tag = q.ren.dst_tag.tag;
        exp_poison = bc_poison(q);
        if (q.squashed || pending_squash(q) || ((bc_poison(q) & cur_cancel) != '0)) dont_care = 1'b1;
      end else if (flush_now) begin
        // A single-cycle uop squashed in its grant cycle still drives its bus then
        dont_care = 1'b1;
      end
      if (dont_care) continue;
      if (wake_if.valid[p] != exp_valid)
        fail($sformatf("bus %0d valid %0d, model %0d (tag %0d)", p, wake_if.valid[p], exp_valid, ti(exp_tag)));
      else if (exp_valid && wake_if.tag[p] != exp_tag)
        fail($sformatf("bus %0d tag %0d, model %0d", p, ti(wake_if.tag[p]), ti(exp_tag)));
      else if (exp_valid && ((wake_if.poison[p] ^ exp_poison) & ~cur_clear) != '0)
        fail($sformatf("bus %0d tag %0d poison %h, model %h", p, ti(exp_tag), wake_if.poison[p], exp_poison));
    end
    for (int k = 0; k < NumLateLanes; k++) begin
      int bus = NumIssuePorts + k;
      if (wake_if.valid[bus] != late_valid[k]) fail($sformatf("late bus %0d valid %0d, lane %0d", bus,
                                                              wake_if.valid[bus], late_valid[k]));
      else if (late_valid[k] && (wake_if.tag[bus] != late[k].tag || wake_if.poison[bus] != '0))
        fail($sformatf("late bus %0d tag %0d poison %h, lane tag %0d", bus, ti(wake_if.tag[bus]),
                       wake_if.poison[bus], ti(late[k].tag)));
    end
  endfunction

  function automatic int rank_better(Rec a, Rec b);
    bit da = poison_if.demote[a.thread];
    bit db = poison_if.demote[b.thread];
    if (da != db) return db;
    return a.seq < b.seq;
  endfunction

  // A candidate that must be selectable on port p in cycle c (spec timing)
  function automatic bit must_candidate(Rec r, int p, int c, bit with_squashed = 1'b0);
    fu_e fu = r.ren.uop.fu;
    int  bo = bc_off(fu);
    int  co = comp_off(fu);
    if (!r.in_sched || (!r.waiting && !conflict_rewait(r)) || r.squashed || (pending_squash(r) && !with_squashed))
      return 1'b0;
    if (r.disp_cycle == NoCycle || r.disp_cycle >= c) return 1'b0;
    if (port_bank(p) != r.bank || !port_takes(p, fu)) return 1'b0;
    if (!operands_ready(r, c) || !serial_ok(r) || !serial_due(r)) return 1'b0;
    if ((operand_poison(r) & cur_cancel) != '0) return 1'b0;
    if (bo >= 0 && bc_res.exists(key(c + bo, p))) begin
      if (bc_res[key(c + bo, p)] != r.seq && r.ren.dst_tag.valid) count_collide_masked++;
      return 1'b0;
    end
    if (co >= 0 && comp_res.exists(key(c + co, p))) return 1'b0;
    if (fu == FuLoad && bit_free_count() == 0) return 1'b0;
    return 1'b1;
  endfunction

  // The specification leaves open whether a port whose oldest candidate is
  // squashed in this cycle takes the next one, so it may stay idle
  function automatic bit squash_blocks(int p, int c, Rec r);
    foreach (rec[s]) begin
      Rec  q = rec[s];
      bit  older;
      if (q == null || q.thread != flush_thread || !flush_now) continue;
      if (!pending_squash(q)) continue;
      older = poison_if.demote[q.thread] != poison_if.demote[r.thread] ? !poison_if.demote[q.thread] : q.seq < r.seq;
      if (older && must_candidate(q, p, c, 1'b1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int bit_free_count();
    int n = 0;
    foreach (bit_owner[b]) if (bit_owner[b] < 0) n++;
    return n;
  endfunction

  function automatic void check_issue(int c);
    int issued[NumIssuePorts];

    // Each issue against the state before this cycle
    for (int p = 0; p < NumIssuePorts; p++) begin
      issue_t pl;
      int     s;
      issued[p] = -1;
      if (!iss_valid[p]) continue;
      pl = iss[p];
      if (!seq_of_pc.exists(longint'(pl.uop.pc)) || !rec.exists(seq_of_pc[longint'(pl.uop.pc)])) begin
        fail($sformatf("port %0d issued unknown pc %h", p, pl.uop.pc));
        continue;
      end
      s = seq_of_pc[longint'(pl.uop.pc)];
      issued[p] = s;
      count_issue++;
      begin
        Rec      r = rec[s];
        fu_e     fu = r.ren.uop.fu;
        int      bo = bc_off(fu);
        int      co = comp_off(fu);
        poison_t exp_poison = operand_poison(r);
        if (r.squashed) fail($sformatf("port %0d issued seq %0d squashed in cycle %0d", p, s, r.squash_cycle));
        else if (!r.in_sched || (!r.waiting && !conflict_rewait(r)))
          fail($sformatf("port %0d issued seq %0d again (issued in %0d, cancels %0d)", p, s, r.issue_cycle,
                         r.cancels));
        if (r.disp_cycle == NoCycle || r.disp_cycle >= c) fail($sformatf("seq %0d issued before its dispatch", s));
        if (!port_takes(p, fu) || port_bank(p) != r.bank)
          fail($sformatf("seq %0d fu %s of bank %0d issued on port %0d", s, fu.name(), r.bank, p));
        if (!operands_ready(r, c)) begin
          string text = "";
          for (int k = 0; k < NumSrcs; k++)
            if (r.ren.src_tag[k].valid)
              text = {text, $sformatf(" src%0d tag %0d ready %0d from %0d;", k, ti(r.ren.src_tag[k].tag),
                                      r.op_ready[k], r.op_ready_at[k])};
          fail($sformatf("seq %0d issued on port %0d with an operand not ready:%s", s, p, text));
        end
        if ((exp_poison & cur_cancel) != '0)
          fail($sformatf("seq %0d issued with operand poison %h meeting cancel %h", s, exp_poison, cur_cancel));
        if (!serial_ok(r) || !serial_due(r))
          fail($sformatf("serializing seq %0d issued while not the oldest since the cycle before", s));
        if (bo >= 0 && r.ren.dst_tag.valid && bc_res.exists(key(c + bo, p)))
          fail($sformatf("seq %0d on port %0d collides with seq %0d on the bus in cycle %0d", s, p,
                         bc_res[key(c + bo, p)], c + bo));
        if (co >= 0 && comp_res.exists(key(c + co, p)))
          fail($sformatf("seq %0d on port %0d collides with seq %0d on the completion lane in cycle %0d", s, p,
                         comp_res[key(c + co, p)], c + co));
        if (pl.thread != thread_t'(r.thread) || pl.rob_id != r.rob_id || pl.age != r.age)
          fail($sformatf("seq %0d payload thread/rob id/age %0d/%h/%0d, dispatched %0d/%h/%0d", s, pl.thread,
                         pl.rob_id, pl.age, r.thread, r.rob_id, r.age));
        if (pl.uop != r.ren.uop || pl.fetch_id != r.ren.fetch_id || pl.src_tag != r.ren.src_tag ||
            pl.dst_tag != r.ren.dst_tag || pl.ckpt != r.ren.ckpt)
          fail($sformatf("seq %0d payload differs from the renamed uop", s));
        if (((pl.poison ^ exp_poison) & ~cur_clear) != '0)
          fail($sformatf("seq %0d issued with poison %h, model %h", s, pl.poison, exp_poison));
        if (fu == FuLoad) begin
          if (!pl.load_bit_valid) fail($sformatf("load seq %0d issued without a poison bit", s));
          else if (bit_owner[pl.load_bit] >= 0)
            fail($sformatf("load seq %0d given bit %0d still held by seq %0d", s, pl.load_bit,
                           bit_owner[pl.load_bit]));
          else if ((exp_poison & (poison_t'(1) << pl.load_bit)) != '0)
            fail($sformatf("load seq %0d given bit %0d that is in its own poison", s, pl.load_bit));
        end else if (pl.load_bit_valid) fail($sformatf("seq %0d fu %s issued with a load bit", s, fu.name()));
      end
    end

    // Oldest first per port, and no port idle beside a candidate
    foreach (rec[s]) begin
      Rec r = rec[s];
      if (!r.in_sched || r.disp_cycle >= c) continue;
      for (int p = 0; p < NumIssuePorts; p++) begin
        bit taken = 1'b0;
        if (port_bank(p) != r.bank) continue;
        for (int q = 0; q < NumIssuePorts; q++) if (issued[q] == s) taken = 1'b1;
        if (taken || !must_candidate(r, p, c)) continue;
        if (issued[p] < 0) begin
          if (!squash_blocks(p, c, r))
            fail($sformatf("port %0d idle while seq %0d (%s) is ready", p, s, r.ren.uop.fu.name()));
        end
        else if (rank_better(r, rec[issued[p]]))
          fail($sformatf("port %0d took seq %0d over older ready seq %0d", p, issued[p], s));
      end
    end

    // Record the issues and their reservations
    for (int p = 0; p < NumIssuePorts; p++) begin
      Rec  r;
      fu_e fu;
      int  bo;
      int  co;
      if (issued[p] < 0) continue;
      r = rec[issued[p]];
      fu = r.ren.uop.fu;
      bo = bc_off(fu);
      co = comp_off(fu);
      r.waiting = 1'b0;
      r.issue_cycle = c;
      r.issue_port = p;
      r.issues++;
      r.poison = operand_poison(r) & ~cur_clear;
      r.issue_poison = r.poison;
      r.bcast_killed = 1'b0;
      r.ready_since = NoCycle;
      if (debug) $display("DEBUG  cycle %0d  port %0d issues seq %0d %s thread %0d bank %0d", c, p, r.seq,
                          fu.name(), r.thread, r.bank);
      if (bo >= 0 && r.ren.dst_tag.valid) begin
        bc_res[key(c + bo, p)] = r.seq;
        r.bcast_cycle = c + bo;
      end else r.bcast_cycle = NoCycle;
      if (co >= 0) comp_res[key(c + co, p)] = r.seq;
      if (fu == FuLoad) begin
        if (conflict_rewait(r)) begin
          bit_owner[r.load_bit] = -1;
          r.load_bit = -1;
          r.cancels++;
        end
        ld_issue[key(c, p)] = r.seq;
        if (iss[p].load_bit_valid) begin
          bit_owner[iss[p].load_bit] = r.seq;
          r.load_bit = int'(iss[p].load_bit);
        end
        r.outcome_acted = 1'b0;
      end
      if (lat_class(fu) == LatClassLate && r.ren.dst_tag.valid) begin
        r.late_due = c + LateWakeMinLat + r.late_delay;
        r.late_done = 1'b0;
      end
      if (fu inside {FuBr, FuJalr}) r.res_due = c + ResolveMinLat + $urandom_range(0, 2);
    end
  endfunction

  // Lane i announces bundle lane i's memory uop, other lanes stay idle
  function automatic void check_lsq(int c);
    int announced = 0;
    int expected = 0;
    for (int i = 0; i < BundleWidth; i++) begin
      Rec r;
      bit memory = rename_if.valid && rename_if.lane_valid[i] && is_memory(rename_if.lane[i].uop.fu);
      if (memory) expected++;
      if (!lsq_alloc_valid[i]) begin
        if (memory) fail($sformatf("LSQ lane %0d idle beside a dispatched %s", i, rename_if.lane[i].uop.fu.name()));
        continue;
      end
      announced++;
      if (!memory) begin
        lsq_misplaced++;
        fail($sformatf("LSQ lane %0d announces a uop that is not bundle lane %0d's memory uop", i, i));
        continue;
      end
      r = rec[seq_of_pc[longint'(rename_if.lane[i].uop.pc)]];
      if (lsq_alloc[i].thread != thread_t'(r.thread) || lsq_alloc[i].rob_id != r.rob_id ||
          lsq_alloc[i].age != r.age || lsq_alloc[i].store != (r.ren.uop.fu != FuLoad))
        fail($sformatf("seq %0d LSQ lane %0d fields differ", r.seq, i));
    end
    if (announced != expected) fail($sformatf("%0d memory uops dispatched, %0d announced", expected, announced));
  endfunction

  function automatic void check_resolve(int c);
    for (int t = 0; t < NumThreads; t++) begin
      if (res_valid[t]) begin
        bit drop = ((res[t].poison & cur_cancel) != '0);
        if (flush_now && flush_thread == t && (flush_all_now || !age_younger(flush_age_now, res[t].age)))
          drop = 1'b1;
        if (!drop) begin
          res_exp[t].push_back(res[t]);
          res_exp_cycle[t].push_back(c);
        end
      end
      if (resolve_if.valid[t]) begin
        if (res_exp[t].size() == 0) fail($sformatf("thread %0d resolution forwarded without a request", t));
        else begin
          resolve_t e = res_exp[t].pop_front();
          void'(res_exp_cycle[t].pop_front());
          if ((resolve_if.res[t] ^ e) & ~{17'h0, cur_clear, 48'h0} != '0)
            fail($sformatf("thread %0d resolution forwarded with other fields", t));
        end
      end
      while (res_exp_cycle[t].size() > 0 && res_exp_cycle[t][0] < c - 1) begin
        fail($sformatf("thread %0d resolution of cycle %0d never forwarded", t, res_exp_cycle[t][0]));
        void'(res_exp[t].pop_front());
        void'(res_exp_cycle[t].pop_front());
      end
    end
  endfunction

  function automatic void end_of_cycle(int c);
    poison_t clear = cur_clear;
    poison_t cancel = cur_cancel;

    // Broadcasts of this cycle wake operands and set the ready table
    for (int p = 0; p < NumIssuePorts + NumLateLanes; p++) begin
      ptag_t   tag;
      poison_t poison;
      if (p < NumIssuePorts) begin
        Rec q;
        if (!bc_res.exists(key(c, p)) || !rec.exists(bc_res[key(c, p)])) continue;
        q = rec[bc_res[key(c, p)]];
        if (q.squashed || q.bcast_killed || pending_squash(q)) continue;
        tag = q.ren.dst_tag.tag;
        poison = bc_poison(q) & ~clear;
      end else begin
        if (!late_valid[p-NumIssuePorts]) continue;
        tag = late[p-NumIssuePorts].tag;
        poison = '0;
      end
      tbl_ready[ti(tag)] = 1'b1;
      tbl_poison[ti(tag)] = poison;
      foreach (rec[s]) begin
        Rec r = rec[s];
        if (!r.in_sched || r.disp_cycle == c) continue;
        for (int k = 0; k < NumSrcs; k++)
          if (r.ren.src_tag[k].valid && r.ren.src_tag[k].tag == tag && !r.op_ready[k]) begin
            r.op_ready[k] = 1'b1;
            r.op_ready_at[k] = c + 1;
            r.op_poison[k] = poison;
          end
      end
    end

    // Destinations dispatched this cycle are busy
    foreach (rec[s]) if (rec[s].disp_cycle == c && rec[s].ren.dst_tag.valid) begin
      tbl_ready[ti(rec[s].ren.dst_tag.tag)] = 1'b0;
      tbl_poison[ti(rec[s].ren.dst_tag.tag)] = '0;
    end

    // Clear
    if (clear != '0) begin
      count_clears++;
      foreach (tbl_poison[i]) tbl_poison[i] &= ~clear;
      foreach (rec[s]) begin
        Rec r = rec[s];
        r.poison &= ~clear;
        for (int k = 0; k < NumSrcs; k++) r.op_poison[k] &= ~clear;
        if (r.load_bit >= 0 && clear[r.load_bit] && bit_owner[r.load_bit] == s) begin
          r.outcome_acted = 1'b1;
          bit_owner[r.load_bit] = -1;
          r.load_bit = -1;
        end
      end
    end

    // Cancel
    if (cancel != '0) begin
      count_cancels++;
      foreach (tbl_ready[i]) if (tbl_ready[i] && (tbl_poison[i] & cancel) != '0) tbl_ready[i] = 1'b0;
      foreach (rec[s]) begin
        Rec r = rec[s];
        if (r.squashed || pending_squash(r)) continue;
        if (r.load_bit >= 0 && cancel[r.load_bit] && bit_owner[r.load_bit] == s) begin
          bit_owner[r.load_bit] = -1;
          r.load_bit = -1;
          if (r.outcome == OutcomeMiss) begin
            r.missed = 1'b1;
            r.outcome_acted = 1'b1;
            r.late_due = r.issue_cycle + LateWakeMinLat + r.late_delay;
            r.late_done = 1'b0;
          end else begin
            r.waiting = 1'b1;
            r.cancels++;
          end
        end
        if (!r.waiting && r.in_sched && (r.poison & cancel) != '0) begin
          r.waiting = 1'b1;
          r.cancels++;
          r.late_due = NoCycle;
          r.res_due = NoCycle;
          if (r.bcast_cycle > c) begin
            r.bcast_killed = 1'b1;
            bc_res.delete(key(r.bcast_cycle, r.issue_port));
          end
          if (r.load_bit >= 0 && bit_owner[r.load_bit] == s) begin
            bit_owner[r.load_bit] = -1;
            r.load_bit = -1;
          end
        end
        for (int k = 0; k < NumSrcs; k++)
          if (r.op_ready[k] && (r.op_poison[k] & cancel) != '0) begin
            r.op_ready[k] = 1'b0;
            r.op_poison[k] = '0;
          end
      end
    end

    // Squash
    if (flush_now) begin
      int order[$];
      for (int i = 0; i < order_q[flush_thread].size(); i++)
        order.push_front(order_q[flush_thread][i]);
      foreach (order[i]) begin
        Rec r = rec[order[i]];
        if (r.committed || r.squashed || !pending_squash(r)) continue;
        r.squashed = 1'b1;
        r.squash_cycle = c;
        r.in_sched = 1'b0;
        r.late_due = NoCycle;
        r.res_due = NoCycle;
        if (r.load_bit >= 0 && bit_owner[r.load_bit] == r.seq) bit_owner[r.load_bit] = -1;
        if (r.ren.dst_tag.valid) begin
          spec_map[r.thread][map_index(r.ren.uop.dst.areg)] = r.ren.prev_tag;
          hold_tag(r.thread, r.ren.dst_tag.tag, c + QuarantineCycles);
        end
        if (r.ren.uop.fu == FuLoad) load_owed[r.thread]++;
        if (r.ren.uop.fu inside {FuStore, FuAmo}) store_owed[r.thread]++;
        row_live[int'(r.rob_id[RobIdWidth-1:RobColWidth])]--;
        rob_owner.delete(int'(r.rob_id));
      end
    end

    // Entries leave once issued, clean and, for a load, resolved or filled
    foreach (rec[s]) begin
      Rec r = rec[s];
      if (!r.in_sched || r.waiting || r.poison != '0) continue;
      if (r.ren.uop.fu == FuLoad && !r.outcome_acted) continue;
      if (r.ren.uop.fu == FuLoad && r.missed && r.ren.dst_tag.valid && !r.late_done) continue;
      r.in_sched = 1'b0;
    end

    // Outcomes presented this cycle act in the next
    exp_clear_next = '0;
    exp_cancel_next = '0;
    dontcare_next = '0;
    for (int k = 0; k < NumLoadPorts; k++) begin
      Rec r;
      if (!ld_resp_valid[k] || !ld_issue.exists(key(c - LoadOutcomeLat, 4 + k))) continue;
      if (!rec.exists(ld_issue[key(c - LoadOutcomeLat, 4 + k)])) continue;
      r = rec[ld_issue[key(c - LoadOutcomeLat, 4 + k)]];
      if (r.squashed || r.load_bit < 0) continue;
      if (ld_resp[k] == LoadHit) exp_clear_next[r.load_bit] = 1'b1;
      else exp_cancel_next[r.load_bit] = 1'b1;
      exp_owner[r.load_bit] = r.seq;
    end
  endfunction

  function automatic bit uop_done(Rec r, int c);
    fu_e fu = r.ren.uop.fu;
    if (r.issue_cycle == NoCycle || r.waiting || r.in_sched || r.poison != '0) return 1'b0;
    if (fu == FuLoad) return r.missed ? r.late_done : r.outcome_acted;
    if (lat_class(fu) == LatClassLate) return r.ren.dst_tag.valid ? r.late_done : (c >= r.issue_cycle + 7);
    if (fu inside {FuBr, FuJalr} && r.res_due != NoCycle) return 1'b0;
    return c >= r.issue_cycle + comp_off(fu);
  endfunction

  function automatic void commit_step(int c);
    for (int t = 0; t < NumThreads; t++) begin
      int n = 0;
      for (int i = 0; i < order_q[t].size(); i++) begin
        Rec r = rec[order_q[t][i]];
        int row;
        if (r.committed || r.squashed) continue;
        if (n == CommitWidth || !uop_done(r, c)) break;
        r.committed = 1'b1;
        r.done_cycle = c;
        n++;
        if (r.ren.dst_tag.valid) begin
          arch_map[t][map_index(r.ren.uop.dst.areg)] = r.ren.dst_tag.tag;
          hold_tag(t, r.ren.prev_tag, c + 1);
        end
        if (r.ren.uop.fu == FuLoad) load_owed[t]++;
        if (r.ren.uop.fu inside {FuStore, FuAmo}) store_owed[t]++;
        row = int'(r.rob_id[RobIdWidth-1:RobColWidth]);
        row_live[row]--;
        rob_owner.delete(int'(r.rob_id));
      end
      while (order_q[t].size() > 0 && (rec[order_q[t][0]].committed || rec[order_q[t][0]].squashed)) begin
        retired_seq.push_back(order_q[t][0]);
        retired_cycle.push_back(c);
        void'(order_q[t].pop_front());
      end
    end
    for (int row = 0; row < RobRows; row++)
      if (row_cols[row] == '1 && row_live[row] == 0) begin
        release_next[row] = 1'b1;
        row_cols[row] = '0;
        row_thread[row] = -1;
      end
    release_held(c);
  endfunction

  function automatic void progress_check(int c);
    foreach (rec[s]) begin
      Rec r = rec[s];
      if (!r.in_sched || !r.waiting || r.squashed) begin
        r.ready_since = NoCycle;
        continue;
      end
      if (operands_ready(r, c) && serial_ok(r)) begin
        if (r.ready_since == NoCycle) r.ready_since = c;
        if (c - r.ready_since > ReissueLimit && !r.stuck_reported) begin
          r.stuck_reported = 1'b1;
          fail($sformatf("seq %0d (%s) ready since cycle %0d and not issued", s, r.ren.uop.fu.name(),
                         r.ready_since));
        end
      end else r.ready_since = NoCycle;
    end
  endfunction

  function automatic void model_step(int c);
    check_counts();
    check_poison_port(c);
    observe_rob(c);
    check_issue(c);
    check_wake(c);
    observe_dispatch(c);
    check_lsq(c);
    check_resolve(c);
    end_of_cycle(c);
    commit_step(c);
    progress_check(c);
    foreach (bc_res[k]) if (k < key(c - 16, 0)) bc_res.delete(k);
    foreach (comp_res[k]) if (k < key(c - 16, 0)) comp_res.delete(k);
    foreach (ld_issue[k]) if (k < key(c - 16, 0)) ld_issue.delete(k);
    while (retired_seq.size() > 0 && retired_cycle[0] < c - 40) begin
      int s = retired_seq.pop_front();
      void'(retired_cycle.pop_front());
      if (!rec.exists(s)) continue;
      if (rec[s].in_sched) continue;
      seq_of_pc.delete(longint'(rec[s].ren.uop.pc));
      rec.delete(s);
    end
  endfunction

  function automatic void model_reset();
    rec.delete();
    seq_of_pc.delete();
    for (int t = 0; t < NumThreads; t++) begin
      order_q[t].delete();
      pending_q[t].delete();
      res_exp[t].delete();
      res_exp_cycle[t].delete();
      load_owed[t] = 0;
      store_owed[t] = 0;
    end
    pending_thread_q.delete();
    pending_count_q.delete();
    foreach (tbl_ready[i]) begin
      tbl_ready[i] = 1'b1;
      tbl_poison[i] = '0;
    end
    bc_res.delete();
    comp_res.delete();
    ld_issue.delete();
    rob_owner.delete();
    retired_seq.delete();
    retired_cycle.delete();
    foreach (bit_owner[b]) bit_owner[b] = -1;
    exp_clear_next = '0;
    exp_cancel_next = '0;
    dontcare_next = '0;
    foreach (row_cols[r]) begin
      row_cols[r] = '0;
      row_live[r] = 0;
      row_thread[r] = -1;
    end
    release_next = '0;
    renamer_reset();
    flush_req = 1'b0;
    flush_now = 1'b0;
    last_need_uops = 0;
    last_need_thread = -1;
    ahead_valid = 1'b0;
  endfunction

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet(int limit);
    int start = cyc;
    while (cyc - start < limit) begin
      bit busy = (pending_thread_q.size() > 0);
      foreach (rec[s]) if (!rec[s].committed && !rec[s].squashed) busy = 1'b1;
      if (!busy) break;
      @(posedge clk);
    end
    foreach (rec[s]) if (!rec[s].committed && !rec[s].squashed)
      fail($sformatf("seq %0d (%s) not finished %0d cycles into the drain", s, rec[s].ren.uop.fu.name(), limit));
    if (pending_thread_q.size() > 0) begin
      int partial = 0;
      foreach (row_cols[r]) if (row_cols[r] != '0 && row_cols[r] != '1) partial++;
      fail($sformatf("bundle of thread %0d not dispatched: rows free %0d, tail slots %0d/%0d, partial rows %0d",
                     pending_thread_q[0], avail_if.rows_free, avail_if.tail_slots[0], avail_if.tail_slots[1],
                     partial));
      pending_thread_q.delete();
      pending_count_q.delete();
      for (int t = 0; t < NumThreads; t++) pending_q[t].delete();
      ahead_valid = 1'b0;
    end
  endtask

  function automatic void expect_issue_at(int s, int cycle, string what);
    if (!rec.exists(s)) fail($sformatf("%s: seq %0d never dispatched", what, s));
    else if (rec[s].issue_cycle != cycle)
      fail($sformatf("%s: seq %0d issued in cycle %0d, expected %0d", what, s, rec[s].issue_cycle, cycle));
  endfunction

  // Chain of dependent ALU uops, one a bundle and all in one bundle
  task automatic case_back_to_back();
    spec_t b[$];
    int first;
    int base;
    b.push_back(mk(FuAlu, xreg(5), xreg(1), xreg(2)));
    for (int i = 0; i < 5; i++) b.push_back(mk(FuAlu, xreg(5), xreg(5), xreg(3)));
    first = queue_bundle(0, b);
    wait_cycles(12);
    base = rec[first].disp_cycle;
    for (int i = 0; i < 6; i++) expect_issue_at(first + i, base + 1 + i, "chain in one bundle");
    wait_cycles(10);

    // Other thread, one uop a bundle, with the FP and integer classes mixed
    for (int i = 0; i < 8; i++) begin
      b.delete();
      b.push_back(mk(FuAlu, xreg(7), xreg(7), xreg(4)));
      first = queue_bundle(1, b);
      wait_cycles(1);
    end
    wait_cycles(4);
    for (int i = 1; i < 8; i++)
      if (rec[first - 7 + i].issue_cycle != rec[first - 7 + i].disp_cycle + 1)
        fail($sformatf("chain across bundles: seq %0d issued in %0d, dispatched in %0d", first - 7 + i,
                       rec[first - 7 + i].issue_cycle, rec[first - 7 + i].disp_cycle));

    // Load to add to multiply to FP chain, each at its own latency
    b.delete();
    b.push_back(mk(FuLoad, xreg(8), xreg(1)));
    b.push_back(mk(FuAlu, xreg(9), xreg(8), xreg(2)));
    b.push_back(mk(FuMul, xreg(10), xreg(9), xreg(9)));
    b.push_back(mk(FuAlu, xreg(11), xreg(10)));
    b.push_back(mk(FuFpu, freg(1), freg(2), freg(3)));
    b.push_back(mk(FuFpu, freg(4), freg(1), freg(1)));
    first = queue_bundle(0, b);
    wait_cycles(16);
    base = rec[first].issue_cycle;
    expect_issue_at(first + 1, base + LatLoad, "add after load");
    expect_issue_at(first + 2, base + LatLoad + LatAlu, "multiply after add");
    expect_issue_at(first + 3, base + LatLoad + LatAlu + LatMul, "add after multiply");
    expect_issue_at(first + 5, rec[first + 4].issue_cycle + LatFpu, "FP after FP");
    wait_quiet(200);
  endtask

  // Multiplies and adds on I0 with results in one cycle
  task automatic case_mixed_latency();
    spec_t b[$];
    int first;
    // Park bank 1 with branches waiting on a divide, so ALU uops go to bank 0
    b.push_back(mk(FuDiv, xreg(20), xreg(1), xreg(2)));
    b[0].late_delay = 60;
    void'(queue_bundle(0, b));
    for (int i = 0; i < 3; i++) begin
      b.delete();
      for (int j = 0; j < 5; j++) b.push_back(mk(FuBr, '0, xreg(20), xreg(1)));
      void'(queue_bundle(0, b));
    end
    wait_cycles(6);
    for (int round = 0; round < 12; round++) begin
      b.delete();
      b.push_back(mk(FuMul, xreg(11), xreg(3), xreg(4)));
      b.push_back(mk(FuMul, xreg(12), xreg(3), xreg(4)));
      b.push_back(mk(FuAlu, xreg(13), xreg(3)));
      b.push_back(mk(FuAlu, xreg(14), xreg(4)));
      b.push_back(mk(FuAlu, xreg(15), xreg(11)));
      b.push_back(mk(FuAlu, xreg(16), xreg(13)));
      first = queue_bundle(round % 2, b);
      wait_cycles(1 + (round % 3));
    end
    wait_quiet(400);
    if (count_collide_masked == 0) fail("no candidate was held back by a reserved broadcast");
  endtask

  // A consumer dispatched as its load broadcasts, and inside the shadow
  task automatic case_dispatch_meets_broadcast();
    for (int round = 0; round < 8; round++) begin
      spec_t b[$];
      int    t = round % 2;
      int    load_seq;
      int    consumer[6];
      bit    fp = (round >= 4);
      b.push_back(mk(FuLoad, fp ? freg(6) : xreg(6), xreg(1)));
      load_seq = queue_bundle(t, b);

      // Load dispatched in d, selected d+1, broadcast d+3, clear d+7: consumers from d+1 to d+6
      for (int k = 0; k < 6; k++) begin
        b.delete();
        if (fp) b.push_back(mk(FuFpu, freg(8 + k), freg(6), freg(2)));
        else b.push_back(mk(FuAlu, xreg(12 + k), xreg(6), xreg(2)));
        consumer[k] = queue_bundle(t, b);
      end
      wait_cycles(24);
      begin
        Rec l = rec[load_seq];
        int t0 = l.issue_cycle;
        bit met = 1'b0;
        if (t0 == NoCycle) fail("load never issued");
        for (int k = 0; k < 6; k++) begin
          Rec r = rec[consumer[k]];
          if (r.issue_cycle < t0 + LatLoad)
            fail($sformatf("consumer %0d issued in %0d, load selected in %0d", k, r.issue_cycle, t0));
          if (r.disp_cycle == t0 + LatLoad - 1) met = 1'b1;
          if (r.issue_cycle <= t0 + LoadOutcomeLat && r.issue_poison == '0)
            fail($sformatf("consumer %0d dispatched in %0d issued in the shadow (%0d) without poison", k,
                           r.disp_cycle, r.issue_cycle));
        end
        if (!met) fail($sformatf("no consumer dispatched in the broadcast cycle %0d", t0 + LatLoad - 1));
      end
    end
    wait_quiet(300);
  endtask

  // Squash by thread and age in the middle of wakeup chains
  task automatic case_squash();
    random_traffic = 1'b1;
    random_flush_rate = 40;
    dispatch_rate = 70;

    // Rows of partly squashed bundles are only released once full, so the run is kept short
    wait_cycles(max_cycles / 2);
    random_traffic = 1'b0;
    wait_quiet(600);
    // Directed: squash a multiply whose broadcast is reserved
    begin
      spec_t b[$];
      int first;
      b.push_back(mk(FuMul, xreg(3), xreg(1), xreg(2)));
      b.push_back(mk(FuAlu, xreg(4), xreg(3)));
      first = queue_bundle(0, b);
      // Announced in R3 one cycle, written in D the next
      wait_cycles(2);
      if (!rec.exists(first)) wait_quiet(20);
      wait_cycles(1);
      flush_req = rec.exists(first);
      flush_req_thread = 0;
      flush_req_all = 1'b0;
      flush_req_seq = first;
      wait_cycles(4);
      if (!rec.exists(first)) fail("directed squash: bundle never dispatched");
      else begin
        if (!rec[first].squashed || !rec[first + 1].squashed) fail("directed squash missed its uops");
        if (rec[first + 1].issue_cycle != NoCycle) fail("consumer of a squashed multiply issued");
      end
    end
    wait_quiet(200);
  endtask

  // Hits only: every bit clears in t+6 and entries leave
  task automatic case_hit_clear();
    spec_t b[$];
    int first;
    for (int i = 0; i < 20; i++) begin
      b.delete();
      b.push_back(mk(FuLoad, xreg(6), xreg(6)));
      b.push_back(mk(FuLoad, xreg(7), xreg(6)));
      b.push_back(mk(FuAlu, xreg(8), xreg(7), xreg(6)));
      b.push_back(mk(FuMul, xreg(9), xreg(8), xreg(8)));
      b.push_back(mk(FuLoad, xreg(10), xreg(9)));
      b.push_back(mk(FuBr, '0, xreg(10), xreg(8)));
      first = queue_bundle(i % 2, b);
      wait_cycles(1);
    end
    wait_quiet(400);
    if (count_clears == 0) fail("no clear seen");
    foreach (bit_owner[i]) if (bit_owner[i] >= 0) fail($sformatf("bit %0d still held by seq %0d", i, bit_owner[i]));
  endtask

  // Memory uops behind other uops in a bundle, on both threads
  task automatic case_lsq_lanes();
    for (int i = 0; i < 6; i++) begin
      spec_t b[$];
      for (int j = 0; j < i; j++) b.push_back(mk(FuAlu, xreg(3), xreg(4)));
      b.push_back(mk(FuLoad, xreg(5), xreg(1)));
      if (i < 5) b.push_back(mk(FuStore, '0, xreg(1), xreg(2)));
      void'(queue_bundle(i % 2, b));
      wait_cycles(1);
    end
    wait_quiet(200);
  endtask

  // Two FP divides ready together take FP1 in consecutive cycles, one a cycle
  task automatic case_fp_divide_pair();
    for (int round = 0; round < 4; round++) begin
      spec_t b[$];
      int    first;
      b.push_back(mk(FuFdiv, freg(10), freg(1), freg(2)));
      b.push_back(mk(FuFdiv, freg(11), freg(3), freg(4)));
      first = queue_bundle(round % 2, b);
      wait_cycles(12);
      if (rec[first].issue_cycle != rec[first].disp_cycle + 1 || rec[first + 1].issue_cycle != rec[first].disp_cycle + 2 ||
          rec[first].issue_port != 8 || rec[first + 1].issue_port != 8)
        fail($sformatf("FP divides dispatched in %0d issued in %0d and %0d on ports %0d and %0d, expected %0d and %0d on FP1",
                       rec[first].disp_cycle, rec[first].issue_cycle, rec[first + 1].issue_cycle, rec[first].issue_port,
                       rec[first + 1].issue_port, rec[first].disp_cycle + 1, rec[first].disp_cycle + 2));
    end
    wait_quiet(200);
  endtask

  task automatic case_random();
    random_traffic = 1'b1;
    random_flush_rate = 0;
    random_serial = 1;
    dispatch_rate = 80;
    wait_cycles(max_cycles);
    random_traffic = 1'b0;
    wait_quiet(800);
  endtask

  // A multiply in the load's shadow whose broadcast lies after the cancel
  task automatic case_cancel_reserved();
    spec_t b[$];
    spec_t l;
    int load_seq;
    int mul_seq;
    l = mk(FuLoad, xreg(6), xreg(1));
    l.outcome = OutcomeMiss;
    l.late_delay = 6;
    b.push_back(l);
    load_seq = queue_bundle(0, b);
    wait_cycles(1);
    // Filler so the multiply is selected at t+5
    b.delete();
    b.push_back(mk(FuAlu, xreg(7), xreg(6)));
    b.push_back(mk(FuAlu, xreg(8), xreg(7)));
    void'(queue_bundle(0, b));
    b.delete();
    b.push_back(mk(FuMul, xreg(9), xreg(8), xreg(2)));
    b.push_back(mk(FuAlu, xreg(10), xreg(9)));
    mul_seq = queue_bundle(0, b);
    wait_cycles(14);
    if (rec[mul_seq].issue_cycle != NoCycle && rec[mul_seq].issues < 2 && rec[mul_seq].cancels == 0)
      fail("multiply in the shadow was not cancelled");
    wait_quiet(300);
    if (count_cancels == 0) fail("no cancel seen for a missed load");
  endtask

  // Chains of missing loads, each address from the previous load
  task automatic case_pointer_chase();
    for (int i = 0; i < 200; i++) begin
      spec_t b[$];
      spec_t l;
      l = mk(FuLoad, xreg(6), xreg(6));
      l.outcome = (i % 3 == 0) ? OutcomeMiss : (i % 3 == 1) ? OutcomeConflict : OutcomeHit;
      b.push_back(l);
      l = mk(FuLoad, xreg(6), xreg(6));
      l.outcome = OutcomeMiss;
      b.push_back(l);
      b.push_back(mk(FuAlu, xreg(7), xreg(6)));
      void'(queue_bundle(i % 2, b));
      wait_cycles(2);
    end
    wait_quiet(2000);
    foreach (bit_owner[i]) if (bit_owner[i] >= 0) fail($sformatf("bit %0d still held by seq %0d", i, bit_owner[i]));
  endtask

  // Late wakeup of a missed load exactly seven cycles after its select
  task automatic case_late_wake_seven();
    for (int i = 0; i < 6; i++) begin
      spec_t b[$];
      spec_t l;
      int load_seq;
      l = mk(FuLoad, xreg(6), xreg(1));
      l.outcome = OutcomeMiss;
      l.late_delay = 0;
      b.push_back(l);
      b.push_back(mk(FuAlu, xreg(7), xreg(6)));
      load_seq = queue_bundle(i % 2, b);
      wait_cycles(1 + i);
      b.delete();
      b.push_back(mk(FuAlu, xreg(8), xreg(6), xreg(7)));
      void'(queue_bundle(i % 2, b));
      wait_cycles(20);
      if (rec[load_seq].late_cycle != rec[load_seq].issue_cycle + LateWakeMinLat)
        fail($sformatf("late wakeup in cycle %0d, select in %0d", rec[load_seq].late_cycle,
                       rec[load_seq].issue_cycle));
      if (rec[load_seq + 1].issue_cycle != rec[load_seq].late_cycle + 1)
        fail($sformatf("dependent of the late wakeup issued in %0d, wakeup in %0d", rec[load_seq + 1].issue_cycle,
                       rec[load_seq].late_cycle));
    end
    wait_quiet(300);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 3000;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    random_traffic = 1'b0;
    random_flush_rate = 0;
    random_miss_rate = 0;
    random_serial = 0;
    dispatch_rate = 0;
    model_reset();
    drive_idle();
    rst_n = 1'b0;
  end

  // Cycle loop: drive after the rising edge, check at the falling edge
  initial begin
    bit started = 1'b0;
    #0.5;
    forever begin
      @(posedge clk);
      #0.1;
      cyc++;
      if (cyc == 6) begin
        rst_n = 1'b1;
        model_reset();
        started = 1'b1;
      end
      if (started) apply_stimulus(cyc);
      else drive_idle();
      @(negedge clk);
      if (started) model_step(cyc);
    end
  end

  initial begin
    wait (rst_n === 1'b1);
    @(posedge clk);
    case (test_name)
      "back_to_back":     case_back_to_back();
      "mixed_latency":    case_mixed_latency();
      "dispatch_bcast":   case_dispatch_meets_broadcast();
      "squash":           case_squash();
      "hit_clear":        case_hit_clear();
      "random":           case_random();
      "lsq_lanes":        case_lsq_lanes();
      "fp_divide_pair":   case_fp_divide_pair();
      "cancel_reserved":  case_cancel_reserved();
      "pointer_chase":    case_pointer_chase();
      "late_wake_seven":  case_late_wake_seven();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(2);
    if (count_issue == 0) fail("no uop issued");
    $display("%s  tb_sched %s seed %0d: %0d cycles, %0d issues, %0d clears, %0d cancels, %0d flushes, %0d errors",
             errors == 0 ? "PASS" : "FAIL", test_name, seed, cyc, count_issue, count_clears, count_cancels,
             count_flushes, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL  tb_sched %s: time-out", test_name);
    $finish;
  end

endmodule
