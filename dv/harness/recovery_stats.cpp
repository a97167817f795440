// =============================================================================
// recovery_stats.cpp : repair latency, walks and recovery corner cases
// =============================================================================

#include <cinttypes>
#include <cstdio>

#include "dsc_regs.h"
#include "neighborhood.h"

namespace dsc {

namespace {

constexpr uint64_t PcMask = (1ull << PcWidth) - 1;

// ROB ids hold the row above two column bits
constexpr unsigned RobColBits = 2;
constexpr unsigned RobColMask = (1u << RobColBits) - 1;
static_assert(RobColMask + 1 == RobCols, "ROB columns");

// A thread's counters must be still before a sample, so its previous
// mispredict lies this far back. The reads after a sample wait long enough for
// a walk of a full ROB that waited for the other thread's walk.
constexpr uint64_t ProbeGap = 64;
constexpr uint64_t ProbeSettle = 64;

// a decode block that retired this recently may still be in the fill unit
constexpr uint64_t InstallWindow = 64;

// A fill claims its way one cycle after its look and writes its line from the
// next cycle on, at the latest after 4 cycles of waiting, and announces it one
// cycle after the write. The fastest install of a block therefore gives its
// claim 2 cycles before the notice, and the claim is held for up to 5 cycles.
constexpr uint64_t ClaimBeforeNotice = 2;
constexpr uint64_t ClaimHeld = 5;

// a resolution held for pairing is presented alone after this many cycles
constexpr uint64_t PairHold = 40;

// Under --branchy one thread at a time has every resolution held until a
// mispredict renamed without a checkpoint is due, or the limit passes. Its
// older resolutions wait until the walk is over, so that no older branch
// cancels it.
constexpr uint64_t FreezeLimit = 1500;
constexpr uint64_t FreezeOpen = 200;
constexpr uint64_t WalkMargin = 8;

constexpr unsigned ProbeCounters[4] = {DSC_CNT_REPAIRS, DSC_CNT_REPAIR_CYCLES, DSC_CNT_WALKS, DSC_CNT_WALK_CYCLES};

bool memory_uop(Fu fu) { return fu == Fu::Load || fu == Fu::Store || fu == Fu::Amo; }

// A full flush counts as loaded when the ports prove at least this many uops
// of its thread waiting in each bank. ALU uops can go to bank 0 or bank 1, so
// only the classes fixed to a bank are counted there.
constexpr unsigned FlushBankHeld = 4;
constexpr unsigned SchedBanks = 4;
constexpr unsigned AluBank = SchedBanks;

unsigned bank_of(Fu fu) {
  switch (fu) {
    case Fu::Mul:
    case Fu::Div: return 0;
    case Fu::Br:
    case Fu::Jal:
    case Fu::Jalr:
    case Fu::Csr:
    case Fu::Sys: return 1;
    case Fu::Load:
    case Fu::Store:
    case Fu::Amo: return 2;
    case Fu::Fpu:
    case Fu::Fdiv: return 3;
    default: return AluBank;
  }
}

// Each thread's x1 to x31 hold a tag of its share, so the rest are free when
// nothing is in flight
constexpr unsigned FreeIntTags = IntTagsPerThread - 31;

// A bundle in R1 in repair cycle 2 has its loads announced on the LSQ port in
// cycle 4, counted as the harness counts the resolution's cycle
constexpr uint64_t FirstDispatchCycle = 4;

// a followed repair whose first correct-path uop is not dispatched by then is
// counted as lost
constexpr uint64_t FollowLimit = 64;

bool int_writer(const DynUop &u) {
  const AregRef &d = u.path.uop.dst;
  return d.valid && !d.fp && d.num != 0;
}

uint64_t total(const std::map<uint64_t, uint64_t> &histogram) {
  uint64_t n = 0;
  for (const auto &bin : histogram) n += bin.second;
  return n;
}

}  // namespace

Neighborhood::~Neighborhood() = default;

// ---------------------------------------------------------------------------
// Resolutions due
// ---------------------------------------------------------------------------

bool Neighborhood::resolution_mispredicts(const ExecPtr &e) const {
  if (e->issue.uop.fu == Fu::Br) return e->result.taken != e->issue.uop.pred_taken;
  return (e->result.next_pc & PcMask) != (e->uop->path.pred_next & PcMask);
}

namespace {

template <typename Queue, typename Mispredicts>
bool mispredict_due(const Queue &queue, uint64_t cycle, Mispredicts mispredicts) {
  for (const auto &report : queue) {
    if (report.exec->live && report.cycle <= cycle && mispredicts(report.exec)) return true;
  }
  return false;
}

template <typename Queue, typename Mispredicts>
bool mispredict_pending(const Queue &queue, Mispredicts mispredicts) {
  for (const auto &report : queue) {
    if (report.exec->live && mispredicts(report.exec)) return true;
  }
  return false;
}

}  // namespace

// ---------------------------------------------------------------------------
// Repair probe
// ---------------------------------------------------------------------------

// Each sample reads the subject thread's repair and walk counters while they
// are still, presents the held mispredict in the setup cycle of a read of the
// other thread's CntRenamed, reads that counter three more times, and reads the
// repair and walk counters again once the recovery is over. A read in access
// cycle A returns the events of cycles up to A-2.
void Neighborhood::recovery_drive() {
  Recovery &r = *recovery_;
  if (options_.branchy && rst_n_ && !stop_) {
    switch (r.hold) {
      case Recovery::Hold::Open:
        if (cycle_ >= r.hold_change + FreezeOpen) {
          r.hold = Recovery::Hold::Frozen;
          r.held_thread ^= 1;
          r.hold_change = cycle_;
          r.holds++;
        }
        break;
      case Recovery::Hold::Frozen:
        if (cycle_ >= r.hold_change + FreezeLimit) {
          r.hold = Recovery::Hold::Open;
          r.hold_change = cycle_;
          r.holds_timed_out++;
        }
        break;
      case Recovery::Hold::Walking:
        if (cycle_ > r.walk_end[r.held_thread] + WalkMargin) {
          r.hold = Recovery::Hold::Open;
          r.hold_change = cycle_;
        }
        break;
    }
  }
  if (!options_.repair_probe || !rst_n_ || stop_ || !front_end_enabled_ || repairs_closed_) return;
  auto mispredicts = [this](const ExecPtr &e) { return resolution_mispredicts(e) && !branchy_frozen(e); };
  auto push = [this](ApbOp &op, uint32_t address) {
    op = ApbOp{};
    op.address = address;
    apb_queue_.push_back(&op);
  };
  auto all_done = [](const std::array<ApbOp, 4> &ops) {
    for (const ApbOp &op : ops) {
      if (!op.done) return false;
    }
    return true;
  };

  switch (r.phase) {
    case Recovery::Phase::Idle: {
      if (!apb_queue_.empty()) return;
      std::array<bool, NumThreads> due{};
      for (unsigned k = 0; k < NumThreads; k++) {
        due[k] = threads_[k].active && cycle_ >= r.last_mispredict[k] + ProbeGap &&
                 mispredict_due(resolutions_[k], cycle_, mispredicts);
      }
      if (!due[0] && !due[1]) return;

      // Single samples alternate between the threads. Both threads are
      // sampled together only when resolutions are paired.
      if (due[0] && due[1] && !options_.pair_resolutions) {
        due[r.next_subject ^ 1] = false;
      }
      r.subject = due;
      r.valid = true;
      r.after_pushed = false;
      for (unsigned k = 0; k < NumThreads; k++) {
        r.trace[k] = false;
        r.ckpt_valid[k] = false;
        r.request_taken[k] = false;
        r.hit[k] = false;
        r.walk_uops[k] = 0;
        r.walk_entries[k] = 0;
        if (!due[k]) continue;
        for (unsigned i = 0; i < 4; i++) push(r.before[k][i], DSC_COUNT_LO(k, ProbeCounters[i]));
      }
      r.phase = Recovery::Phase::Before;
      return;
    }

    case Recovery::Phase::Before: {
      if (!apb_queue_.empty()) return;
      bool due = false;
      for (unsigned k = 0; k < NumThreads; k++) {
        if (r.subject[k]) due |= mispredict_due(resolutions_[k], cycle_, mispredicts);
      }
      if (!due) {
        r.phase = Recovery::Phase::Idle;
        return;
      }
      r.resolution = cycle_;
      r.phase = Recovery::Phase::Armed;
      bool single = r.subject[0] != r.subject[1];
      if (single) {
        unsigned other = r.subject[0] ? 1 : 0;
        for (ApbOp &op : r.renamed) push(op, DSC_COUNT_LO(other, DSC_CNT_RENAMED));
      }
      return;
    }

    case Recovery::Phase::Armed: return;

    case Recovery::Phase::After: {
      if (!r.after_pushed) {
        if (cycle_ < r.resolution + ProbeSettle || !apb_queue_.empty()) return;
        for (unsigned k = 0; k < NumThreads; k++) {
          if (!r.subject[k]) continue;
          for (unsigned i = 0; i < 4; i++) push(r.after[k][i], DSC_COUNT_LO(k, ProbeCounters[i]));
        }
        r.after_pushed = true;
        return;
      }
      for (unsigned k = 0; k < NumThreads; k++) {
        if (r.subject[k] && !all_done(r.after[k])) return;
      }
      bool single = r.subject[0] != r.subject[1];
      if (single) {
        if (!all_done(r.renamed)) return;
      }
      r.phase = Recovery::Phase::Idle;
      r.next_subject = r.subject[0] ? 1 : 0;
      if (!r.valid) return;

      for (unsigned k = 0; k < NumThreads; k++) {
        if (!r.subject[k]) continue;
        uint32_t delta[4];
        bool error = false;
        for (unsigned i = 0; i < 4; i++) {
          delta[i] = r.after[k][i].read - r.before[k][i].read;
          error |= r.after[k][i].error || r.before[k][i].error;
        }
        uint32_t repairs = delta[0];
        uint32_t repair_cycles = delta[1];
        uint32_t walks = delta[2];
        uint32_t walk_cycles = delta[3];
        if (error || repairs + walks != 1) {
          r.unclassified++;
          continue;
        }
        if (walks == 1) {
          // R1 takes the thread's bundle in the cycle after the last walk cycle
          r.walk[walk_cycles + 1]++;
          r.walk_uops_total += r.walk_uops[k];
          r.walk_cycles_total += walk_cycles;

          // Cycles 1 and s+1 carry no map write, so a walk of n entries counts at
          // least 2 + ceil(n / 6) cycles. The harness's n leaves out dead columns.
          uint64_t least = 2 + (r.walk_uops[k] + 5) / 6;
          if (walk_cycles < least) {
            r.walk_short++;
            fail(k, "walk of %" PRIu64 " uops resolved in cycle %" PRIu64 " counted %u walk cycles, at least %" PRIu64
                    " expected",
                 r.walk_uops[k], r.resolution, walk_cycles, least);
          }
          // With its span known, the walk must keep to the specification's
          // 2 + ceil(n / 6) cycles, n counting the dead columns as well
          if (r.walk_entries[k] != 0) {
            uint64_t spec = 2 + (r.walk_entries[k] + 5) / 6;
            r.walks_spanned++;
            r.walk_span_uops += r.walk_uops[k];
            r.walk_span_entries += r.walk_entries[k];
            r.walk_span_cycles += walk_cycles;
            r.walk_span_least += spec;
            r.walk_late += walk_cycles > spec;
          }
          if (options_.log_front_end) {
            std::printf("%8" PRIu64 " t%u walk of %" PRIu64 " uops over %" PRIu64 " entries, %u walk cycles\n",
                        r.resolution, k, r.walk_uops[k], r.walk_entries[k], walk_cycles);
          }
          continue;
        }
        bool target = r.trace[k] && r.request_taken[k] && r.hit[k];
        if (!single) {
          r.both[repair_cycles]++;
          if (target) repair_latency_both_.push_back(repair_cycles);
          continue;
        }
        (target ? r.trace_hit : r.other_repair)[repair_cycles]++;
        if (target) repair_latency_single_.push_back(repair_cycles);
        if (options_.log_front_end) {
          std::printf("%8" PRIu64 " t%u repair latency %u%s\n", r.resolution, k, repair_cycles,
                      target ? "" : " (not a trace exit with a correct-path hit)");
        }

        // The window runs from the resolution up to the cycle before the
        // bundle, rounded up to the grid of the reads.
        unsigned other = k ^ 1;
        if (r.renamed[0].cycle != r.resolution + 1 || r.resolution >= r.snapshot_cycle) continue;
        uint64_t length = std::max<uint64_t>(repair_cycles, 1);
        unsigned pick = 3;
        for (unsigned i = 1; i < 4; i++) {
          if (r.renamed[i].cycle - 1 - r.resolution >= length) {
            pick = i;
            break;
          }
        }
        r.window_renamed[other] += r.renamed[pick].read - r.renamed[0].read;
        r.window_cycles[other] += r.renamed[pick].cycle - 1 - r.resolution;
        r.windows++;
      }
      return;
    }
  }
}

// Resolution of the held thread kept back under --branchy
bool Neighborhood::branchy_frozen(const ExecPtr &e) const {
  const Recovery &r = *recovery_;
  if (!options_.branchy || e->issue.thread != r.held_thread) return false;
  switch (r.hold) {
    case Recovery::Hold::Open: return false;
    case Recovery::Hold::Frozen: return e->issue.ckpt.valid || !resolution_mispredicts(e);
    case Recovery::Hold::Walking: return true;
  }
  return false;
}

// Decides whether a due resolution waits for the probe or for its pair
bool Neighborhood::recovery_hold(unsigned thread, const ExecPtr &e) {
  Recovery &r = *recovery_;
  if (branchy_frozen(e)) return true;
  bool mispredict = resolution_mispredicts(e);
  auto mispredicts = [this](const ExecPtr &x) { return resolution_mispredicts(x); };
  unsigned other = thread ^ 1;

  if (options_.repair_probe) {
    switch (r.phase) {
      case Recovery::Phase::Idle:
        // a walk of a held thread waits for its sample
        if (mispredict && options_.branchy && r.hold == Recovery::Hold::Frozen && thread == r.held_thread) {
          return true;
        }
        if (mispredict && cycle_ < r.last_mispredict[thread] + ProbeGap) return false;
        break;
      case Recovery::Phase::Before:
      case Recovery::Phase::After:
        if (mispredict) return true;
        break;
      case Recovery::Phase::Armed:
        if (r.subject[thread] != mispredict) return true;
        break;
    }
  }

  if (options_.pair_resolutions && mispredict && in_walk_middle(other)) return true;
  if (options_.pair_resolutions && mispredict && threads_[other].active && !threads_[other].done) {
    bool mid_walk = cycle_ > r.walk_start[thread] && cycle_ <= r.walk_end[thread];
    if (!mid_walk && !mispredict_due(resolutions_[other], cycle_, mispredicts) &&
        mispredict_pending(resolutions_[other], mispredicts)) {
      if (!e->pair_held) e->pair_held_since = cycle_;
      e->pair_held = true;
      if (cycle_ < e->pair_held_since + PairHold) return true;
    }
    e->pair_held = false;
  }
  return false;
}

// ---------------------------------------------------------------------------
// Older mispredict in the middle of a walk
// ---------------------------------------------------------------------------

// The middle of a walk starting in cycle 1 runs from its first map-write
// cycle, 3, up to the cycle before the last walk cycle that the harness takes
// from the uops up to the branch. The walk's own count adds the dead columns,
// so its last cycle is never earlier. A walk that may wait behind the other
// thread's walk, or whose thread has committed since cycle 2, is skipped,
// because it need not be running. With paired resolutions the older
// mispredict waits, up to that last cycle, for a due mispredict of the other
// thread, whose mispredicts are held meanwhile, and both are presented at once.
bool Neighborhood::in_walk_middle(unsigned k) const {
  const Recovery &r = *recovery_;
  return options_.older_mid_walk && r.walk_branch[k] && cycle_ >= r.walk_start[k] + 3 && cycle_ < r.walk_end[k];
}

void Neighborhood::older_mid_walk(unsigned k, std::array<ExecPtr, NumThreads> &picked) {
  Recovery &r = *recovery_;
  if (!options_.older_mid_walk || !r.walk_branch[k]) return;
  uint64_t start = r.walk_start[k];
  uint64_t first = start + 3;
  if (r.walk_end[k] <= first || cycle_ < first) return;
  uint64_t last = r.walk_end[k] - 1;
  bool opened = r.mid_walk_of[k] == start;
  if (cycle_ > last) {
    r.mid_walk_without_older += opened;
    r.walk_branch[k] = nullptr;
    return;
  }

  ThreadState &t = threads_[k];
  if (!opened) {
    r.mid_walk_of[k] = start;
    r.mid_walk_windows++;
    unsigned other = k ^ 1;
    if (r.walk_end[other] != 0 && r.walk_start[other] <= start && r.walk_end[other] + WalkMargin > start) {
      r.mid_walk_beside_other++;
      r.walk_branch[k] = nullptr;
      return;
    }
    std::uniform_int_distribution<uint64_t> at(first, last);
    r.mid_walk_at[k] = at(random_);
  }
  if (t.last_commit_cycle >= start + 2) {
    r.mid_walk_after_commit++;
    r.walk_branch[k] = nullptr;
    return;
  }
  if (cycle_ < r.mid_walk_at[k]) return;

  // the other thread's earliest due mispredict, to present beside it
  unsigned other = k ^ 1;
  ExecPtr partner;
  uint64_t partner_due = UINT64_MAX;
  if (options_.pair_resolutions && threads_[other].active && !threads_[other].done) {
    for (const Report &report : resolutions_[other]) {
      const ExecPtr &e = report.exec;
      if (!e->live || report.cycle > cycle_ || report.cycle >= partner_due) continue;
      if (!resolution_mispredicts(e) || branchy_frozen(e)) continue;
      partner = e;
      partner_due = report.cycle;
    }
    if (!partner && cycle_ < last) return;
  }

  std::vector<ExecPtr> older;
  for (const Report &report : resolutions_[k]) {
    const ExecPtr &e = report.exec;
    const DynPtr &u = e->uop;
    if (!e->live || u->squashed || u->stale || cycle_ < e->select + ResolveMinLat) continue;
    if (!resolution_mispredicts(e)) continue;
    for (const DynPtr &x : t.flight) {
      if (x == r.walk_branch[k]) break;
      if (x == u) {
        older.push_back(e);
        break;
      }
    }
  }
  if (older.empty()) {
    if (cycle_ == last) {
      r.mid_walk_without_older++;
      r.walk_branch[k] = nullptr;
    }
    return;
  }
  // Restarts by a repair and by a new walk take turns where both can follow
  std::vector<ExecPtr> kind[2];
  for (const ExecPtr &x : older) kind[x->issue.ckpt.valid].push_back(x);
  bool repair = r.mid_walk_presented % 2 == 0;
  const std::vector<ExecPtr> &from = kind[repair].empty() ? kind[!repair] : kind[repair];
  std::uniform_int_distribution<size_t> pick(0, from.size() - 1);
  ExecPtr e = from[pick(random_)];
  uint64_t walk_cycle = cycle_ - start;
  r.mid_walk_earliest = std::min(r.mid_walk_earliest, walk_cycle);
  r.mid_walk_latest = std::max(r.mid_walk_latest, walk_cycle);
  r.walk_branch[k] = nullptr;
  r.mid_walk_exec[k] = e;
  r.mid_walk_cycle[k] = cycle_;
  r.mid_walk_ckpt[k] = e->issue.ckpt.valid;
  r.mid_walk_presented++;
  r.mid_walk_paired += partner != nullptr;
  picked[k] = e;
  picked[other] = partner;
  if (options_.log_front_end) {
    std::printf("%8" PRIu64 " t%u older mispredict %s in cycle %" PRIu64 " of a walk ending in cycle %" PRIu64
                " at the earliest%s\n",
                cycle_, k, uop_text(e->uop).c_str(), walk_cycle, last + 1 - start,
                partner ? ", the other thread's mispredict beside it" : "");
  }
}

// ---------------------------------------------------------------------------
// Resolutions presented
// ---------------------------------------------------------------------------

void Neighborhood::recovery_presented(const PinsIn &in, const bool *mispredicts) {
  Recovery &r = *recovery_;

  // corner cases seen at the resolution lanes
  if (mispredicts[0] && mispredicts[1]) {
    r.simultaneous++;
    bool mid_walk = false;
    bool walk_start = false;
    for (unsigned k = 0; k < NumThreads; k++) {
      mid_walk |= cycle_ > r.walk_start[k] && cycle_ <= r.walk_end[k];
      walk_start |= !in.res[k].ckpt.valid;
    }
    r.simultaneous_mid_walk += mid_walk;
    r.simultaneous_walk_start += walk_start;
  }

  for (unsigned k = 0; k < NumThreads; k++) {
    if (!mispredicts[k] || !presented_resolution_[k]) continue;
    ThreadState &t = threads_[k];
    DynPtr branch = presented_resolution_[k]->uop;

    // uops up to the branch, which a walk would cover, and the ROB entries
    // they span when every one of them has shown its ROB id
    uint64_t older = 0;
    bool found = false;
    bool spanned = true;
    uint64_t rows = 0;
    unsigned row = 0;
    unsigned first_col = 0;
    unsigned last_col = 0;
    for (const DynPtr &u : t.flight) {
      older++;
      if (!u->rob_known) {
        spanned = false;
      } else {
        unsigned here = u->rob_id >> RobColBits;
        if (rows == 0) first_col = u->rob_id & RobColMask;
        if (rows == 0 || here != row) rows++;
        row = here;
        last_col = u->rob_id & RobColMask;
      }
      if (u == branch) {
        found = true;
        break;
      }
    }
    if (!found) older = 0;
    uint64_t entries = 0;
    if (found && spanned && rows != 0) entries = static_cast<unsigned>(RobCols) * (rows - 1) + last_col + 1 - first_col;

    // a branch squashed by the flush of this cycle, which the engine ignores
    bool ignored = false;
    if (found && r.previous_branch[k] && cycle_ == r.previous_cycle[k] + 1) {
      for (const DynPtr &u : t.flight) {
        if (u == branch) break;
        if (u == r.previous_branch[k]) {
          r.younger_in_cycle1++;
          ignored = true;
          break;
        }
      }
    }
    if (found && r.previous_walk[k] && cycle_ == r.previous_cycle[k] + 1) {
      bool younger_seen = false;
      for (const DynPtr &u : t.flight) {
        if (u == branch) break;
        younger_seen |= u == r.previous_branch[k];
      }
      r.older_in_walk_cycle1 += !younger_seen;
    }
    r.previous_branch[k] = branch;
    r.previous_cycle[k] = cycle_;
    r.previous_walk[k] = !in.res[k].ckpt.valid;
    r.foreseen_walks += !in.res[k].ckpt.valid;
    r.mid_walk_ended += r.walk_branch[k] && r.mid_walk_of[k] == r.walk_start[k];
    r.walk_branch[k] = !in.res[k].ckpt.valid && found && !ignored ? branch : nullptr;
    if (!in.res[k].ckpt.valid && found) {
      r.walk_start[k] = cycle_;
      r.walk_end[k] = cycle_ + 2 + (older + 5) / 6;
    }
    if (options_.branchy && r.hold == Recovery::Hold::Frozen && k == r.held_thread && !in.res[k].ckpt.valid) {
      r.hold = Recovery::Hold::Walking;
      r.walk_start[k] = cycle_;
      r.walk_end[k] = cycle_ + 2 + (older + 5) / 6;
      r.walk_triggers++;
    }

    // an exit at the trace's first branch with later uops of the trace not yet dispatched
    if (branch->trace && in.res[k].ckpt.valid && in.res[k].ckpt.exit == 0) {
      r.first_exit++;
      bool after = false;
      bool waiting = false;
      for (const DynPtr &u : t.flight) {
        if (u == branch) {
          after = true;
          continue;
        }
        if (!after) continue;
        if (!u->trace || u->fetch_id != branch->fetch_id || u->generation != branch->generation) break;
        waiting |= memory_uop(u->path.uop.fu) && !u->lsq_allocated;
      }
      r.first_exit_in_rename += waiting;
    }

    // A single trace-exit repair is followed to its first correct-path
    // dispatch. The wrong path's writers are counted as delivered, and apart
    // as the ports prove them dispatched.
    Recovery::Followed &f = r.followed[k];
    f.armed = found && !ignored && branch->trace && in.res[k].ckpt.valid && !(mispredicts[0] && mispredicts[1]);
    if (f.armed) {
      f.resolution = cycle_;
      f.branch = branch;
      f.older_writers = 0;
      f.older_loads = 0;
      f.wrong_writers = 0;
      f.wrong_dispatched = 0;
      bool after = false;
      for (const DynPtr &u : t.flight) {
        if (!after) {
          f.older_writers += int_writer(*u);
          f.older_loads += u->path.uop.fu == Fu::Load || u->path.uop.fu == Fu::Amo;
        } else {
          f.wrong_writers += int_writer(*u);
          f.wrong_dispatched += int_writer(*u) && u->dispatch_seen;
        }
        after |= u == branch;
      }
    }

    // the probe's subject
    if (options_.repair_probe && r.phase == Recovery::Phase::Armed && r.subject[k]) {
      r.trace[k] = branch->trace;
      r.ckpt_valid[k] = in.res[k].ckpt.valid;
      r.walk_uops[k] = older;
      r.walk_entries[k] = entries;
    }
    r.last_mispredict[k] = cycle_;
  }

  if (options_.repair_probe && r.phase == Recovery::Phase::Armed) {
    for (unsigned k = 0; k < NumThreads; k++) {
      if (r.subject[k] != mispredicts[k]) r.valid = false;
    }
    r.phase = Recovery::Phase::After;
  }
}

// ---------------------------------------------------------------------------
// Commit, trap and the ports
// ---------------------------------------------------------------------------

void Neighborhood::recovery_commit(ThreadState &t, const DynPtr &u) {
  Recovery &r = *recovery_;
  if (!u->trace && u->block_start) {
    auto key = std::make_pair(t.thread, u->path.uop.pc & PcMask);
    r.block_retired[key] = cycle_;
    r.retiring[t.thread] = key;
  }

  // A serializing uop is a block of its own and is never installed
  Fu fu = u->path.uop.fu;
  bool serializing = fu == Fu::Csr || fu == Fu::Sys || fu == Fu::Amo;
  if (!u->trace && u->block_end && !serializing) r.awaiting_install.emplace_back(r.retiring[t.thread], cycle_);
  while (!r.awaiting_install.empty() && r.awaiting_install.front().second + InstallWindow < cycle_) {
    r.awaiting_install.pop_front();
  }
  r.fetch_id[t.thread] = u->fetch_id;
  r.generation[t.thread] = u->generation;
  r.committed_trace[t.thread] = u->trace;
  if (u->path.uop.fu != Fu::Sys) return;
  if (u->path.uop.op != SysFenceI && u->path.uop.op != SysSfenceVma) return;
  r.invalidates++;
  r.invalidate_cycle = cycle_;
  r.notices_before = r.notices;
  r.notices.clear();
  if (u->path.uop.op == SysSfenceVma) r.sfences[t.thread]++;
}

// A trap at a trace uop whose older trace uops committed and one of whose
// younger trace uops has completed
void Neighborhood::recovery_before_flush(const PinsOut &out) {
  Recovery &r = *recovery_;

  // full flushes, with the uops that each thread holds in the banks
  std::array<std::array<unsigned, SchedBanks + 1>, NumThreads> waiting{};
  std::array<bool, NumThreads> loaded{};
  for (unsigned k = 0; k < NumThreads; k++) {
    for (const DynPtr &u : threads_[k].flight) {
      if (u->waiting) waiting[k][bank_of(u->path.uop.fu)]++;
    }
    loaded[k] = threads_[k].active;
    for (unsigned b = 0; b < SchedBanks; b++) loaded[k] = loaded[k] && waiting[k][b] >= FlushBankHeld;
  }
  for (unsigned k = 0; k < NumThreads; k++) {
    const ThreadState &t = threads_[k];
    if (!t.active || !out.flush_valid[k] || !out.flush_all[k]) continue;
    bool trap = out.trap_valid && out.trap.thread == k;
    r.full_flushes[k][trap]++;
    if (!loaded[k]) continue;
    const ThreadState &other = threads_[1 - k];
    r.full_flush_loaded[k][trap]++;
    r.full_flush_both[k] += loaded[1 - k];
    r.full_flush_alone[k] += !other.active || (other.done && other.flight.empty());
    r.full_flush_squashed[k] += t.flight.size();
    for (unsigned b = 0; b <= SchedBanks; b++) r.full_flush_waiting[k][b] += waiting[k][b];
  }

  if (!out.trap_valid || out.trap.thread >= NumThreads) return;
  ThreadState &t = threads_[out.trap.thread];
  if (!t.active || t.flight.empty()) return;
  const DynPtr &u = t.flight.front();
  if (!u->trace) return;
  r.trace_traps++;
  unsigned k = t.thread;
  bool middle = r.committed_trace[k] && r.fetch_id[k] == u->fetch_id && r.generation[k] == u->generation;
  if (!middle) return;
  for (size_t i = 1; i < t.flight.size(); i++) {
    const DynPtr &later = t.flight[i];
    if (!later->trace || later->fetch_id != u->fetch_id || later->generation != u->generation) break;
    if (later->completed) {
      r.trap_mid_trace++;
      return;
    }
  }
}

Ctx Neighborhood::recovery_context(unsigned thread) const {
  if (!options_.asid_switch || thread >= NumThreads) return Ctx{};
  Ctx ctx;
  ctx.virt = true;
  ctx.asid = 1 + recovery_->sfences[thread] % 2;
  return ctx;
}

void Neighborhood::recovery_observe(const PinsIn &in, const PinsOut &out) {
  Recovery &r = *recovery_;
  if (stop_) return;

  // other thread's totals while both threads still run
  if (options_.repair_probe && !r.snapshot_pushed) {
    bool finished = false;
    for (const ThreadState &t : threads_) finished |= t.active && t.done;
    if (finished) {
      r.snapshot_pushed = true;
      r.snapshot_cycle = cycle_;
      for (unsigned k = 0; k < NumThreads; k++) {
        r.snapshot[2 * k].address = DSC_COUNT_LO(k, DSC_CNT_RENAMED);
        r.snapshot[2 * k + 1].address = DSC_COUNT_LO(k, DSC_CNT_CYCLES);
        apb_queue_.push_back(&r.snapshot[2 * k]);
        apb_queue_.push_back(&r.snapshot[2 * k + 1]);
      }
    }
  }

  for (unsigned k = 0; k < NumThreads; k++) {
    if (out.flush_valid[k] && out.flush_all[k]) {
      r.mid_walk_ended += r.walk_branch[k] && r.mid_walk_of[k] == r.walk_start[k];
      r.walk_end[k] = 0;
      r.walk_branch[k] = nullptr;
    }
  }

  // the older mispredict of a walk's middle, seen by its partial flush
  for (unsigned k = 0; k < NumThreads; k++) {
    if (!r.mid_walk_exec[k] || cycle_ != r.mid_walk_cycle[k] + 1) continue;
    if (r.mid_walk_exec[k]->uop->repaired) {
      r.mid_walk_flushed++;
      r.mid_walk_by_ckpt[r.mid_walk_ckpt[k]]++;
    }
    r.mid_walk_exec[k] = nullptr;
  }

  // correct-path request of the probe's subject, taken in the resolution cycle
  if (options_.repair_probe && r.phase == Recovery::Phase::After && trace_ports_) {
    if (cycle_ == r.resolution && presented_request_ && out.treq_ready[presented_request_thread_] &&
        r.subject[presented_request_thread_]) {
      r.request_taken[presented_request_thread_] = true;
    }
    if (cycle_ == r.resolution + 1 && out.tresp_valid && out.tresp_thread < NumThreads &&
        r.request_taken[out.tresp_thread]) {
      r.hit[out.tresp_thread] = out.tresp_hit;
    }
  }

  if (!trace_ports_) return;

  // Followed repairs: the request taken in cycle 0, a hit and the partial
  // flush in cycle 1, then the first correct-path uop's dispatch. A load is
  // dispatched when the LSQ port announces it.
  for (unsigned k = 0; k < NumThreads; k++) {
    Recovery::Followed &f = r.followed[k];
    if (!f.armed) continue;
    if (out.flush_valid[k] && out.flush_all[k]) {
      f.armed = false;
      continue;
    }
    if (cycle_ == f.resolution) {
      f.armed = presented_request_ && presented_request_thread_ == k && out.treq_ready[k];
      continue;
    }
    if (cycle_ == f.resolution + 1) {
      f.armed = out.tresp_valid && out.tresp_thread == k && out.tresp_hit && out.flush_valid[k];
      if (f.armed) r.followed_total++;
      continue;
    }
    const ThreadState &t = threads_[k];
    DynPtr first;
    for (const DynPtr &u : t.flight) {
      if (u->position > f.branch->position && u->generation >= f.branch->redirect_generation) {
        first = u;
        break;
      }
    }
    if (f.branch->squashed) {
      f.armed = false;
      r.followed_lost++;
      continue;
    }
    if (first && first->path.uop.fu != Fu::Load) {
      f.armed = false;
      r.followed_other_first++;
      continue;
    }
    bool held = f.older_writers <= 1 && f.older_loads == 0 && f.wrong_writers >= FreeIntTags;
    if (first && first->dispatch_known) {
      f.armed = false;
      uint64_t delay = first->dispatch_cycle - f.resolution;
      r.first_load_dispatch[delay]++;
      r.wrong_writers_seen[f.wrong_dispatched]++;
      r.older_writers_seen[f.older_writers]++;
      if (!held) continue;
      r.tags_held++;
      r.tags_held_dispatch[delay]++;
      if (delay > FirstDispatchCycle && r.tags_held_late++ == 0) {
        char text[400];
        std::snprintf(text, sizeof(text),
                      "cycle %" PRIu64 " thread %u: first correct-path load %s dispatched in cycle %" PRIu64
                      " of a repair whose wrong path holds %u integer writers (%u shown dispatched), %u held by older"
                      " uops, expected cycle %" PRIu64,
                      cycle_, k, uop_text(first).c_str(), delay, f.wrong_writers, f.wrong_dispatched, f.older_writers,
                      FirstDispatchCycle);
        r.tags_held_first_late = text;
      }
      continue;
    }
    if (cycle_ > f.resolution + FollowLimit) {
      f.armed = false;
      r.followed_lost++;
    }
  }

  // Invalidate meeting an F2 read and a fill. A claimed fill is dropped
  // without a notice, so the harness keeps the retired decode blocks without
  // one and their age at the invalidate, and judges at the end of the run, from
  // the fastest install of each block, which of them had claimed their way. A
  // notice in the invalidate cycle belongs to a line written the cycle before.
  if (r.invalidate_cycle == cycle_) {
    bool read = out.tresp_valid && out.tresp_hit;
    auto noticed = std::make_pair(static_cast<unsigned>(out.fill_thread), out.fill_pc & PcMask);
    std::vector<std::pair<Recovery::Block, uint64_t>> waiting;
    for (const auto &entry : r.awaiting_install) {
      if (out.fill_valid && entry.first == noticed) continue;
      waiting.emplace_back(entry.first, cycle_ - entry.second);
    }
    r.invalidate_read += read;
    r.invalidate_fill += out.fill_valid;
    r.invalidate_pending += !waiting.empty();
    r.invalidate_read_pending += read && !waiting.empty();
    if (read && !waiting.empty()) r.read_meetings.push_back(std::move(waiting));
    r.awaiting_install.clear();
  }

  // contexts of install notices and hits
  Check &contexts = check("address-space contexts");
  if (r.invalidates) check("installs after invalidates");
  if (out.fill_valid && out.fill_thread < NumThreads) {
    unsigned thread = out.fill_thread;
    auto key = std::make_tuple(thread, out.fill_pc & PcMask, out.fill_ctx.bits());
    unsigned now = recovery_context(thread).bits();
    bool before_switch = cycle_ == r.invalidate_cycle && options_.asid_switch &&
                         out.fill_ctx.bits() == (Ctx{true, 1 + (r.sfences[thread] + 1) % 2}).bits();
    if (out.fill_ctx.bits() != now && !before_switch) {
      contexts.failed = true;
      fail(thread, "install notice at %010" PRIx64 " with context %05x, the thread runs in %05x", out.fill_pc,
           out.fill_ctx.bits(), now);
    }
    (cycle_ == r.invalidate_cycle ? r.notices_before : r.notices).insert(key);

    // every trace installed after an invalidate was retired after it
    auto block = std::make_pair(thread, out.fill_pc & PcMask);
    auto retired = r.block_retired.find(block);
    if (r.invalidate_cycle != UINT64_MAX && cycle_ > r.invalidate_cycle &&
        (retired == r.block_retired.end() || retired->second <= r.invalidate_cycle)) {
      check("installs after invalidates").failed = true;
      fail(thread, "install notice at %010" PRIx64 " after the invalidate of cycle %" PRIu64
                   ", its block last retired before it",
           out.fill_pc, r.invalidate_cycle);
    }
    bool first = true;
    for (auto it = r.awaiting_install.begin(); it != r.awaiting_install.end();) {
      if (it->first != block) {
        ++it;
        continue;
      }

      // The earliest retirement gives the longest time, so the fastest install
      // is never taken too short
      if (first) {
        auto fastest = r.fastest_install.find(block);
        uint64_t time = cycle_ - it->second;
        if (fastest == r.fastest_install.end() || time < fastest->second) r.fastest_install[block] = time;
        first = false;
      }
      it = r.awaiting_install.erase(it);
    }
    r.noticed_ever.insert(key);
  }
  if (out.tresp_valid && r.request_taken_last && out.tresp_hit) {
    auto key = std::make_tuple(r.request_thread, r.request_pc, r.request_ctx);
    bool grace = cycle_ <= r.invalidate_cycle + 2 && r.notices_before.count(key);
    if (!r.notices.count(key) && !grace) {
      contexts.failed = true;
      fail(r.request_thread, "hit at %010" PRIx64 " in context %05x without an install notice in that context",
           r.request_pc, r.request_ctx);
    }
    auto across = std::make_tuple(r.request_thread, r.request_pc, r.request_ctx ^ 3u);
    if (options_.asid_switch && r.noticed_ever.count(across)) r.context_hits++;
  }
  r.request_taken_last = false;
  if (presented_request_ && out.treq_ready[presented_request_thread_]) {
    r.request_taken_last = true;
    r.request_thread = in.treq_thread;
    r.request_pc = in.treq_pc & PcMask;
    r.request_ctx = in.treq_ctx.bits();
    auto across = std::make_tuple(r.request_thread, r.request_pc, r.request_ctx ^ 3u);
    if (options_.asid_switch && r.noticed_ever.count(across)) r.context_requests++;
  }
}

// rst_n empties the trace cache and the fill unit
void Neighborhood::recovery_reset() {
  Recovery &r = *recovery_;
  r.awaiting_install.clear();
  r.notices.clear();
  r.notices_before.clear();
  r.request_taken_last = false;
  r.walk_branch.fill(nullptr);
  r.mid_walk_exec.fill(nullptr);
}

// ---------------------------------------------------------------------------
// Report
// ---------------------------------------------------------------------------

void Neighborhood::recovery_report() {
  Recovery &r = *recovery_;
  auto sum = [&](unsigned k) { return counters_[0][k] + counters_[1][k]; };

  std::printf("Recovery\n");
  if (options_.repair_probe) {
    std::printf("  repair latency per event, cycles from the resolution to the first correct-path bundle in R1\n");
    std::printf("  %8s %12s %12s %12s %12s\n", "cycles", "trace hit", "other", "walk", "both threads");
    std::set<uint64_t> rows;
    for (const auto *h : {&r.trace_hit, &r.other_repair, &r.walk, &r.both}) {
      for (const auto &bin : *h) rows.insert(bin.first);
    }
    auto count = [](const std::map<uint64_t, uint64_t> &h, uint64_t bin) {
      auto it = h.find(bin);
      return it == h.end() ? 0 : it->second;
    };
    for (uint64_t bin : rows) {
      std::printf("  %8" PRIu64 " %12" PRIu64 " %12" PRIu64 " %12" PRIu64 " %12" PRIu64 "\n", bin,
                  count(r.trace_hit, bin), count(r.other_repair, bin), count(r.walk, bin), count(r.both, bin));
    }
    std::printf("  %8s %12" PRIu64 " %12" PRIu64 " %12" PRIu64 " %12" PRIu64 "   unclassified %" PRIu64 "\n", "events",
                total(r.trace_hit), total(r.other_repair), total(r.walk), total(r.both), r.unclassified);
    std::printf("  trace hit: single trace-exit repairs with a held checkpoint whose correct-path request hit;\n"
                "  walk: walk cycles plus one\n");
  } else {
    std::printf("  repair latency histogram not sampled (--repair-probe)\n");
  }

  // other thread's rate
  uint64_t in_renamed = 0;
  uint64_t in_cycles = 0;
  uint64_t out_renamed = 0;
  uint64_t out_cycles = 0;
  bool snapshot = r.snapshot_pushed && r.snapshot[0].done && r.snapshot[3].done;
  for (unsigned k = 0; k < NumThreads; k++) {
    if (!r.window_cycles[k]) continue;
    uint64_t renamed = snapshot ? r.snapshot[2 * k].read : counters_[k][DSC_CNT_RENAMED];
    uint64_t cycles = snapshot ? r.snapshot[2 * k + 1].read : counters_[k][DSC_CNT_CYCLES];
    in_renamed += r.window_renamed[k];
    in_cycles += r.window_cycles[k];
    out_renamed += renamed - std::min(renamed, r.window_renamed[k]);
    out_cycles += cycles - std::min(cycles, r.window_cycles[k]);
  }
  double in_rate = in_cycles ? static_cast<double>(in_renamed) / static_cast<double>(in_cycles) : 0.0;
  double out_rate = out_cycles ? static_cast<double>(out_renamed) / static_cast<double>(out_cycles) : 0.0;
  double kept = out_rate > 0.0 ? in_rate / out_rate : 0.0;
  if (options_.repair_probe) {
    std::printf("  %-34s %10.3f   uops a cycle over %" PRIu64 " windows of %" PRIu64 " cycles\n",
                "other thread in repair windows", in_rate, r.windows, in_cycles);
    std::printf("  %-34s %10.3f   while both threads run\n", "other thread outside them", out_rate);
    std::printf("  %-34s %9.1f%%   target >= 90%%\n", "other thread's rate kept", 100.0 * kept);
  }

  // walks
  uint64_t walks = sum(DSC_CNT_WALKS);
  uint64_t sampled = total(r.walk);
  uint64_t write_cycles = r.walk_cycles_total - std::min(r.walk_cycles_total, 2 * sampled);
  double walk_rate = write_cycles ? static_cast<double>(r.walk_uops_total) / write_cycles : 0.0;
  std::printf("  %-34s %10" PRIu64 " counted, %" PRIu64 " sampled (%" PRIu64 " uops in %" PRIu64 " walk cycles)\n",
              "walks", walks, sampled, r.walk_uops_total, r.walk_cycles_total);
  std::printf("  %-34s %10.3f   uops a cycle over %" PRIu64 " map-write cycles, specification 6\n", "walk rate",
              walk_rate, write_cycles);
  uint64_t span_writes = r.walk_span_cycles - std::min(r.walk_span_cycles, 2 * r.walks_spanned);
  std::printf("  %-34s %10.3f   entries a cycle over %" PRIu64 " map-write cycles of %" PRIu64
              " walks with every ROB id seen (%" PRIu64 " uops, %" PRIu64 " entries with dead columns)\n",
              "walk rate by entries", span_writes ? static_cast<double>(r.walk_span_entries) / span_writes : 0.0,
              span_writes, r.walks_spanned, r.walk_span_uops, r.walk_span_entries);
  std::printf("  %-34s %10" PRIu64 "   of these took more than the specification's 2 + ceil(entries / 6) cycles"
              " (%" PRIu64 " cycles against %" PRIu64 ")\n",
              "walks over the schedule", r.walk_late, r.walk_span_cycles, r.walk_span_least);
  std::printf("  %-34s %10" PRIu64 " without a checkpoint, %" PRIu64 " of a younger branch in cycle 1 of a recovery,"
              " %" PRIu64 " of an older branch in cycle 1 of a walk\n",
              "mispredicts presented", r.foreseen_walks, r.younger_in_cycle1, r.older_in_walk_cycle1);
  if (options_.branchy) {
    std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " ended by a mispredict without a checkpoint, %" PRIu64
                " timed out)\n",
                "resolution holds", r.holds, r.walk_triggers, r.holds_timed_out);
  }

