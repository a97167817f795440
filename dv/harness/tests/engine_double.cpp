// =============================================================================
// engine_double.cpp : in-order stand-in engine for the harness self-test
// =============================================================================

#include "engine_double.h"

#include <algorithm>

#include "dsc_regs.h"

namespace dsc {

namespace {

bool renamed(const AregRef &r) { return r.valid && (r.fp || r.num != 0); }
unsigned map_index(const AregRef &r) { return r.fp ? 31u + r.num : r.num - 1u; }
bool serializing(Fu fu) { return fu == Fu::Csr || fu == Fu::Sys || fu == Fu::Amo; }
bool resolves(Fu fu) { return fu == Fu::Br || fu == Fu::Jalr; }

constexpr unsigned RobLimit = 64;

// Register offsets the double answers
bool mapped(uint32_t a) {
  if (a == DSC_REG_ID || a == DSC_REG_CONFIG || a == DSC_REG_CTRL || a == DSC_REG_COUNT_CTRL) return true;
  if (a >= DSC_REG_ROB_CAP0 && a <= DSC_REG_DECODE_HYST && (a & 3) == 0) return true;
  for (unsigned t = 0; t < NumThreads; t++) {
    if (a >= DSC_REG_COUNT_BASE(t) && a < DSC_REG_COUNT_BASE(t) + 8 * DSC_NUM_COUNTERS && (a & 3) == 0) return true;
  }
  return false;
}

}  // namespace

void EngineDouble::reset() {
  for (unsigned t = 0; t < NumThreads; t++) {
    Thread &s = threads_[t];
    s = Thread{};
    unsigned ib = t * IntTagsPerThread;
    unsigned fb = t * FpTagsPerThread;
    for (unsigned r = 0; r < 31; r++) s.map[r] = Ptag{false, ib + r};
    for (unsigned r = 0; r < 32; r++) s.map[31 + r] = Ptag{true, fb + r};
    s.arch = s.map;
    for (unsigned i = 31; i < IntTagsPerThread; i++) s.free_int.push_back(ib + i);
    for (unsigned i = 32; i < FpTagsPerThread; i++) s.free_fp.push_back(fb + i);
  }
  ready_.fill(true);
  ready_cycle_.fill(0);
  clears_.clear();
  pending_flush_[0] = pending_flush_[1] = false;
  pending_trap_ = false;
}

void EngineDouble::flush_thread(unsigned t) {
  Thread &s = threads_[t];
  s.rob.clear();
  s.map = s.arch;
  s.free_int.clear();
  s.free_fp.clear();
  std::array<bool, NumTags> held{};
  for (const Ptag &p : s.arch) held[p.index()] = true;
  unsigned ib = t * IntTagsPerThread;
  unsigned fb = t * FpTagsPerThread;
  for (unsigned i = 0; i < IntTagsPerThread; i++) {
    if (!held[ib + i]) s.free_int.push_back(ib + i);
  }
  for (unsigned i = 0; i < FpTagsPerThread; i++) {
    if (!held[NumIntTags + fb + i]) s.free_fp.push_back(fb + i);
  }
  for (const Ptag &p : s.arch) ready_[p.index()] = true;
  s.outstanding = false;
  s.response = false;
  s.capture.clear();

  // a squashed load's bit is freed without a clear
  clears_.erase(std::remove_if(clears_.begin(), clears_.end(),
                               [&](const Clear &c) { return c.thread == t && c.cycle > cycle_; }),
                clears_.end());
}

// Blocks of committed decode-path uops become traces
void EngineDouble::capture(unsigned t, const Entry &e) {
  Thread &s = threads_[t];
  if (e.trace) {
    s.capture.clear();
    return;
  }
  // A block cut by a flush or an invalidate is dropped
  if (e.block_start) {
    s.capture.clear();
  } else if (s.capture.empty()) {
    return;
  }
  s.capture.push_back(e.issue.uop);
  if (!e.block_end) return;
  std::vector<Uop> uops;
  uops.swap(s.capture);
  for (const Uop &u : uops) {
    if (serializing(u.fu)) return;
  }
  StoredTrace x;
  x.pc = uops.front().pc;
  x.uops = uops;
  for (const Uop &u : uops) {
    if (u.fu == Fu::Br) {
      if (u.pred_taken) x.dirs |= 1u << x.branches;
      x.branches++;
    }
  }
  const Uop &last = uops.back();
  uint64_t fall = last.pc + (last.rvc ? 2 : 4);
  uint64_t target = last.pc + static_cast<uint64_t>(last.imm.branch_offset());
  x.indirect = last.fu == Fu::Jalr;
  x.next_pc = ((last.fu == Fu::Br && last.pred_taken) || last.fu == Fu::Jal) ? target : x.indirect ? 0 : fall;
  x.next_pc &= (1ull << PcWidth) - 1;
  for (const StoredTrace &y : s.traces) {
    if (y.pc == x.pc && y.dirs == x.dirs && y.uops.size() == x.uops.size()) return;
  }
  for (const StoredTrace &y : s.pending) {
    if (y.pc == x.pc && y.dirs == x.dirs && y.uops.size() == x.uops.size()) return;
  }
  s.pending.push_back(x);
}

void EngineDouble::rename(unsigned t, const Uop &u, unsigned fetch_id, bool trace, bool start, bool end) {
  Thread &s = threads_[t];
  Entry e;
  e.issue.thread = t;
  e.issue.uop = u;
  e.issue.fetch_id = fetch_id;
  e.issue.age = s.next_age++ & AgeMask;
  e.issue.rob_id = rob_id(t, s.next_slot++);
  e.ready_at = cycle_ + 2;
  e.trace = trace;
  e.block_start = start;
  e.block_end = end;
  for (int i = 0; i < NumSrcs; i++) {
    // a trace slot holds x0 as no source
    if (trace && u.src[i].valid && !renamed(u.src[i])) e.issue.uop.src[i] = AregRef{};
    if (!renamed(u.src[i])) continue;
    e.issue.src_tag[i].valid = true;
    bool stale = fault_ == Fault::StaleSource && e.issue.age % 211 == 100;
    e.issue.src_tag[i].tag = stale ? s.arch[map_index(u.src[i])] : s.map[map_index(u.src[i])];
  }
  if (renamed(u.dst)) {
    auto &list = u.dst.fp ? s.free_fp : s.free_int;
    unsigned idx = list.front();
    list.pop_front();
    if (fault_ == Fault::WrongTag && e.issue.age % 307 == 200 && !u.dst.fp) idx ^= IntTagsPerThread;
    e.issue.dst_tag = PtagRef{true, Ptag{u.dst.fp, idx}};
    s.map[map_index(u.dst)] = e.issue.dst_tag.tag;
    ready_[e.issue.dst_tag.tag.index()] = false;
    e.late = u.fu == Fu::Div || u.fu == Fu::Fdiv || u.fu == Fu::Amo;
  }
  s.rob.push_back(e);
  bool counting = !(regs_[1] & DSC_COUNT_CTRL_FREEZE);
  if (counting) counters_[t][DSC_CNT_RENAMED]++;
  if (counting && trace) counters_[t][DSC_CNT_TRACE_RENAMED]++;
}

// A uop with a late result commits once its wakeup has also arrived
bool EngineDouble::done(const Entry &e) const {
  return e.completed && (!e.late || e.woken || e.exception || fault_ == Fault::CommitBeforeWake);
}

bool EngineDouble::sources_ready(const Entry &e) const {
  for (int i = 0; i < NumSrcs; i++) {
    const PtagRef &r = e.issue.src_tag[i];
    if (!r.valid) continue;
    unsigned index = r.tag.index();
    if (!ready_[index] || ready_cycle_[index] >= cycle_) return false;
  }
  return true;
}

// ---------------------------------------------------------------------------
// Outputs of the cycle
// ---------------------------------------------------------------------------

void EngineDouble::sample(PinsOut &out) {
  out = PinsOut{};
  out.pready = in_.presetn;
  if (in_.presetn && in_.psel && in_.penable && !in_.pwrite) {
    uint32_t a = in_.paddr;
    out.pslverr = !mapped(a);
    if (a == DSC_REG_ID) out.prdata = DSC_ID_VALUE;
    else if (a == DSC_REG_CONFIG) out.prdata = trace_ports_ ? DSC_CONFIG_TRACE : 0;
    else if (a >= DSC_REG_COUNT_BASE0 && !out.pslverr) {
      unsigned t = a >= DSC_REG_COUNT_BASE1 ? 1 : 0;
      unsigned k = (a - DSC_REG_COUNT_BASE(t)) / 8;
      out.prdata = (a & 4) ? latch_ : static_cast<uint32_t>(counters_[t][k]);
    } else if (!out.pslverr && a < 0x40) {
      out.prdata = regs_[(a - DSC_REG_CTRL) / 4];
    }
    if (a == DSC_REG_COUNT_CTRL) out.prdata &= DSC_COUNT_CTRL_FREEZE;
  }

  if (!in_.rst_n) {
    for (int t = 0; t < NumThreads; t++) {
      out.flush_valid[t] = true;
      out.flush_all[t] = true;
    }
    out_ = out;
    return;
  }

  // commit one thread a cycle, or trap at an excepting head
  for (unsigned n = 0; n < NumThreads; n++) {
    unsigned t = (commit_turn_ + n) % NumThreads;
    Thread &s = threads_[t];
    if (s.rob.empty() || !done(s.rob.front())) continue;
    if (s.rob.front().exception) {
      const Entry &e = s.rob.front();
      out.trap_valid = true;
      out.trap = TrapReport{t, e.issue.uop.pc, e.cause, e.tval};
      out.flush_valid[t] = true;
      out.flush_all[t] = true;
      break;
    }
    unsigned lanes = 0;
    for (const Entry &e : s.rob) {
      if (lanes == CommitWidth || !done(e) || e.exception) break;
      if (resolves(e.issue.uop.fu) && !e.resolved) break;
      CommitLane &c = out.commit[lanes];
      c.rob_id = e.issue.rob_id;
      c.pc = e.issue.uop.pc;
      c.dst = e.issue.dst_tag.valid ? e.issue.uop.dst : AregRef{};
      c.tag = e.issue.dst_tag.tag;
      c.store = e.issue.uop.fu == Fu::Store || e.issue.uop.fu == Fu::Amo;
      c.load = e.issue.uop.fu == Fu::Load;
      out.commit_valid[lanes++] = true;
      if (serializing(e.issue.uop.fu)) {
        out.flush_valid[t] = true;
        out.flush_all[t] = true;
        out.flush_pc[t] = (e.issue.uop.pc + (e.issue.uop.rvc ? 2 : 4)) & ((1ull << PcWidth) - 1);
        break;
      }
      if (e.mispredict) {
        out.flush_valid[t] = true;
        out.flush_all[t] = true;
        out.flush_pc[t] = e.target & ((1ull << PcWidth) - 1);
        break;
      }
    }
    if (lanes) {
      out.commit_thread = t;
      break;
    }
  }

  // in-order issue, one uop a thread, ports by class
  std::array<bool, NumIssuePorts> busy{};
  static const unsigned home[NumThreads][3] = {{PortI0, PortLd0, PortFp0}, {PortI2, PortLd1, PortFp1}};
  for (unsigned n = 0; n < NumThreads; n++) {
    unsigned t = (commit_turn_ + n) % NumThreads;
    Thread &s = threads_[t];
    if (out.flush_valid[t]) continue;
    for (size_t i = 0; i < s.rob.size(); i++) {
      Entry &e = s.rob[i];
      if (e.issued) continue;
      if (e.ready_at > cycle_) break;
      bool memory = e.issue.uop.fu == Fu::Load || e.issue.uop.fu == Fu::Store || e.issue.uop.fu == Fu::Amo;
      if (memory && !e.allocated) break;
      bool early = fault_ == Fault::EarlyIssue && e.issue.age % 97 == 50;
      if (!sources_ready(e) && !early) break;
      Fu fu = e.issue.uop.fu;
      if (serializing(fu) && i != 0) break;
      unsigned port;
      switch (fu) {
        case Fu::Mul: port = PortI0; break;
        case Fu::Div: port = PortI1; break;
        case Fu::Br:
        case Fu::Jal:
        case Fu::Jalr:
        case Fu::Csr:
        case Fu::Sys: port = PortI3; break;
        case Fu::Load: port = home[t][1]; break;
        case Fu::Store:
        case Fu::Amo: port = PortSt; break;
        case Fu::Fpu:
        case Fu::Fdiv: port = home[t][2]; break;
        default: port = home[t][0]; break;
      }
      if (busy[port]) break;
      busy[port] = true;
      out.iss_valid[port] = true;
      out.iss[port] = e.issue;
      if (fu == Fu::Load) {
        out.iss[port].load_bit_valid = true;
        unsigned k = port - PortLd0;
        out.iss[port].load_bit = k * (PoisonWidth / NumLoadPorts) + next_bit_[k] % (PoisonWidth / NumLoadPorts);
      }
      break;
    }
  }

  for (const Clear &c : clears_) {
    if (c.cycle == cycle_) out.poison_clear |= 1u << c.bit;
  }

  // one thread's memory uops a cycle, each on the lane of its age distance
  // from the oldest, as bundle lanes would place them
  int lsq_thread = -1;
  unsigned lsq_base = 0;
  for (unsigned t = 0; t < NumThreads; t++) {
    Thread &s = threads_[t];
    for (const Entry &e : s.rob) {
      Fu fu = e.issue.uop.fu;
      if (e.allocated || e.ready_at > cycle_ + 1 || (fu != Fu::Load && fu != Fu::Store && fu != Fu::Amo)) continue;
      if (lsq_thread < 0) {
        lsq_thread = static_cast<int>(t);
        lsq_base = e.issue.age;
      }
      if (lsq_thread != static_cast<int>(t)) break;
      unsigned lane = (e.issue.age - lsq_base) & AgeMask;
      if (lane >= static_cast<unsigned>(BundleWidth)) break;
      out.lsq_alloc_valid[lane] = true;
      out.lsq_alloc[lane] = LsqAlloc{t, e.issue.rob_id, e.issue.age, fu != Fu::Load};
    }
  }

  for (unsigned t = 0; t < NumThreads; t++) {
    Thread &s = threads_[t];
    bool flushing = out.flush_valid[t];
    unsigned waiting_loads = 0;
    unsigned waiting_stores = 0;
    for (const Entry &e : s.rob) {
      if (e.allocated) continue;
      if (e.issue.uop.fu == Fu::Load) waiting_loads++;
      if (e.issue.uop.fu == Fu::Store || e.issue.uop.fu == Fu::Amo) waiting_stores++;
    }
    bool room = s.rob.size() + DecodeWidth <= RobLimit && s.free_int.size() >= DecodeWidth &&
                s.free_fp.size() >= DecodeWidth && s.loads + waiting_loads + DecodeWidth <= LoadCredits &&
                s.stores + waiting_stores + DecodeWidth <= StoreCredits;
    out.dec_ready[t] = room && !flushing;
    out.dec_enable[t] = true;
    if (trace_ports_) {
      bool redirect = in_.res_valid[t] && in_.res[t].mispredict;
      bool line_room = s.rob.size() + TraceSlots <= RobLimit && s.free_int.size() >= TraceSlots &&
                       s.free_fp.size() >= TraceSlots && s.loads + waiting_loads + TraceSlots <= LoadCredits &&
                       s.stores + waiting_stores + TraceSlots <= StoreCredits;
      out.treq_ready[t] = !flushing && line_room && ((!s.outstanding && !s.response) || redirect);
      if (s.response) {
        out.tresp_valid = true;
        out.tresp_thread = t;
        out.tresp_fetch_id = s.response_fetch_id;
        if (s.response_hit >= 0) {
          const StoredTrace &x = s.traces[s.response_hit];
          out.tresp_hit = true;
          out.tresp_branches = x.branches;
          out.tresp_indirect = x.indirect;
          out.tresp_count = x.uops.size();
          out.tresp_next_pc = x.next_pc;
        }
      }
      if (s.fill) {
        out.fill_valid = true;
        out.fill_thread = t;
        out.fill_pc = s.filled.pc;
        out.fill_branches = s.filled.branches;
        out.fill_dirs = s.filled.dirs;
        out.fill_count = s.filled.uops.size();
        out.fill_next_pc = s.filled.next_pc;
      }
    }
  }
  out_ = out;
}

// ---------------------------------------------------------------------------
// State at the clock edge
// ---------------------------------------------------------------------------

void EngineDouble::clock_edge() {
  const PinsOut &out = out_;

  // registers
  if (!in_.presetn) {
    regs_.fill(0);
    regs_[0] = trace_ports_ ? DSC_CTRL_RESET : (DSC_CTRL_RESET & ~DSC_CTRL_TRACE_EN);
    regs_[4] = DSC_ROB_CAP_RESET;
    regs_[5] = DSC_ROB_CAP_RESET;
    regs_[6] = DSC_SCHED_CAP_RESET;
    regs_[7] = DSC_SCHED_CAP_RESET;
    regs_[8] = DSC_REPLAY_THR_RESET;
    regs_[9] = DSC_REPLAY_WIN_RESET;
    regs_[10] = DSC_DECODE_HYST_RESET;
    for (auto &c : counters_) c.fill(0);
    latch_ = 0;
  } else if (in_.psel && in_.penable) {
    uint32_t a = in_.paddr;
    if (!in_.pwrite && a >= DSC_REG_COUNT_BASE0 && mapped(a) && !(a & 4)) {
      unsigned t = a >= DSC_REG_COUNT_BASE1 ? 1 : 0;
      latch_ = static_cast<uint32_t>(counters_[t][(a - DSC_REG_COUNT_BASE(t)) / 8] >> 32);
    }
    if (in_.pwrite && a == DSC_REG_COUNT_CTRL && (in_.pwdata & DSC_COUNT_CTRL_CLEAR)) {
      for (auto &c : counters_) c.fill(0);
    }
    if (in_.pwrite && a >= DSC_REG_CTRL && a <= DSC_REG_DECODE_HYST && mapped(a) && a < 0x40) {
      regs_[(a - DSC_REG_CTRL) / 4] = in_.pwdata;
    }
  }

  if (!in_.rst_n) {
    reset();
    cycle_++;
    return;
  }
  bool counting = !(regs_[1] & DSC_COUNT_CTRL_FREEZE);
  for (unsigned t = 0; t < NumThreads && counting; t++) counters_[t][DSC_CNT_CYCLES]++;
  // one install a thread a cycle, seen by lookups from the next cycle
  for (Thread &s : threads_) {
    s.fill = false;
    if (!s.pending.empty()) {
      s.filled = s.pending.front();
      s.pending.pop_front();
      s.fill = true;
    }
  }

  // reports
  for (int lane = 0; lane < NumCompLanes; lane++) {
    if (!in_.comp_valid[lane]) continue;
    const Completion &c = in_.comp[lane];
    for (Entry &e : threads_[c.thread].rob) {
      if (e.issue.rob_id == c.rob_id && e.issued) {
        e.completed = true;
        e.exception = c.exception;
        e.cause = c.cause;
        e.tval = c.tval;
      }
    }
  }
  for (unsigned t = 0; t < NumThreads; t++) {
    if (!in_.res_valid[t]) continue;
    for (Entry &e : threads_[t].rob) {
      if (e.issue.rob_id == in_.res[t].rob_id && e.issue.age == in_.res[t].age) {
        e.resolved = true;
        e.mispredict = in_.res[t].mispredict;
        e.target = in_.res[t].target;
      }
    }
  }
  for (int lane = 0; lane < NumLateLanes; lane++) {
    if (!in_.late_valid[lane]) continue;
    unsigned index = in_.late[lane].tag.index();
    ready_[index] = true;
    ready_cycle_[index] = cycle_;
    for (Entry &e : threads_[in_.late[lane].thread].rob) {
      if (e.issue.dst_tag.tag == in_.late[lane].tag && e.issue.age == in_.late[lane].age) e.woken = true;
    }
  }
  for (unsigned t = 0; t < NumThreads; t++) {
    threads_[t].loads -= std::min(threads_[t].loads, in_.load_credit_return[t]);
    if (in_.store_credit_return[t] && threads_[t].stores) threads_[t].stores--;
  }

  // credits are taken at dispatch
  for (int lane = 0; lane < BundleWidth; lane++) {
    if (!out.lsq_alloc_valid[lane]) continue;
    Thread &s = threads_[out.lsq_alloc[lane].thread];
    (out.lsq_alloc[lane].store ? s.stores : s.loads)++;
    for (Entry &e : s.rob) {
      if (e.issue.rob_id == out.lsq_alloc[lane].rob_id) e.allocated = true;
    }
  }

  // commits, traps, flushes
  for (int lane = 0; lane < CommitWidth; lane++) {
    if (!out.commit_valid[lane]) continue;
    Thread &s = threads_[out.commit_thread];
    Entry &e = s.rob.front();
    if (e.issue.dst_tag.valid) {
      unsigned index = map_index(e.issue.uop.dst);
      Ptag previous = s.arch[index];
      s.arch[index] = e.issue.dst_tag.tag;
      (previous.fp ? s.free_fp : s.free_int).push_back(previous.idx);
    }
    if (counting) counters_[out.commit_thread][DSC_CNT_COMMITS]++;
    if (trace_ports_ && (regs_[0] & DSC_CTRL_TRACE_EN)) capture(out.commit_thread, e);
    if (e.issue.uop.fu == Fu::Sys && (e.issue.uop.op == SysFenceI || e.issue.uop.op == SysSfenceVma)) {
      for (Thread &x : threads_) {
        x.traces.clear();
        x.capture.clear();
        x.pending.clear();
        x.fill = false;
      }
    }
    s.rob.pop_front();
  }
  if (out.commit_valid[0]) commit_turn_ = (out.commit_thread + 1) % NumThreads;
  for (unsigned t = 0; t < NumThreads; t++) {
    if (out.flush_valid[t]) flush_thread(t);
  }
  if (out.trap_valid) commit_turn_ = (out.trap.thread + 1) % NumThreads;

  // issue
  for (int p = 0; p < NumIssuePorts; p++) {
    if (!out.iss_valid[p]) continue;
    const Issue &s = out.iss[p];
    for (Entry &e : threads_[s.thread].rob) {
      if (e.issue.rob_id != s.rob_id) continue;
      e.issued = true;
      if (e.issue.dst_tag.valid) {
        unsigned index = e.issue.dst_tag.tag.index();
        Fu fu = e.issue.uop.fu;
        if (fu == Fu::Div || fu == Fu::Fdiv || fu == Fu::Amo) break;
        unsigned latency = fu == Fu::Mul ? LatMul : fu == Fu::Load ? LatLoad : fu == Fu::Fpu ? LatFpu : LatAlu;
        ready_[index] = true;
        ready_cycle_[index] = cycle_ + latency - 1;
      }
      if (e.issue.uop.fu == Fu::Load) {
        clears_.push_back(Clear{cycle_ + 6, s.load_bit, s.thread});
        next_bit_[s.load_bit / (PoisonWidth / NumLoadPorts)]++;
      }
      break;
    }
  }
  clears_.erase(std::remove_if(clears_.begin(), clears_.end(), [&](const Clear &c) { return c.cycle <= cycle_; }),
                clears_.end());

  // trace requests: every request misses
  for (unsigned t = 0; t < NumThreads; t++) {
    Thread &s = threads_[t];
    if (!s.response) continue;
    s.response = false;
    if (out.flush_valid[t]) continue;
    if (s.response_hit < 0) {
      s.outstanding = true;
      continue;
    }
    const StoredTrace &x = s.traces[s.response_hit];
    for (size_t i = 0; i < x.uops.size(); i++) {
      rename(t, x.uops[i], s.response_fetch_id, true, false, false);
      s.rob.back().ready_at += i / BundleWidth;
    }
  }
  if (trace_ports_ && in_.treq_valid && out.treq_ready[in_.treq_thread]) {
    unsigned t = in_.treq_thread;
    Thread &s = threads_[t];
    s.response = true;
    s.response_fetch_id = in_.treq_fetch_id;
    s.response_hit = -1;
    bool enabled = regs_[0] & DSC_CTRL_TRACE_EN;
    for (size_t i = 0; i < s.traces.size() && enabled; i++) {
      const StoredTrace &x = s.traces[i];
      unsigned mask = (1u << x.branches) - 1;
      if (x.pc != (in_.treq_pc & ((1ull << PcWidth) - 1)) || (x.dirs & mask) != (in_.treq_dirs & mask)) continue;
      if (s.response_hit < 0 || x.uops.size() > s.traces[s.response_hit].uops.size()) s.response_hit = i;
    }
    if (counting) counters_[t][DSC_CNT_LOOKUPS]++;
    if (counting && s.response_hit >= 0) counters_[t][DSC_CNT_HITS]++;
  }
  for (Thread &s : threads_) {
    if (s.fill) s.traces.push_back(s.filled);
  }

  // rename and dispatch of a decode group
  if (in_.dec_valid[0] && out.dec_ready[in_.dec_thread]) {
    unsigned t = in_.dec_thread;
    for (int lane = 0; lane < DecodeWidth && in_.dec_valid[lane]; lane++) {
      rename(t, in_.dec_uop[lane], in_.dec_fetch_id[lane], false, in_.dec_block_start[lane], in_.dec_block_end[lane]);
      if (in_.dec_block_end[lane]) threads_[t].outstanding = false;
    }
  }
  cycle_++;
}

}  // namespace dsc
