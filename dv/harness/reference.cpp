// =============================================================================
// reference.cpp : transaction-level reference model and commit checks
// =============================================================================

#include <cinttypes>
#include <cstdio>

#include "neighborhood.h"

namespace dsc {

namespace {

constexpr uint64_t PcMask = (1ull << PcWidth) - 1;

bool renamed(const AregRef &r) { return r.valid && (r.fp || r.num != 0); }
unsigned map_index(const AregRef &r) { return r.fp ? 31u + r.num : r.num - 1u; }
bool serializing(Fu fu) { return fu == Fu::Csr || fu == Fu::Sys || fu == Fu::Amo; }

const char *reg_name(const AregRef &r, char *buffer) {
  std::snprintf(buffer, 8, "%c%u", r.fp ? 'f' : 'x', r.num);
  return buffer;
}

}  // namespace

// ---------------------------------------------------------------------------
// Identity of an engine report
// ---------------------------------------------------------------------------

// Ages are taken as dense in dispatch order within one front-end generation,
// with an anchor learned from the first uop of the generation seen at a port.
DynPtr Neighborhood::match_age(ThreadState &t, unsigned age, const Uop *uop, unsigned fetch_id, int memory_kind) {
  std::vector<DynPtr> exact;
  std::vector<DynPtr> implied;
  for (const DynPtr &u : t.flight) {
    if (u->squashed) continue;
    if (uop && ((u->path.uop.pc & PcMask) != (uop->pc & PcMask) || u->fetch_id != fetch_id)) continue;
    if (memory_kind == 0 && u->path.uop.fu != Fu::Load) continue;
    if (memory_kind == 1 && u->path.uop.fu != Fu::Store && u->path.uop.fu != Fu::Amo) continue;
    if (u->age_known) {
      if (u->age == age) exact.push_back(u);
      continue;
    }
    unsigned anchor = (age - u->segment_index) & AgeMask;
    auto it = t.segment_anchors.find(u->generation);
    if (it != t.segment_anchors.end() && !it->second.empty() && !it->second.count(anchor)) continue;
    implied.push_back(u);
  }
  if (!exact.empty()) return exact.front();
  if (implied.empty()) return nullptr;

  DynPtr chosen;
  for (const DynPtr &u : implied) {
    if (!u->executing && !u->completed) {
      chosen = u;
      break;
    }
  }
  if (!chosen) chosen = implied.front();
  bool unique = true;
  for (const DynPtr &u : implied) {
    if (u != chosen && u->generation == chosen->generation) unique = false;
  }
  if (unique) t.segment_anchors[chosen->generation] = {(age - chosen->segment_index) & AgeMask};
  chosen->age_known = true;
  chosen->age = age;
  return chosen;
}

// ---------------------------------------------------------------------------
// Renaming checks at issue
// ---------------------------------------------------------------------------

void Neighborhood::check_sources(ThreadState &t, const DynPtr &u, const Issue &s) {
  auto self = std::find(t.flight.begin(), t.flight.end(), u);
  if (self == t.flight.end()) return;
  char name[8];
  for (int i = 0; i < NumSrcs; i++) {
    const AregRef &src = u->path.uop.src[i];
    if (!renamed(src)) continue;

    // newest older producer in program order, else the committed map
    DynPtr producer;
    for (auto it = std::make_reverse_iterator(self); it != t.flight.rend(); ++it) {
      const DynPtr &p = *it;
      if (!p->squashed && renamed(p->path.uop.dst) && p->path.uop.dst == src) {
        producer = p;
        break;
      }
    }
    Ptag expected;
    if (producer) {
      if (!producer->dst_known) {
        fail(t.thread, "%s source %s (tag %c%u) selected before its producer %s issued%s", uop_text(u).c_str(),
             reg_name(src, name), s.src_tag[i].tag.fp ? 'f' : 'i', s.src_tag[i].tag.idx, uop_text(producer).c_str(),
             late_wake_note(s.src_tag[i]).c_str());
        continue;
      }
      expected = producer->dst_tag.tag;
      if (!producer->value_written) {
        fail(t.thread, "%s source %s selected before the broadcast of its producer %s%s", uop_text(u).c_str(),
             reg_name(src, name), uop_text(producer).c_str(), late_wake_note(s.src_tag[i]).c_str());
      }
    } else {
      expected = t.arch_map[map_index(src)];
      if (late_wake_pending(t.thread, expected)) {
        fail(t.thread, "%s source %s selected before the late wakeup of its committed producer (tag %c%u)",
             uop_text(u).c_str(), reg_name(src, name), expected.fp ? 'f' : 'i', expected.idx);
      }
    }
    const PtagRef &got = s.src_tag[i];
    if (!got.valid || got.tag != expected) {
      fail(t.thread, "%s source %s names tag %c%u, newest producer %s holds %c%u", uop_text(u).c_str(),
           reg_name(src, name), got.tag.fp ? 'f' : 'i', got.tag.idx,
           producer ? uop_text(producer).c_str() : "(committed map)", expected.fp ? 'f' : 'i', expected.idx);
    }
  }
}

void Neighborhood::check_destination(ThreadState &t, const DynPtr &u, const Issue &s) {
  const AregRef &dst = u->path.uop.dst;
  if (!renamed(dst)) {
    if (s.dst_tag.valid) fail(t.thread, "%s has no renamed destination but names a tag", uop_text(u).c_str());
    return;
  }
  const PtagRef &d = s.dst_tag;
  unsigned share = d.tag.fp ? FpTagsPerThread : IntTagsPerThread;
  if (!d.valid || d.tag.fp != dst.fp || d.tag.idx / share != t.thread ||
      d.tag.idx >= static_cast<unsigned>(d.tag.fp ? NumFpTags : NumIntTags)) {
    fail(t.thread, "%s destination tag %c%u (valid %d) is outside the thread's share of its class",
         uop_text(u).c_str(), d.tag.fp ? 'f' : 'i', d.tag.idx, d.valid);
    return;
  }
  if (u->dst_known) {
    if (u->dst_tag.tag != d.tag) {
      fail(t.thread, "%s reissued with destination %u, first issue had %u", uop_text(u).c_str(), d.tag.idx,
           u->dst_tag.tag.idx);
    }
    return;
  }
  unsigned index = d.tag.index();
  if (mapped_count_[index] > 0) {
    fail(t.thread, "%s allocated tag %c%u, which is architecturally mapped (free/mapped overlap)",
         uop_text(u).c_str(), d.tag.fp ? 'f' : 'i', d.tag.idx);
  }
  if (tag_owner_[index] != 0 && tag_owner_[index] != u->serial) {
    DynPtr holder;
    for (const ThreadState &other : threads_) {
      for (const DynPtr &x : other.flight) {
        if (x->serial == tag_owner_[index]) holder = x;
      }
    }
    fail(t.thread, "%s allocated tag %c%u, which an older in-flight uop still holds (%s)", uop_text(u).c_str(),
         d.tag.fp ? 'f' : 'i', d.tag.idx, holder ? uop_text(holder).c_str() : "no longer in flight");
  }
  tag_owner_[index] = u->serial;
  u->dst_known = true;
  u->dst_tag = d;
}

// ---------------------------------------------------------------------------
// LSQ allocation
// ---------------------------------------------------------------------------

// Lane i carries bundle lane i's memory uop, and a bundle holds consecutive
// ages of one thread, so two lanes of a cycle differ in age by at most their
// distance in lanes.
void Neighborhood::observe_lsq(const PinsOut &out) {
  int last_lane = -1;
  unsigned last_age = 0;
  unsigned bundle_thread = 0;
  for (int i = 0; i < BundleWidth; i++) {
    if (!out.lsq_alloc_valid[i]) continue;
    const LsqAlloc &a = out.lsq_alloc[i];
    if (a.thread >= NumThreads || !threads_[a.thread].active) {
      fail(-1, "LSQ allocation for inactive thread %u", a.thread);
      continue;
    }
    ThreadState &t = threads_[a.thread];
    if (last_lane >= 0) {
      unsigned step = (a.age - last_age) & AgeMask;
      if (a.thread != bundle_thread) {
        fail(-1, "LSQ allocation lanes %d and %d of one cycle name threads %u and %u", last_lane, i, bundle_thread,
             a.thread);
      } else if (step == 0 || step > static_cast<unsigned>(i - last_lane)) {
        fail(t.thread, "LSQ allocation lane %d age %u after lane %d age %u does not follow the bundle lanes", i,
             a.age, last_lane, last_age);
      }
    }
    last_lane = i;
    last_age = a.age;
    bundle_thread = a.thread;
    DynPtr u = match_age(t, a.age, nullptr, 0, a.store ? 1 : 0);
    if (!u) {
      fail(t.thread, "LSQ allocation age %u store %d matches no delivered memory uop", a.age, a.store);
    } else {
      if (u->lsq_allocated) fail(t.thread, "%s allocated in the LSQ twice", uop_text(u).c_str());
      if (u->rob_known && u->rob_id != a.rob_id) {
        fail(t.thread, "%s LSQ allocation ROB id %u, issue had %u", uop_text(u).c_str(), a.rob_id, u->rob_id);
      }
      u->lsq_allocated = true;
      u->rob_known = true;
      u->rob_id = a.rob_id;
      note_dispatched(t, u);
      u->dispatch_known = true;
      u->dispatch_cycle = cycle_;
    }
    if (!lsq_.allocate(a, u)) {
      fail(t.thread, "%s allocation beyond the %d credits", a.store ? "store" : "load",
           a.store ? StoreCredits : LoadCredits);
    }
  }
}

// ---------------------------------------------------------------------------
// Commit
// ---------------------------------------------------------------------------

void Neighborhood::observe_commit(const PinsOut &out) {
  bool gap = false;
  for (int i = 0; i < CommitWidth; i++) {
    if (!out.commit_valid[i]) {
      gap = true;
      continue;
    }
    if (gap) fail(-1, "commit lanes not contiguous from lane 0");
    if (out.commit_thread >= NumThreads || !threads_[out.commit_thread].active) {
      fail(-1, "commit for inactive thread %u", out.commit_thread);
      return;
    }
    commit_one(threads_[out.commit_thread], out.commit[i]);
    if (stop_) return;
  }
}

void Neighborhood::commit_one(ThreadState &t, const CommitLane &lane) {
  if (t.flight.empty()) {
    fail(t.thread, "commit of pc %010" PRIx64 " with no uop in flight", lane.pc);
    return;
  }
  DynPtr u = t.flight.front();
  char name[8];
  if ((u->path.uop.pc & PcMask) != (lane.pc & PcMask)) {
    fail(t.thread, "commit of pc %010" PRIx64 ", oldest in flight is %s (out of program order)", lane.pc,
         uop_text(u).c_str());
  }
  if (!u->path.correct || u->stale) fail(t.thread, "wrong-path %s committed", uop_text(u).c_str());
  if (!u->completed) fail(t.thread, "%s committed before its completion", uop_text(u).c_str());
  if (u->needs_resolution && !u->resolved) {
    fail(t.thread, "%s committed before its resolution", uop_text(u).c_str());
  }
  if (u->rob_known && u->rob_id != lane.rob_id) {
    fail(t.thread, "%s commits as ROB id %u, issued as %u", uop_text(u).c_str(), lane.rob_id, u->rob_id);
  }
  if (!u->path.correct) {
    stop_ = true;
    stop_reason_ = "wrong-path commit";
    return;
  }
  if (u->path.oracle != t.oracle_base) {
    fail(t.thread, "commit skips oracle instructions (%" PRIu64 " after %" PRIu64 ")", u->path.oracle, t.oracle_base);
  }
  const IssStep step = oracle_step(t, u->path.oracle);
  if (step.trapped) fail(t.thread, "%s raises an exception but committed", uop_text(u).c_str());

  // destination and value
  const AregRef &dst = u->path.uop.dst;
  bool writes = renamed(dst);
  uint64_t value = 0;
  if (writes) {
    if (!(lane.dst == dst)) {
      fail(t.thread, "%s commits destination %s", uop_text(u).c_str(), reg_name(lane.dst, name));
    }
    if (u->dst_known && lane.tag != u->dst_tag.tag) {
      fail(t.thread, "%s commits tag %u, issued with %u", uop_text(u).c_str(), lane.tag.idx, u->dst_tag.tag.idx);
    }
    value = prf_[lane.tag.index()];
  } else if (lane.dst.valid) {
    fail(t.thread, "%s has no renamed destination but commits one", uop_text(u).c_str());
  }
  bool is_store = u->path.uop.fu == Fu::Store || u->path.uop.fu == Fu::Amo;
  if (lane.store != is_store || (u->path.uop.fu == Fu::Load && !lane.load) ||
      (u->path.uop.fu != Fu::Load && u->path.uop.fu != Fu::Amo && lane.load)) {
    fail(t.thread, "%s commits with store %d load %d", uop_text(u).c_str(), lane.store, lane.load);
  }

  // register write against the reference simulator, or the oracle without it
  if (options_.spike) {
    const auto &records = t.program->spike().records();
    if (t.spike_cursor >= records.size()) {
      fail(t.thread, "commit of %s past the end of the simulator log", uop_text(u).c_str());
      stop_ = true;
      stop_reason_ = "simulator divergence";
      return;
    }
    const CommitRecord &rec = records[t.spike_cursor++];
    bool same = rec.pc == step.pc && rec.writes == writes;
    if (same && writes) same = rec.fp == dst.fp && rec.reg == dst.num && rec.value == value;
    if (!same) {
      fail(t.thread,
           "first divergence from the simulator at commit %" PRIu64 ": simulator pc %010" PRIx64 " %c%u=%016" PRIx64
           ", engine pc %010" PRIx64 " %s=%016" PRIx64 " (tag %c%u) %s",
           t.commits, rec.pc, rec.writes ? (rec.fp ? 'f' : 'x') : '-', rec.reg, rec.value, step.pc,
           writes ? reg_name(dst, name) : "-", value, lane.tag.fp ? 'f' : 'i', lane.tag.idx, uop_text(u).c_str());
      stop_ = true;
      stop_reason_ = "simulator divergence";
    }
  } else if (writes && step.writes && value != step.value) {
    fail(t.thread, "first divergence from the reference model at commit %" PRIu64 ": %s=%016" PRIx64
                   ", expected %016" PRIx64 " %s",
         t.commits, reg_name(dst, name), value, step.value, uop_text(u).c_str());
    stop_ = true;
    stop_reason_ = "reference divergence";
  }

  // committed map: the previous tag is released, the new one mapped
  if (writes) {
    unsigned index = map_index(dst);
    Ptag previous = t.arch_map[index];
    mapped_count_[previous.index()]--;
    if (mapped_count_[lane.tag.index()] != 0) {
      fail(t.thread, "%s maps tag %u, which another register already maps", uop_text(u).c_str(), lane.tag.idx);
    }
    mapped_count_[lane.tag.index()]++;
    t.arch_map[index] = lane.tag;
    if (tag_owner_[lane.tag.index()] == u->serial) tag_owner_[lane.tag.index()] = 0;
    (dst.fp ? t.arch_f[dst.num] : t.arch_x[dst.num]) = value;
  }

  // memory image for later wrong-path fetch
  if (step.store && step.exec.size) t.program->memory().write(step.address, step.exec.size, step.store_value);

  std::uniform_int_distribution<unsigned> delay(1, options_.stall > 0.0 ? 8 : 1);
  lsq_.release(t.thread, u, cycle_ + delay(random_));

  if (serializing(u->path.uop.fu)) {
    t.expect_full_flush = true;
    bool returns = u->path.uop.fu == Fu::Sys && (u->path.uop.op == SysMret || u->path.uop.op == SysSret);
    t.check_flush_pc = !returns;
    t.expect_flush_pc = step.pc + step.decoded.length;
    if (u->path.uop.fu == Fu::Sys && (u->path.uop.op == SysFenceI || u->path.uop.op == SysSfenceVma)) {
      invalidated_ = installed_;
      installed_.clear();
      invalidate_cycle_ = cycle_;
    }
  } else if (u->mispredicted && !u->repaired) {
    t.expect_full_flush = true;
    t.check_flush_pc = true;
    t.expect_flush_pc = u->resolved_target;
  }

  recovery_commit(t, u);
  u->committed = true;
  u->commit_cycle = cycle_;
  t.commits++;
  t.last_commit_cycle = cycle_;
  t.oracle.pop_front();
  t.oracle_frm.pop_front();
  t.oracle_base++;
  t.flight.pop_front();
  if (u->path.oracle == t.halt_index) {
    t.done = true;
    t.exit_value = t.iss->exit_value();
    t.cursor_stopped = true;
    note("thread %u %s finished at cycle %" PRIu64 " after %" PRIu64 " commits\n", t.thread, t.name.c_str(), cycle_,
         t.commits);
  }
}

// ---------------------------------------------------------------------------
// Traps and flushes
// ---------------------------------------------------------------------------

void Neighborhood::squash_uop(ThreadState &t, const DynPtr &u) {
  u->squashed = true;
  note_squashed(u);
  drop_exec_of(u);
  if (u->dst_known && tag_owner_[u->dst_tag.tag.index()] == u->serial) tag_owner_[u->dst_tag.tag.index()] = 0;
  std::uniform_int_distribution<unsigned> delay(1, options_.stall > 0.0 ? 8 : 1);
  lsq_.release(t.thread, u, cycle_ + delay(random_));
}

void Neighborhood::squash_all(ThreadState &t) {
  for (const DynPtr &u : t.flight) squash_uop(t, u);
  t.flight.clear();
}

void Neighborhood::squash_after(ThreadState &t, const DynPtr &branch) {
  auto it = std::find(t.flight.begin(), t.flight.end(), branch);
  if (it == t.flight.end()) return;
  ++it;
  while (it != t.flight.end()) {
    if ((*it)->generation < branch->redirect_generation) {
      squash_uop(t, *it);
      it = t.flight.erase(it);
    } else {
      ++it;
    }
  }
}

void Neighborhood::observe_trap_and_flush(const PinsIn &in, const PinsOut &out) {
  (void)in;
  if (out.trap_valid) {
    const TrapReport &tr = out.trap;
    if (tr.thread >= NumThreads || !threads_[tr.thread].active) {
      fail(-1, "trap for inactive thread %u", tr.thread);
    } else {
      ThreadState &t = threads_[tr.thread];
      DynPtr u = t.flight.empty() ? nullptr : t.flight.front();
      if (!u) {
        fail(t.thread, "trap at pc %010" PRIx64 " with no uop in flight", tr.pc);
      } else {
        const IssStep &step = oracle_step(t, u->path.oracle);
        if (!u->path.correct || u->stale || !step.trapped) {
          fail(t.thread, "trap at %s, which raises no exception on the correct path (imprecise)",
               uop_text(u).c_str());
        } else if ((tr.pc & PcMask) != (step.pc & PcMask) || tr.cause != step.cause || tr.tval != step.tval) {
          fail(t.thread, "trap pc %010" PRIx64 " cause %u tval %" PRIx64 ", expected pc %010" PRIx64
                         " cause %u tval %" PRIx64,
               tr.pc, tr.cause, tr.tval, step.pc, step.cause, step.tval);
        } else if (!u->completed || !u->exception) {
          fail(t.thread, "trap at %s before its excepting completion", uop_text(u).c_str());
        }
        if (!out.flush_valid[t.thread] || !out.flush_all[t.thread]) {
          fail(t.thread, "trap without a full flush of its thread");
        }
        if (u->path.correct && step.trapped) {
          t.oracle.pop_front();
          t.oracle_frm.pop_front();
          t.oracle_base++;
        }
        t.traps++;
        t.last_commit_cycle = cycle_;
        t.expect_full_flush = true;
        t.check_flush_pc = false;
        if (out.flush_pc[t.thread] != 0) fail(t.thread, "trap flush gives refetch pc %010" PRIx64, out.flush_pc[t.thread]);
      }
    }
  }

  for (unsigned k = 0; k < NumThreads; k++) {
    ThreadState &t = threads_[k];
    if (!t.active) {
      t.expect_full_flush = false;
      continue;
    }
    if (options_.log_front_end && out.flush_valid[k]) {
      std::printf("%8" PRIu64 " t%u flush %s age %u pc %010" PRIx64 "\n", cycle_, k, out.flush_all[k] ? "all" : "partial",
                  out.flush_age[k], out.flush_pc[k]);
    }
    if (out.flush_valid[k] && out.flush_all[k]) {
      if (!t.expect_full_flush) {
        fail(k, "full flush without a trap, serializing commit or mispredicted branch at commit");
      } else if (t.check_flush_pc && (out.flush_pc[k] & PcMask) != (t.expect_flush_pc & PcMask)) {
        fail(k, "full flush refetch pc %010" PRIx64 ", expected %010" PRIx64, out.flush_pc[k], t.expect_flush_pc);
      }
      if (out.flush_age[k] != 0) fail(k, "full flush with age %u", out.flush_age[k]);
      t.flushes++;
      squash_all(t);
      restart_thread(t);
    } else if (out.flush_valid[k]) {
      DynPtr b;
      if (t.last_mispredict_cycle + 1 == cycle_) {
        b = t.last_mispredict;
      } else if (t.prior_mispredict_cycle + 1 == cycle_) {
        b = t.prior_mispredict;
      }
      unsigned expected_age = b ? ((b->age + 1) & AgeMask) : 0;
      if (!b || b->squashed) {
        fail(k, "partial flush at age %u not one cycle after a mispredict resolution", out.flush_age[k]);
      } else if (out.flush_age[k] != expected_age || (out.flush_pc[k] & PcMask) != (b->resolved_target & PcMask)) {
        fail(k, "partial flush age %u pc %010" PRIx64 ", expected age %u pc %010" PRIx64, out.flush_age[k],
             out.flush_pc[k], expected_age, b->resolved_target);
      } else {
        t.flushes++;
        b->repaired = true;
        squash_after(t, b);

        // The flush reloads the age counter, which anchors the redirected path even
        // when a looping line repeats every PC
        t.segment_anchors[b->redirect_generation] = {expected_age};
      }
      if (t.expect_full_flush) fail(k, "expected a full flush, saw a partial one");
    } else if (t.expect_full_flush) {
      fail(k, "expected full flush did not come");
      squash_all(t);
      restart_thread(t);
    }
    t.expect_full_flush = false;
  }
}

}  // namespace dsc
