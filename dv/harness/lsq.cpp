// =============================================================================
// lsq.cpp : LSQ credits and outcomes, poison and replay checks
// =============================================================================

#include "lsq.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "neighborhood.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Credits
// ---------------------------------------------------------------------------

// The LSQ draws from a generator of its own, so that a run without misses
// sees the same front-end and timing draws as before.
LoadStoreQueue::LoadStoreQueue(uint64_t seed, const std::array<double, NumThreads> &miss, double conflict)
    : miss_(miss), conflict_(conflict), random_(seed ^ 0x6c73715f6d6f646cull) {
  for (double rate : miss_) enabled_ |= rate > 0.0;
  enabled_ |= conflict_ > 0.0;
}

void LoadStoreQueue::reset() {
  for (Credits &c : credits_) c = Credits{};
}

bool LoadStoreQueue::allocate(const LsqAlloc &alloc, const std::shared_ptr<DynUop> &uop) {
  Credits &c = credits_[alloc.thread];
  c.entries.push_back(Entry{alloc, uop});
  if (alloc.store) return ++c.stores_out <= StoreCredits;
  return ++c.loads_out <= LoadCredits;
}

void LoadStoreQueue::release(unsigned thread, const std::shared_ptr<DynUop> &uop, uint64_t when) {
  Credits &c = credits_[thread];
  for (auto it = c.entries.begin(); it != c.entries.end(); ++it) {
    if (it->uop != uop) continue;
    (it->alloc.store ? c.store_returns : c.load_returns).push_back(when);
    c.entries.erase(it);
    return;
  }
}

unsigned LoadStoreQueue::load_returns(unsigned thread, uint64_t cycle) {
  Credits &c = credits_[thread];
  unsigned loads = 0;
  while (loads < 2 && !c.load_returns.empty() && c.load_returns.front() <= cycle) {
    c.load_returns.pop_front();
    c.loads_out--;
    loads++;
  }
  return loads;
}

bool LoadStoreQueue::store_return(unsigned thread, uint64_t cycle) {
  Credits &c = credits_[thread];
  if (c.store_returns.empty() || c.store_returns.front() > cycle) return false;
  c.store_returns.pop_front();
  c.stores_out--;
  return true;
}

// ---------------------------------------------------------------------------
// Outcomes
// ---------------------------------------------------------------------------

LoadOutcome LoadStoreQueue::outcome(unsigned thread, unsigned conflicts) {
  if (!enabled_) return LoadHit;
  std::uniform_real_distribution<double> draw(0.0, 1.0);
  double x = draw(random_);
  if (x < miss_[thread]) return LoadMiss;
  if (conflicts < MaxConflicts && x < miss_[thread] + conflict_) return LoadConflict;
  return LoadHit;
}

unsigned LoadStoreQueue::miss_latency() {
  std::uniform_int_distribution<unsigned> latency(LateWakeMinLat, MissLatMax);
  return latency(random_);
}

// ---------------------------------------------------------------------------
// Issue: poison bits, reissue delay, shadow cases
// ---------------------------------------------------------------------------

namespace {

bool renamed_source(const AregRef &r) { return r.valid && (r.fp || r.num != 0); }

}  // namespace