  // invalidates with an F2 hit whose waiting block had claimed its way, by
  // cycles past the claim at the block's fastest install
  std::map<uint64_t, uint64_t> claims;
  uint64_t read_claimed = 0;
  for (const auto &waiting : r.read_meetings) {
    uint64_t earliest = UINT64_MAX;
    for (const auto &[block, age] : waiting) {
      auto fastest = r.fastest_install.find(block);
      if (fastest == r.fastest_install.end() || age + ClaimBeforeNotice < fastest->second) continue;
      uint64_t past = age + ClaimBeforeNotice - fastest->second;
      if (past <= ClaimHeld) earliest = std::min(earliest, past);
    }
    if (earliest == UINT64_MAX) continue;
    read_claimed++;
    claims[earliest]++;
  }

  // Full flushes. The corner counts are the fewest over the threads, or over
  // the threads and causes, where every one of them must reach the event.
  uint64_t full_flush_causes = UINT64_MAX;
  uint64_t full_flush_both = UINT64_MAX;
  uint64_t full_flush_alone = 0;
  for (unsigned k = 0; k < NumThreads; k++) {
    const auto &w = r.full_flush_waiting[k];
    uint64_t loaded = r.full_flush_loaded[k][0] + r.full_flush_loaded[k][1];
    full_flush_causes = std::min({full_flush_causes, r.full_flush_loaded[k][0], r.full_flush_loaded[k][1]});
    full_flush_both = std::min(full_flush_both, r.full_flush_both[k]);
    full_flush_alone += r.full_flush_alone[k];
    std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " by a trap), %" PRIu64 " with at least %u uops waiting in every bank"
                " (%" PRIu64 " by a trap, %" PRIu64 " with the other thread's banks held too, %" PRIu64
                " with the other thread finished)\n",
                k ? "full flushes of thread 1" : "full flushes of thread 0", r.full_flushes[k][0] + r.full_flushes[k][1],
                r.full_flushes[k][1], loaded, FlushBankHeld, r.full_flush_loaded[k][1], r.full_flush_both[k],
                r.full_flush_alone[k]);
    if (loaded) {
      std::printf("  %-34s %10.1f uops in flight, waiting by bank %.1f %.1f %.1f %.1f and %.1f ALU\n",
                  "  mean at those flushes", static_cast<double>(r.full_flush_squashed[k]) / loaded,
                  static_cast<double>(w[0]) / loaded, static_cast<double>(w[1]) / loaded,
                  static_cast<double>(w[2]) / loaded, static_cast<double>(w[3]) / loaded,
                  static_cast<double>(w[AluBank]) / loaded);
    }
  }

  // corner cases
  struct Corner {
    const char *name;
    uint64_t count;
    const char *text;
  };
  const Corner corners[] = {
      {"first-exit", r.first_exit_in_rename, "exits at a trace's first branch, later trace uops not dispatched"},
      {"simultaneous", r.simultaneous, "mispredicts of both threads in one cycle"},
      {"simultaneous-walk", r.simultaneous_mid_walk, "of these with one thread mid-walk"},
      {"older-mid-walk", r.mid_walk_flushed, "older mispredicts in the middle of a walk, shown by their partial flush"},
      {"trap-mid-trace", r.trap_mid_trace, "traps in mid-trace after a later trace uop completed"},
      {"fencei-read-fill", read_claimed, "invalidates meeting an F2 hit and a claimed fill"},
      {"asid-same-pc", r.context_hits, "hits at a PC installed under the other context"},
      {"full-flush-loaded", full_flush_causes, "full flushes by a trap and by a serializing commit of each thread"
                                               " with every bank held"},
      {"full-flush-both", full_flush_both, "full flushes of each thread with every bank of both threads held"},
      {"full-flush-alone", full_flush_alone, "full flushes with every bank held and the other thread finished"},
      {"wrong-path-tags", r.tags_held, "repairs whose wrong path holds the free integer tags, first uop a load"},
  };
  std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " with later trace uops not dispatched)\n",
              "exits at a trace's first branch", r.first_exit, r.first_exit_in_rename);
  std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " mid-walk, %" PRIu64 " starting a walk)\n",
              "simultaneous mispredicts", r.simultaneous, r.simultaneous_mid_walk, r.simultaneous_walk_start);
  if (options_.older_mid_walk) {
    std::printf("  %-34s %10" PRIu64 " presented, %" PRIu64 " shown by their partial flush (%" PRIu64
                " with a checkpoint reference, %" PRIu64 " without), in %" PRIu64 " walk middles (%" PRIu64
                " without an older mispredict due, %" PRIu64 " beside the other thread's walk, %" PRIu64
                " after a commit, %" PRIu64 " ended first by another flush or mispredict), %" PRIu64
                " beside a mispredict of the other thread\n",
                "older mispredicts mid-walk", r.mid_walk_presented, r.mid_walk_flushed, r.mid_walk_by_ckpt[1],
                r.mid_walk_by_ckpt[0], r.mid_walk_windows, r.mid_walk_without_older, r.mid_walk_beside_other,
                r.mid_walk_after_commit, r.mid_walk_ended, r.mid_walk_paired);
    if (r.mid_walk_presented) {
      std::printf("  %-34s %10" PRIu64 " to %" PRIu64 "\n", "  cycles after the walked branch", r.mid_walk_earliest,
                  r.mid_walk_latest);
    }
  }
  if (trace_ports_) {
    std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " with another first uop than a load, %" PRIu64
                " not followed to the end)\n",
                "single repairs hit in cycle 1", r.followed_total, r.followed_other_first, r.followed_lost);
    std::printf("  %-34s %10" PRIu64 "   by cycle of dispatch:", "  first uop a load", total(r.first_load_dispatch));
    for (const auto &[cycle, count] : r.first_load_dispatch) std::printf(" %" PRIu64 ":%" PRIu64, cycle, count);
    std::printf("\n");
    std::printf("  %-34s %10" PRIu64 "   %" PRIu64 " dispatched after cycle %" PRIu64 ", by cycle:",
                "  of these, tags held by wrong path", r.tags_held, r.tags_held_late, FirstDispatchCycle);
    for (const auto &[cycle, count] : r.tags_held_dispatch) std::printf(" %" PRIu64 ":%" PRIu64, cycle, count);
    std::printf("\n");
    std::printf("  %-34s %10s   wrong-path writers shown dispatched:", "  first uop a load, by writers", "");
    for (const auto &[writers, count] : r.wrong_writers_seen) std::printf(" %u:%" PRIu64, writers, count);
    std::printf("; older writers:");
    for (const auto &[writers, count] : r.older_writers_seen) std::printf(" %u:%" PRIu64, writers, count);
    std::printf("\n");
  }
  std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " in mid-trace after a later uop completed)\n", "traps at trace uops",
              r.trace_traps, r.trap_mid_trace);
  std::printf("  %-34s %10" PRIu64 " (%" PRIu64 " with an F2 hit, %" PRIu64 " with a fill waiting, %" PRIu64
              " with both, %" PRIu64 " with a notice)\n",
              "trace-cache invalidates", r.invalidates, r.invalidate_read, r.invalidate_pending,
              r.invalidate_read_pending, r.invalidate_fill);
  std::printf("  %-34s %10" PRIu64 " (cycles past the claim:", "of these with a claimed fill", read_claimed);
  for (const auto &[past, count] : claims) std::printf(" %" PRIu64 ":%" PRIu64, past, count);
  std::printf(")\n");
  if (options_.asid_switch) {
    std::printf("  %-34s %10" PRIu64 " requests, %" PRIu64 " hits at a PC installed under the other context\n",
                "address-space switches", r.context_requests, r.context_hits);
  }

  // checks
  if (options_.min_repair_samples) {
    Check &c = check("repair samples");
    if (total(r.trace_hit) < options_.min_repair_samples) {
      c.failed = true;
      fail(NoCheck, "%" PRIu64 " trace-exit repairs sampled, at least %u needed", total(r.trace_hit),
           options_.min_repair_samples);
    }
  }
  if (options_.expect_other_rate > 0.0) {
    Check &c = check("target other thread's rate in repairs");
    if (r.windows == 0 || kept < options_.expect_other_rate) {
      c.failed = true;
      fail(NoCheck, "other thread kept %.1f%% of its rename rate over %" PRIu64 " repair windows, target %.0f%%",
           100.0 * kept, r.windows, 100.0 * options_.expect_other_rate);
    }
  }
  if (options_.expect_walks) {
    Check &c = check("walks under --branchy");
    if (walks == 0) {
      c.failed = true;
      fail(NoCheck, "no walk counted, so the checkpoints never ran out");
    }
  }
  if (options_.branchy && options_.repair_probe) {
    Check &c = check("walk rate");
    if (sampled == 0) {
      c.failed = true;
      fail(NoCheck, "no walk sampled, so the walk rate is not measured");
    }
    if (r.walk_short) c.failed = true;
  }
  if (r.tags_held) {
    Check &c = check("repair dispatch with the wrong path holding the tags");
    if (r.tags_held_late) {
      c.failed = true;
      fail(NoCheck, "%" PRIu64 " of %" PRIu64 " repairs whose wrong path holds the free integer tags dispatched their"
                    " first correct-path load after cycle %" PRIu64 ", the first at %s",
           r.tags_held_late, r.tags_held, FirstDispatchCycle, r.tags_held_first_late.c_str());
    }
  }
  for (const std::string &name : options_.expect_corners) {
    Check &c = check("corner " + name);
    const Corner *found = nullptr;
    for (const Corner &corner : corners) {
      if (name == corner.name) found = &corner;
    }
    if (!found) {
      c.failed = true;
      fail(NoCheck, "unknown corner case %s", name.c_str());
    } else if (found->count == 0) {
      c.failed = true;
      fail(NoCheck, "corner case %s never reached (%s)", name.c_str(), found->text);
    }
  }
}

}  // namespace dsc
