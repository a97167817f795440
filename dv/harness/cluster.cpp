// =============================================================================
// cluster.cpp : execution cluster, register file, LSQ reports
// =============================================================================

#include <cinttypes>
#include <cstdio>

#include "neighborhood.h"

namespace dsc {

namespace {

constexpr uint64_t PcMask = (1ull << PcWidth) - 1;

bool renamed(const AregRef &r) { return r.valid && (r.fp || r.num != 0); }
bool serializing(Fu fu) { return fu == Fu::Csr || fu == Fu::Sys || fu == Fu::Amo; }

bool port_takes(unsigned port, Fu fu) {
  switch (port) {
    case PortI0: return fu == Fu::Alu || fu == Fu::Mul;
    case PortI1: return fu == Fu::Alu || fu == Fu::Div;
    case PortI2: return fu == Fu::Alu;
    case PortI3:
      return fu == Fu::Alu || fu == Fu::Br || fu == Fu::Jal || fu == Fu::Jalr || fu == Fu::Csr || fu == Fu::Sys;
    case PortLd0:
    case PortLd1: return fu == Fu::Load;
    case PortSt: return fu == Fu::Store || fu == Fu::Amo;
    default: return fu == Fu::Fpu || fu == Fu::Fdiv;
  }
}

uint64_t size_mask(unsigned size) { return size >= 8 ? ~0ull : ((1ull << (8 * size)) - 1); }

// A wakeup held past its completion waits here until the completion is presented
constexpr uint64_t WakeParked = UINT64_MAX;
constexpr uint64_t WakeHoldMin = 20;
constexpr uint64_t WakeHoldMax = 400;

const char *port_name(unsigned port) {
  static const char *const names[] = {"I0", "I1", "I2", "I3", "LD0", "LD1", "ST", "FP0", "FP1"};
  return port < 9 ? names[port] : "?";
}

}  // namespace

// ---------------------------------------------------------------------------
// Reports presented this cycle
// ---------------------------------------------------------------------------

void Neighborhood::drive_cluster(PinsIn &in) {
  executing_.erase(std::remove_if(executing_.begin(), executing_.end(),
                                  [](const ExecPtr &e) { return !e->live || e->finished; }),
                   executing_.end());
  presented_completions_.clear();
  presented_resolution_.fill(nullptr);
  std::uniform_int_distribution<unsigned> coin(0, 99);
  bool jitter = options_.stall > 0.0;

  auto completion = [&](const ExecPtr &e) {
    Completion c;
    c.thread = e->issue.thread;
    c.rob_id = e->issue.rob_id;
    c.poison = e->poison;
    c.exception = e->exception;
    c.cause = e->cause;
    c.tval = e->tval;
    e->uop->completed = true;
    e->uop->exception = e->exception;
    e->uop->cause = e->cause;
    e->uop->tval = e->tval;
    e->uop->executing = false;
    presented_completions_.push_back(e);
    return c;
  };
  auto report_done = [](const ExecPtr &e) {
    if (e->reports > 0 && --e->reports == 0) e->finished = true;
  };

  // fixed lanes
  for (int p = 0; p < NumIssuePorts; p++) {
    auto it = fixed_lane_[p].find(cycle_);
    if (it == fixed_lane_[p].end()) continue;
    ExecPtr e = it->second;
    fixed_lane_[p].erase(it);
    if (!e->live) continue;
    in.comp_valid[p] = true;
    in.comp[p] = completion(e);
    report_done(e);
  }

  // late wakeups, then late and LSQ completions, oldest due first
  // A late result is in the register file before its uop can complete
  auto parked_dead = [](const Report &r) { return r.cycle == WakeParked && !r.exec->live; };
  late_wakes_.erase(std::remove_if(late_wakes_.begin(), late_wakes_.end(), parked_dead), late_wakes_.end());
  auto pick = [&](std::vector<Report> &queue, int lanes, auto &&present) {
    std::sort(queue.begin(), queue.end(), [](const Report &a, const Report &b) { return a.cycle < b.cycle; });
    int used = 0;
    for (auto it = queue.begin(); it != queue.end() && used < lanes;) {
      if (!it->exec->live) {
        it = queue.erase(it);
        continue;
      }
      if (it->cycle > cycle_) break;
      bool waits = &queue != &late_wakes_ && it->exec->writes && !it->exec->woken && !it->exec->wake_last;
      bool same_tag = &queue == &late_wakes_ && used > 0 && in.late[0].tag == it->exec->issue.dst_tag.tag;
      if (waits || same_tag || (jitter && coin(random_) < 100 * options_.stall)) {
        ++it;
        continue;
      }
      present(used, it->exec);
      used++;
      it = queue.erase(it);
    }
  };
  pick(late_wakes_, NumLateLanes, [&](int lane, const ExecPtr &e) {
    in.late_valid[lane] = true;
    in.late[lane] = LateWake{e->issue.thread, e->issue.dst_tag.tag, e->issue.age};
    unsigned index = e->issue.dst_tag.tag.index();
    if (e->wake_last) {
      // The value went to the register file with the completion, and the
      // tag may have been released and written again since.
      bool reused = tag_owner_[index] != 0 && tag_owner_[index] != e->uop->serial;
      if (e->uop->committed) late_stats_.after_commit++;
      if (reused) late_stats_.after_reuse++;
      if (!reused) prf_written_[index] = cycle_;
    } else {
      prf_[index] = e->value;
      prf_written_[index] = cycle_;
    }
    e->uop->value_written = true;
    e->woken = true;
    last_wake_[index] = e;
    last_wake_cycle_[index] = cycle_;
    report_done(e);
  });
  auto late_completion = [&](unsigned lane, const ExecPtr &e) {
    in.comp_valid[lane] = true;
    in.comp[lane] = completion(e);
    e->completion_cycle = cycle_;
    e->completion_lane = lane;
    if (e->wake_last && e->writes && !e->woken) {
      prf_[e->issue.dst_tag.tag.index()] = e->value;
      std::uniform_int_distribution<uint64_t> hold(WakeHoldMin, WakeHoldMax);
      for (Report &r : late_wakes_) {
        if (r.exec == e) r.cycle = cycle_ + hold(random_);
      }
      late_stats_.completed_first++;
    }
    report_done(e);
  };
  pick(late_completions_, NumLateLanes, [&](int lane, const ExecPtr &e) { late_completion(LaneLate0 + lane, e); });
  pick(lsq_completions_, 2, [&](int lane, const ExecPtr &e) { late_completion(LaneLsq0 + lane, e); });

  // load outcomes, exactly five cycles after select
  for (int k = 0; k < NumLoadPorts; k++) {
    auto it = load_outcome_[k].find(cycle_);
    if (it == load_outcome_[k].end()) continue;
    ExecPtr e = it->second;
    load_outcome_[k].erase(it);
    if (!e->live) continue;
    in.ld_resp_valid[k] = true;
    in.ld_resp[k] = e->outcome;
    replay_outcome(e);
    report_done(e);
  }

  // resolutions, one per thread lane
  bool mispredicts[NumThreads] = {false, false};
  std::array<ExecPtr, NumThreads> picked{};
  for (unsigned k = 0; k < NumThreads; k++) {
    if (!picked[k]) older_mid_walk(k, picked);
  }
  for (int k = 0; k < NumThreads; k++) {
    auto &queue = resolutions_[k];
    std::sort(queue.begin(), queue.end(), [](const Report &a, const Report &b) { return a.cycle < b.cycle; });
    const ExecPtr &chosen = picked[k];
    for (auto it = queue.begin(); it != queue.end();) {
      if (!it->exec->live) {
        it = queue.erase(it);
        continue;
      }
      if (chosen && it->exec != chosen) {
        ++it;
        continue;
      }
      if (!chosen && it->cycle > cycle_) break;
      if (!chosen && recovery_hold(k, it->exec)) {
        ++it;
        continue;
      }
      ExecPtr e = it->exec;
      queue.erase(it);
      DynPtr u = e->uop;
      Resolution r;
      r.rob_id = e->issue.rob_id;
      r.age = e->issue.age;
      r.poison = e->poison;
      r.ckpt = e->issue.ckpt;
      r.taken = e->result.taken;
      r.target = e->result.next_pc & PcMask;
      if (e->issue.uop.fu == Fu::Br) {
        r.mispredict = e->result.taken != e->issue.uop.pred_taken;
      } else {
        r.mispredict = (e->result.next_pc & PcMask) != (u->path.pred_next & PcMask);
      }
      in.res_valid[k] = true;
      in.res[k] = r;
      if (options_.log_front_end) {
        std::printf("%8" PRIu64 " t%d resolution %s age %u ckpt %d.%u.%u target %010" PRIx64 " %s\n", cycle_, k,
                    r.mispredict ? "mispredict" : "correct", r.age, r.ckpt.valid, r.ckpt.id, r.ckpt.exit, r.target,
                    uop_text(u).c_str());
      }
      presented_resolution_[k] = e;
      u->resolved = true;
      u->resolve_cycle = cycle_;
      u->mispredicted = r.mispredict;
      u->resolved_target = e->result.next_pc;
      threads_[k].resolutions++;
      if (r.mispredict && u->trace && u->replayed_by_miss && cycle_ == e->select + ResolveMinLat) {
        replay_[k].replay_branch++;
      }
      if (r.mispredict) {
        mispredicts[k] = true;
        // An older branch can resolve in the flush cycle of a younger one, so the
        // mispredict before it is kept for that flush.
        ThreadState &t = threads_[k];
        if (!u->stale && !u->squashed && u->thread == static_cast<unsigned>(k)) {
          t.prior_mispredict = t.last_mispredict;
          t.prior_mispredict_cycle = t.last_mispredict_cycle;
          t.last_mispredict = u;
          t.last_mispredict_cycle = cycle_;
          redirect(t, u);
        }
      }
      report_done(e);
      break;
    }
  }
  for (unsigned k = 0; k < NumThreads; k++) {
    if (mispredicts[k] && in.res[k].ckpt.valid) start_repair_sample(k, mispredicts[0] && mispredicts[1]);
  }
  recovery_presented(in, mispredicts);
  if (mispredicts[0] && mispredicts[1]) {
    simultaneous_repairs_++;
  } else if (mispredicts[0] || mispredicts[1]) {
    single_repairs_++;
  }

  // credits of freed LSQ entries
  for (unsigned k = 0; k < NumThreads; k++) {
    in.load_credit_return[k] = lsq_.load_returns(k, cycle_);
    in.store_credit_return[k] = lsq_.store_return(k, cycle_);
  }
}

// ---------------------------------------------------------------------------
// Issue: operands, result, report schedule
// ---------------------------------------------------------------------------

uint64_t Neighborhood::read_source(const Issue &s, int i, const DynPtr &u) {
  const AregRef &src = u->path.uop.src[i];
  const PtagRef &tag = s.src_tag[i];
  if (!s.uop.src[i].valid || !src.valid) {
    if (tag.valid && !renamed(src)) fail(s.thread, "source %d of %s is absent but names a tag", i, uop_text(u).c_str());
    return 0;
  }
  if (!renamed(src)) {
    if (tag.valid) fail(s.thread, "source %d of %s is x0 but names a tag", i, uop_text(u).c_str());
    return 0;
  }
  if (!tag.valid) {
    fail(s.thread, "source %d of %s has no tag", i, uop_text(u).c_str());
    return 0;
  }
  if (tag.tag.fp != src.fp || tag.tag.idx >= static_cast<unsigned>(tag.tag.fp ? NumFpTags : NumIntTags)) {
    fail(s.thread, "source %d of %s names tag %c%u of the wrong class or range", i, uop_text(u).c_str(),
         tag.tag.fp ? 'f' : 'i', tag.tag.idx);
    return 0;
  }
  return prf_[tag.tag.index()];
}

void Neighborhood::issue(const Issue &s, unsigned port) {
  if (s.thread >= NumThreads || !threads_[s.thread].active) {
    fail(-1, "issue on port %u for inactive thread %u", port, s.thread);
    return;
  }
  ThreadState &t = threads_[s.thread];
  DynPtr u = match_age(t, s.age, &s.uop, s.fetch_id, -1);
  if (!u) {
    fail(t.thread, "port %u issues pc %010" PRIx64 " age %u fetch id %u, which matches no delivered uop", port,
         s.uop.pc, s.age, s.fetch_id);
    u = std::make_shared<DynUop>();
    u->thread = t.thread;
    u->path.uop = s.uop;
    u->path.pred_next = s.uop.pc + (s.uop.rvc ? 2 : 4);
    u->needs_resolution = s.uop.fu == Fu::Br || s.uop.fu == Fu::Jalr;
  } else {
    // A trace slot stores x0 as no register, so a trace uop shows a source or
    // destination x0 as not valid. On the decode path a source x0 may also
    // come as not valid. Fields of a register that is not valid are free.
    Uop expected = u->path.uop;
    Uop seen = s.uop;
    expected.pc &= PcMask;
    auto is_x0 = [](const AregRef &r) { return r.valid && !r.fp && r.num == 0; };
    auto absent = [](AregRef &want, AregRef &got) {
      if (want.valid) return;
      want = AregRef{};
      got.fp = false;
      got.num = 0;
    };
    for (int i = 0; i < NumSrcs; i++) {
      if (is_x0(expected.src[i]) && (u->trace || !seen.src[i].valid)) expected.src[i].valid = false;
      absent(expected.src[i], seen.src[i]);
    }
    if (u->trace && is_x0(expected.dst) && !seen.dst.valid) expected.dst.valid = false;
    absent(expected.dst, seen.dst);
    if (!(expected == seen)) {
      fail(t.thread, "port %u payload uop %s differs from the delivered %s", port, describe(s.uop).c_str(),
           uop_text(u).c_str());
    }
    if (!port_takes(port, s.uop.fu)) fail(t.thread, "%s issued on port %u", uop_text(u).c_str(), port);
    if (u->executing) fail(t.thread, "%s issued again while in execution", uop_text(u).c_str());
    if (u->completed) fail(t.thread, "%s issued again after its completion", uop_text(u).c_str());
    if (serializing(s.uop.fu) && t.flight.front() != u) {
      fail(t.thread, "serializing %s issued while older uops are uncommitted", uop_text(u).c_str());
    }
    if (u->rob_known && u->rob_id != s.rob_id) {
      fail(t.thread, "%s issued with ROB id %u, earlier %u", uop_text(u).c_str(), s.rob_id, u->rob_id);
    }
    u->rob_known = true;
    u->rob_id = s.rob_id;
    bool memory = s.uop.fu == Fu::Load || s.uop.fu == Fu::Store || s.uop.fu == Fu::Amo;
    if (memory && !u->lsq_allocated) {
      fail(t.thread, "%s issued without an LSQ allocation", uop_text(u).c_str());
    }
    if (s.load_bit_valid != (s.uop.fu == Fu::Load)) {
      fail(t.thread, "%s issued with load_bit_valid %d", uop_text(u).c_str(), s.load_bit_valid);
    }
    check_destination(t, u, s);
    check_sources(t, u, s);
  }

  note_dispatched(t, u);
  note_issued(u);

  auto e = std::make_shared<Exec>();
  e->uop = u;
  e->issue = s;
  e->port = port;
  e->select = cycle_;
  e->poison = s.poison;

  ExecInput input;
  for (int i = 0; i < NumSrcs; i++) input.src[i] = read_source(s, i, u);
  input.raw = u->path.raw;
  input.frm = u->path.correct ? oracle_frm(t, u->path.oracle) : t.iss->frm();
  Uop work = s.uop;
  work.pc = u->path.uop.pc;
  work.src = u->path.uop.src;
  ExecResult r = execute(work, input);
  e->result = r;
  e->value = r.value;
  e->writes = r.writes;
  e->exception = r.exception;
  e->cause = r.cause;
  e->tval = r.tval;

  // A uop that reads a missed or conflicted load's wrong value computes with
  // it, and the cancel drops it before any report.
  if (u->path.correct && clean_path(t, u) && !doomed(s.poison)) {
    const IssStep &step = oracle_step(t, u->path.oracle);
    if (step.trapped) {
      if ((s.uop.fu == Fu::Load || s.uop.fu == Fu::Store) && step.cause != CauseIllegal && r.address != step.tval &&
          (step.cause == CauseLoadFault || step.cause == CauseStoreFault)) {
        fail(t.thread, "%s address %010" PRIx64 ", oracle faults at %010" PRIx64, uop_text(u).c_str(), r.address,
             step.tval);
      }
      e->exception = true;
      e->cause = step.cause;
      e->tval = step.tval;
      e->writes = false;
    } else {
      e->exception = false;
      switch (s.uop.fu) {
        case Fu::Load:
          if (r.address != step.address) {
            fail(t.thread, "%s address %010" PRIx64 ", oracle %010" PRIx64 " (wrong operand tags)",
                 uop_text(u).c_str(), r.address, step.address);
          }
          e->value = step.value;
          e->writes = step.writes;
          break;
        case Fu::Store:
          if (r.address != step.address || ((r.store_data ^ step.store_value) & size_mask(r.size)) != 0) {
            fail(t.thread, "%s stores %016" PRIx64 " at %010" PRIx64 ", oracle %016" PRIx64 " at %010" PRIx64,
                 uop_text(u).c_str(), r.store_data, r.address, step.store_value, step.address);
          }
          break;
        case Fu::Csr:
        case Fu::Amo:
          e->value = step.value;
          e->writes = step.writes;
          break;
        case Fu::Sys: break;
        case Fu::Br:
        case Fu::Jalr:
          if (r.next_pc != step.next_pc) {
            fail(t.thread, "%s resolves to %010" PRIx64 ", oracle %010" PRIx64 " (wrong operand tags)",
                 uop_text(u).c_str(), r.next_pc, step.next_pc);
          }
          break;
        default:
          if (step.writes && r.value != step.value) {
            fail(t.thread, "%s computes %016" PRIx64 ", oracle %016" PRIx64 " (wrong operand tags)",
                 uop_text(u).c_str(), r.value, step.value);
          }
          break;
      }
    }
  } else if (s.uop.fu == Fu::Load || s.uop.fu == Fu::Store || s.uop.fu == Fu::Amo) {
    SparseMemory &memory = t.program->memory();
    if (!r.exception && !memory.mapped(r.address, r.size)) {
      e->exception = true;
      e->cause = s.uop.fu == Fu::Load ? CauseLoadFault : CauseStoreFault;
      e->tval = r.address;
      e->writes = false;
    } else if (!r.exception && s.uop.fu == Fu::Load) {
      e->value = load_value(s.uop, memory.peek(r.address, r.size));
      e->writes = true;
    } else if (s.uop.fu == Fu::Amo) {
      e->value = 0;
      e->writes = true;
    }
  }
  // Every renamed destination is broadcast, with a don't-care value after an exception
  e->writes = s.dst_tag.valid && renamed(s.uop.dst);
  if (e->exception) e->value = 0;

  u->executing = true;
  u->issues++;
  u->last_select = cycle_;
  u->value_written = false;
  schedule_reports(e);
  executing_.push_back(e);
  replay_issue(e);
}

void Neighborhood::schedule_reports(const ExecPtr &e) {
  uint64_t t = e->select;
  Fu fu = e->issue.uop.fu;
  unsigned index = e->issue.dst_tag.tag.index();
  std::uniform_int_distribution<unsigned> extra(0, options_.stall > 0.0 ? 12 : 3);

  auto fixed = [&](unsigned lane, uint64_t when) {
    auto &slots = fixed_lane_[lane];
    auto it = slots.find(when);
    if (it != slots.end() && it->second->live) {
      fail(e->issue.thread, "completion lane %u already holds a report for cycle %" PRIu64 " (%s and %s)", lane,
           when, uop_text(it->second->uop).c_str(), uop_text(e->uop).c_str());
      while (slots.count(when)) when++;
    }
    slots[when] = e;
    e->reports++;
  };
  auto broadcast = [&](uint64_t when) {
    if (e->writes) prf_writes_.push_back(PrfWrite{when, index, e->value, e});
  };
  auto late_wake = [&](uint64_t when) {
    std::bernoulli_distribution first(options_.complete_before_wake);
    e->wake_last = options_.complete_before_wake > 0.0 && first(random_);
    late_wakes_.push_back(Report{e->wake_last ? WakeParked : when, e});
    e->reports++;
  };

  switch (fu) {
    case Fu::Mul:
      broadcast(t + LatMul - 1);
      fixed(e->port, t + CompleteMinLat);
      break;
    case Fu::Load: {
      // A load that misses or conflicts broadcasts a wrong value, so that a
      // consumer escaping its cancel diverges from the simulator.
      e->outcome = lsq_.outcome(e->issue.thread, e->uop->conflicts);
      if (e->outcome == LoadHit) {
        broadcast(t + LatLoad - 1);
      } else if (e->writes) {
        prf_writes_.push_back(PrfWrite{t + LatLoad - 1, index, ~e->value ^ 0x5a5a5a5a5a5a5a5aull, e});
      }
      load_outcome_[e->port - PortLd0][t + LoadOutcomeLat] = e;
      e->reports++;
      if (e->outcome == LoadHit) {
        fixed(e->port, t + CompLatLoad);
      } else if (e->outcome == LoadMiss) {
        uint64_t fill = t + lsq_.miss_latency();
        if (e->writes) late_wake(fill);
        lsq_completions_.push_back(Report{fill, e});
        e->reports++;
      }
      break;
    }
    case Fu::Store: fixed(e->port, t + CompleteMinLat); break;
    case Fu::Fpu:
      broadcast(t + LatFpu - 1);
      fixed(e->port, t + CompLatFpu);
      break;
    case Fu::Div:
    case Fu::Fdiv:
    case Fu::Amo: {
      uint64_t wake = t + LateWakeMinLat + extra(random_);
      if (fu != Fu::Amo) wake = std::max<uint64_t>(wake, t + options_.divide_latency);
      if (e->writes) late_wake(wake);
      auto &queue = fu == Fu::Amo ? lsq_completions_ : late_completions_;
      queue.push_back(Report{wake, e});
      e->reports++;
      break;
    }
    default:
      broadcast(t + LatAlu - 1);
      fixed(e->port, t + CompleteMinLat);
      break;
  }

  // A resolution comes at least four cycles after select, later when held back
  if (fu == Fu::Br || fu == Fu::Jalr) {
    uint64_t when = t + ResolveMinLat;
    if (options_.branchy && fu == Fu::Br) {
      std::uniform_int_distribution<unsigned> hold(20, 150);
      when += hold(random_);
    } else if (options_.stall > 0.0) {
      when += extra(random_) / 4;
    }
    resolutions_[e->issue.thread].push_back(Report{when, e});
    e->reports++;
  }
}

void Neighborhood::apply_prf_writes() {
  for (auto it = prf_writes_.begin(); it != prf_writes_.end();) {
    if (!it->exec->live) {
      it = prf_writes_.erase(it);
      continue;
    }
    if (it->cycle > cycle_) {
      ++it;
      continue;
    }
    prf_[it->index] = it->value;
    prf_written_[it->index] = cycle_;
    it->exec->uop->value_written = true;
    it = prf_writes_.erase(it);
  }
}

// ---------------------------------------------------------------------------
// Poison
// ---------------------------------------------------------------------------

void Neighborhood::observe_poison(uint32_t clear, uint32_t cancel, const PinsIn &in) {
  if (clear & cancel) fail(-1, "poison bits %04x both cleared and cancelled", clear & cancel);
  replay_masks(clear, cancel);
  if (cancel) {
    for (const ExecPtr &e : executing_) {
      if (!e->live || !(e->poison & cancel)) continue;
      e->live = false;
      replay_drop(e, cancel);
      DynPtr u = e->uop;
      u->executing = false;
      u->value_written = false;
      for (const ExecPtr &c : presented_completions_) {
        if (c == e) u->completed = false;
      }
      for (int k = 0; k < NumThreads; k++) {
        if (presented_resolution_[k] == e) {
          u->resolved = false;
          fail(k, "resolution of %s dropped by a cancel in its own cycle", uop_text(u).c_str());
        }
      }
    }
  }
  if (clear) {
    for (const ExecPtr &e : executing_) e->poison &= ~clear;
  }
  (void)in;
}

// Correct-path uops behind a stale wrong path read its values until the flush
bool Neighborhood::clean_path(const ThreadState &t, const DynPtr &u) const {
  for (const DynPtr &x : t.flight) {
    if (x == u) return true;
    if (x->stale || !x->path.correct) return false;
  }
  return true;
}

// ---------------------------------------------------------------------------
// Late wakeups held past their completion
// ---------------------------------------------------------------------------

// The committed map names the tag, so a wakeup still due for it is that of
// its committed writer
bool Neighborhood::late_wake_pending(unsigned thread, const Ptag &tag) const {
  for (const Report &r : late_wakes_) {
    const ExecPtr &e = r.exec;
    if (e->live && !e->woken && e->issue.thread == thread && e->issue.dst_tag.tag == tag && e->uop->committed) {
      return true;
    }
  }
  return false;
}

std::string Neighborhood::late_wake_note(const PtagRef &tag) const {
  if (!tag.valid) return "";
  unsigned index = tag.tag.index();
  const ExecPtr &e = last_wake_[index];
  if (!e) return "";
  char text[512];
  int n = std::snprintf(text, sizeof(text),
                        "; tag %c%u was last made ready by the late wakeup in cycle %" PRIu64
                        " (thread %u, age %u) of %s, issued in cycle %" PRIu64 " on %s",
                        tag.tag.fp ? 'f' : 'i', tag.tag.idx, last_wake_cycle_[index], e->issue.thread,
                        e->issue.age, uop_text(e->uop).c_str(), e->select, port_name(e->port));
  if (e->completion_cycle && n > 0 && static_cast<size_t>(n) < sizeof(text)) {
    n += std::snprintf(text + n, sizeof(text) - n, ", completed in cycle %" PRIu64 " on lane %u", e->completion_cycle,
                       e->completion_lane);
  }
  if (e->uop->committed && n > 0 && static_cast<size_t>(n) < sizeof(text)) {
    std::snprintf(text + n, sizeof(text) - n, ", committed in cycle %" PRIu64, e->uop->commit_cycle);
  }
  return text;
}

void Neighborhood::report_late_wakes() {
  if (options_.complete_before_wake <= 0.0) return;
  std::printf("Late results completed before their wakeup: %" PRIu64 ", wakeups after their uop's commit %" PRIu64
              ", after the tag's next writer issued %" PRIu64 "\n",
              late_stats_.completed_first, late_stats_.after_commit, late_stats_.after_reuse);
  Check &c = check("late results completed before their wakeup");
  if (late_stats_.completed_first == 0) {
    c.failed = true;
    std::printf("ERROR no late result was completed before its wakeup\n");
  }
}

void Neighborhood::drop_exec_of(const DynPtr &u) {
  for (const ExecPtr &e : executing_) {
    if (e->uop != u) continue;
    e->live = false;
    release_bit(e);
  }
  u->executing = false;
}

}  // namespace dsc