void Neighborhood::replay_issue(const ExecPtr &e) {
  const Issue &s = e->issue;
  DynPtr u = e->uop;
  ThreadState &t = threads_[s.thread];
  ReplayStats &stats = replay_[s.thread];
  if (stats.issued++ == 0) stats.first_issue = cycle_;
  stats.last_issue = cycle_;

  // bits carried only inside their load's shadow
  for (unsigned b = 0; b < PoisonWidth; b++) {
    if (!((s.poison >> b) & 1)) continue;
    const PoisonBit &bit = bits_[b];
    if (!bit.held || cycle_ < bit.select + LatLoad || cycle_ > bit.select + LoadOutcomeLat) {
      fail(s.thread, "%s selected with poison bit %u outside its load's shadow (bit given in cycle %" PRIu64 ")",
           uop_text(u).c_str(), b, bit.held ? bit.select : 0);
    }
  }

  // a load's own bit, from its port's half and free
  if (s.uop.fu == Fu::Load && s.load_bit_valid) {
    unsigned b = s.load_bit;
    bool upper = e->port == PortLd1;
    if ((b >= PoisonWidth / 2) != upper) {
      fail(s.thread, "%s on port %u given poison bit %u of the other load port", uop_text(u).c_str(), e->port, b);
    }
    if (bits_[b].held && cycle_ < bits_[b].free_from) {
      fail(s.thread, "%s given poison bit %u, still held by the load selected in cycle %" PRIu64, uop_text(u).c_str(),
           b, bits_[b].select);
    }
    bits_[b] = PoisonBit{true, e, cycle_, cycle_ + LoadOutcomeLat + 2};
    u->load_issues.push_back(e);
  }

  // multiply or FPU result reserved past the cancel of a load in its poison
  if (s.uop.fu == Fu::Mul || s.uop.fu == Fu::Fpu) {
    uint64_t broadcast = cycle_ + (s.uop.fu == Fu::Mul ? LatMul : LatFpu) - 1;
    for (unsigned b = 0; b < PoisonWidth; b++) {
      if (((s.poison >> b) & 1) && bits_[b].held && broadcast >= bits_[b].select + LoadOutcomeLat + 1) {
        e->shadow_bits |= 1u << b;
      }
    }
    if (e->shadow_bits) stats.shadow_broadcast++;
  }

  // memory uop dispatched between its load producer's broadcast and outcome
  bool memory = s.uop.fu == Fu::Load || s.uop.fu == Fu::Store || s.uop.fu == Fu::Amo;
  if (memory && u->dispatch_known && !u->shadow_counted) {
    auto self = std::find(t.flight.begin(), t.flight.end(), u);
    for (int i = 0; i < NumSrcs && self != t.flight.end(); i++) {
      const AregRef &src = u->path.uop.src[i];
      if (!renamed_source(src)) continue;
      for (auto it = std::make_reverse_iterator(self); it != t.flight.rend(); ++it) {
        const DynPtr &p = *it;
        if (p->squashed || !renamed_source(p->path.uop.dst) || !(p->path.uop.dst == src)) continue;
        for (const std::weak_ptr<Exec> &w : p->load_issues) {
          ExecPtr load = w.lock();
          if (!load || u->dispatch_cycle < load->select + LatLoad - 1 ||
              u->dispatch_cycle > load->select + LoadOutcomeLat) {
            continue;
          }
          u->shadow_counted = true;
          shadow_dispatches_.push_back(ShadowDispatch{s.thread, load});
          stats.shadow_dispatch++;
        }
        break;
      }
    }
  }

  // reissue delay, from the cancel and from operands ready again
  if (u->replay_pending) {
    u->replay_pending = false;
    if (cycle_ < u->cancel_cycle) {
      fail(s.thread, "%s reissued before the cancel of its conflict in cycle %" PRIu64, uop_text(u).c_str(),
           u->cancel_cycle);
    }
    uint64_t ready = u->cancel_cycle + 1;
    for (int i = 0; i < NumSrcs; i++) {
      if (s.src_tag[i].valid) ready = std::max(ready, prf_written_[s.src_tag[i].tag.index()] + 1);
    }
    for (const auto &window : demotions_[s.thread]) {
      if (ready >= window.first && ready < window.second) ready = window.second;
    }
    uint64_t raw = cycle_ > u->cancel_cycle ? cycle_ - u->cancel_cycle : 0;
    uint64_t delay = cycle_ > ready ? cycle_ - ready : 0;
    stats.reissues++;
    stats.reissue_raw_max = std::max(stats.reissue_raw_max, raw);
    if (delay > stats.reissue_max) {
      stats.reissue_max = delay;
      reissue_worst_[s.thread] = uop_text(u) + " in cycle " + std::to_string(cycle_);
    }
  }
}

// ---------------------------------------------------------------------------
// Outcomes presented, masks seen
// ---------------------------------------------------------------------------

void Neighborhood::replay_outcome(const ExecPtr &e) {
  ReplayStats &stats = replay_[e->issue.thread];
  stats.outcomes++;
  e->outcome_presented = true;
  switch (e->outcome) {
    case LoadHit: stats.hits++; break;
    case LoadMiss: stats.misses++; break;
    default:
      stats.conflicts++;
      e->uop->conflicts++;
      e->uop->executing = false;
      e->uop->replay_pending = true;
      e->uop->cancel_cycle = cycle_ + 1;
      break;
  }
  if (e->outcome != LoadHit) throttle_count_[e->issue.thread]++;
  outcomes_now_.push_back(e);
}

void Neighborhood::replay_masks(uint32_t clear, uint32_t cancel) {
  uint32_t expected_clear = 0;
  uint32_t expected_cancel = 0;
  uint32_t optional = 0;
  for (const ExecPtr &e : outcomes_last_) {
    uint32_t bit = 1u << e->issue.load_bit;
    if (e->uop->squashed) optional |= bit;
    (e->outcome == LoadHit ? expected_clear : expected_cancel) |= bit;
  }
  uint32_t missing = ((expected_clear & ~clear) | (expected_cancel & ~cancel)) & ~optional;
  uint32_t unexpected = (clear & ~expected_clear) | (cancel & ~expected_cancel);
  if (missing || unexpected) {
    fail(-1, "poison clear %04x cancel %04x, outcomes of the previous cycle give clear %04x cancel %04x", clear,
         cancel, expected_clear, expected_cancel);
  }

  // the cancelled loads' tags wait for their fill, conflicted loads reissue
  for (const ExecPtr &e : outcomes_last_) {
    if (e->outcome == LoadHit || !((cancel >> e->issue.load_bit) & 1)) continue;
    replay_[e->issue.thread].cancel_bits++;
    e->uop->value_written = false;
  }
  for (unsigned b = 0; b < PoisonWidth; b++) {
    if (((clear | cancel) >> b) & 1) bits_[b].free_from = std::min(bits_[b].free_from, cycle_ + 1);
  }

  for (const ExecPtr &e : executing_) {
    if (e->live && e->select == cycle_ && (e->poison & cancel)) {
      fail(e->issue.thread, "%s selected in the cycle in which its poison %04x is cancelled",
           uop_text(e->uop).c_str(), e->poison & cancel);
    }
  }
  outcomes_last_.swap(outcomes_now_);
  outcomes_now_.clear();
}

// An in-flight uop dropped by a cancel reissues; a dropped load frees its bit
void Neighborhood::replay_drop(const ExecPtr &e, uint32_t cancel) {
  DynPtr u = e->uop;
  ReplayStats &stats = replay_[e->issue.thread];
  stats.dropped++;
  u->replay_pending = true;
  u->cancel_cycle = cycle_;
  u->replayed = true;
  for (unsigned b = 0; b < PoisonWidth; b++) {
    if (((cancel & e->poison) >> b) & 1 && bits_[b].held && bits_[b].load && bits_[b].load->outcome == LoadMiss) {
      u->replayed_by_miss = true;
    }
  }
  if (e->shadow_bits & cancel) stats.shadow_broadcast_cancelled++;
  release_bit(e);
}

void Neighborhood::release_bit(const ExecPtr &e) {
  if (e->issue.uop.fu != Fu::Load || !e->issue.load_bit_valid) return;
  PoisonBit &bit = bits_[e->issue.load_bit];
  if (bit.load == e) bit.free_from = std::min(bit.free_from, cycle_ + 1);
}

bool Neighborhood::doomed(uint32_t poison) const {
  for (unsigned b = 0; b < PoisonWidth; b++) {
    if (((poison >> b) & 1) && bits_[b].held && bits_[b].load && bits_[b].load->outcome != LoadHit) return true;
  }
  return false;
}

// ---------------------------------------------------------------------------
// Replay throttle, modelled from the outcomes presented
// ---------------------------------------------------------------------------

void Neighborhood::throttle_write(unsigned threshold, unsigned window) {
  throttle_pending_ = true;
  throttle_next_threshold_ = threshold;
  throttle_next_window_ = window;
  if (throttle_window_ == 0) {
    throttle_threshold_ = threshold;
    throttle_window_ = window;
    throttle_start_ = cycle_;
    throttle_pending_ = false;
  }
}

void Neighborhood::track_throttle() {
  if (!rst_n_) {
    throttle_start_ = cycle_ + 1;
    throttle_count_.fill(0);
    throttle_demoted_.fill(false);
    return;
  }
  if (throttle_window_ != 0 && cycle_ >= throttle_start_ + throttle_window_) {
    if (throttle_pending_) {
      throttle_threshold_ = throttle_next_threshold_;
      throttle_window_ = throttle_next_window_;
      throttle_pending_ = false;
    }
    for (unsigned k = 0; k < NumThreads; k++) {
      throttle_demoted_[k] = throttle_window_ != 0 && throttle_count_[k] > throttle_threshold_;

      // A window one outcome short of demotion is also waived from the reissue
      // bound, because an outcome at a window edge may count on either side.
      if (throttle_window_ != 0 && throttle_count_[k] + 1 > throttle_threshold_) {
        auto &list = demotions_[k];
        if (!list.empty() && list.back().second == cycle_) {
          list.back().second = cycle_ + throttle_window_;
        } else {
          list.emplace_back(cycle_, cycle_ + throttle_window_);
        }
      }
    }
    throttle_count_.fill(0);
    throttle_start_ = cycle_;
  }
  for (unsigned k = 0; k < NumThreads; k++) {
    if (throttle_demoted_[k] && throttle_window_ != 0) replay_[k].demotion_cycles++;
  }
}

void Neighborhood::reset_replay() {
  lsq_.reset();
  for (PoisonBit &bit : bits_) bit = PoisonBit{};
  outcomes_now_.clear();
  outcomes_last_.clear();
}

// ---------------------------------------------------------------------------
// Report
// ---------------------------------------------------------------------------

void Neighborhood::report_replays() {
  for (const ShadowDispatch &d : shadow_dispatches_) {
    if (d.load->outcome_presented && d.load->outcome != LoadHit) replay_[d.thread].shadow_dispatch_cancelled++;
  }
  const ReplayStats &a = replay_[0];
  const ReplayStats &b = replay_[1];
  std::printf("Replays\n");
  std::printf("  %-34s %10s %10s\n", "event", "thread 0", "thread 1");
  auto row = [](const char *name, uint64_t x, uint64_t y) {
    std::printf("  %-34s %10" PRIu64 " %10" PRIu64 "\n", name, x, y);
  };
  row("uops issued", a.issued, b.issued);
  row("load outcomes", a.outcomes, b.outcomes);
  row("load hits", a.hits, b.hits);
  row("load misses", a.misses, b.misses);
  row("bank conflicts", a.conflicts, b.conflicts);
  row("cancel bits on the poison port", a.cancel_bits, b.cancel_bits);
  row("replays (CntReplays)", counters_[0][DSC_CNT_REPLAYS], counters_[1][DSC_CNT_REPLAYS]);
  row("uops dropped by a cancel", a.dropped, b.dropped);
  row("reissues", a.reissues, b.reissues);
  row("demotion cycles (model)", a.demotion_cycles, b.demotion_cycles);
  row("memory uops dispatched in a shadow", a.shadow_dispatch, b.shadow_dispatch);
  row("  of a load that cancelled", a.shadow_dispatch_cancelled, b.shadow_dispatch_cancelled);
  row("results reserved past the cancel", a.shadow_broadcast, b.shadow_broadcast);
  row("  killed by the cancel", a.shadow_broadcast_cancelled, b.shadow_broadcast_cancelled);
  row("replayed branches out of a trace", a.replay_branch, b.replay_branch);
  row("reissue delay from cancel, max", a.reissue_raw_max, b.reissue_raw_max);
  row("reissue delay from ready, max", a.reissue_max, b.reissue_max);
  auto rate = [](const ReplayStats &x) {
    uint64_t span = x.last_issue - x.first_issue + 1;
    return x.issued ? static_cast<double>(x.issued) / static_cast<double>(span) : 0.0;
  };
  std::printf("  %-34s %10.3f %10.3f\n", "active issue rate", rate(a), rate(b));

  // reissue bound of the specification
  Check &bound = check("reissue bound");
  for (unsigned k = 0; k < NumThreads; k++) {
    if (replay_[k].reissue_max > ReissueBound) {
      bound.failed = true;
      fail(NoCheck, "thread %u reissued a cancelled uop %" PRIu64 " cycles after its operands were ready, bound %" PRIu64
                    " (%s)",
           k, replay_[k].reissue_max, ReissueBound, reissue_worst_[k].c_str());
    }
  }

  // CntReplays lies between the cancels seen and the cancelling outcomes presented
  if (!presetn_pulsed_ && options_.measure_cycles == 0 && !stop_) {
    Check &c = check("replay counter against the ports");
    for (unsigned k = 0; k < NumThreads; k++) {
      uint64_t presented = replay_[k].misses + replay_[k].conflicts;
      uint64_t counted = counters_[k][DSC_CNT_REPLAYS];
      if (counted < replay_[k].cancel_bits || counted > presented) {
        c.failed = true;
        fail(NoCheck, "thread %u CntReplays %" PRIu64 ", cancels seen %" PRIu64 ", cancelling outcomes %" PRIu64, k,
             counted, replay_[k].cancel_bits, presented);
      }
    }
  }

  // directed cases must have happened
  auto expect = [&](bool wanted, const char *name, uint64_t count) {
    if (!wanted) return;
    Check &c = check(name);
    if (count == 0) {
      c.failed = true;
      fail(NoCheck, "%s: the case never occurred", name);
    }
  };
  expect(options_.expect_shadow_dispatch, "consumer dispatched in a missed load's shadow",
         a.shadow_dispatch_cancelled + b.shadow_dispatch_cancelled);
  expect(options_.expect_shadow_broadcast, "reserved result killed by a cancel",
         a.shadow_broadcast_cancelled + b.shadow_broadcast_cancelled);
  expect(options_.expect_replay_branch, "replayed branch mispredicting out of its trace",
         a.replay_branch + b.replay_branch);
  expect(options_.expect_demotion, "replay demotion", a.demotion_cycles + b.demotion_cycles);
  if (options_.min_cycles) {
    Check &c = check("run length");
    if (run_cycles_ < options_.min_cycles) {
      c.failed = true;
      fail(NoCheck, "the run took %" PRIu64 " cycles, fewer than %" PRIu64, run_cycles_, options_.min_cycles);
    }
  }
}

}  // namespace dsc
