// =============================================================================
// front_end.cpp : correct path, wrong paths, blocks, trace and decode ports
// =============================================================================

#include <cinttypes>
#include <cstdio>
#include <stdexcept>

#include "neighborhood.h"

namespace dsc {

namespace {

constexpr uint64_t PcMask = (1ull << PcWidth) - 1;
constexpr uint64_t FetchAhead = 1024;

uint64_t sext_pc(uint64_t pc) {
  pc &= PcMask;
  return (pc ^ (1ull << (PcWidth - 1))) - (1ull << (PcWidth - 1));
}

bool serializing(const Uop &u) { return u.fu == Fu::Csr || u.fu == Fu::Sys || u.fu == Fu::Amo; }
bool control(const Uop &u) { return u.fu == Fu::Br || u.fu == Fu::Jal || u.fu == Fu::Jalr; }

std::string base_name(const std::string &path) {
  size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? path : path.substr(slash + 1);
}

}  // namespace

// ---------------------------------------------------------------------------
// Programs and the oracle
// ---------------------------------------------------------------------------

void Neighborhood::load_programs() {
  SpikeOptions spike;
  spike.binary = options_.spike_binary;
  for (unsigned k = 0; k < NumThreads; k++) {
    ThreadState &t = threads_[k];
    t.thread = k;
    if (options_.elf[k].empty()) continue;
    t.program = std::make_unique<ThreadProgram>(options_.elf[k], options_.spike ? &spike : nullptr);
    t.name = base_name(options_.elf[k]);
    t.iss = &t.program->reference();
    t.active = true;
    check("thread " + std::to_string(k) + " " + t.name);
  }
  check("port rules");
  check("APB registers");
}

const IssStep &Neighborhood::oracle_step(ThreadState &t, uint64_t index) {
  if (index < t.oracle_base) throw std::logic_error("oracle step already retired");
  while (t.oracle_base + t.oracle.size() <= index) {
    if (t.oracle_halted) throw std::logic_error("oracle step past the program's end");
    t.oracle_frm.push_back(t.iss->frm());
    t.oracle.push_back(t.iss->step());
    if (t.iss->halted()) {
      t.oracle_halted = true;
      t.halt_index = t.oracle_base + t.oracle.size() - 1;
    }
  }
  return t.oracle[index - t.oracle_base];
}

unsigned Neighborhood::oracle_frm(ThreadState &t, uint64_t index) {
  oracle_step(t, index);
  return t.oracle_frm[index - t.oracle_base];
}

// ---------------------------------------------------------------------------
// Path: the correct path with injected wrong turns
// ---------------------------------------------------------------------------

bool Neighborhood::next_path_instr(ThreadState &t, PathInstr &x) {
  if (t.cursor_stopped) return false;
  x = PathInstr{};
  std::bernoulli_distribution wrong_turn(options_.mispredict);

  if (t.cursor_correct) {
    uint64_t i = t.cursor_oracle;
    if (i > t.halt_index || i - t.oracle_base > FetchAhead) return false;
    const IssStep &s = oracle_step(t, i);
    if (s.trapped && s.cause == CauseFetchFault) {
      t.cursor_stopped = true;
      return false;
    }
    x.uop = s.decoded.uop;
    x.raw = s.decoded.raw;
    x.length = s.decoded.length;
    x.correct = true;
    x.oracle = i;
    uint64_t fall = s.pc + s.decoded.length;
    t.cursor_oracle = i + 1;
    x.pred_next = s.next_pc;

    if (s.trapped) {
      // The front end does not foresee the trap and runs on sequentially
      x.pred_next = fall;
      t.cursor_correct = false;
      t.cursor_pc = fall;
    } else if (x.uop.fu == Fu::Br) {
      bool taken = s.exec.taken;
      bool flip = options_.mispredict > 0.0 && wrong_turn(random_);
      x.uop.pred_taken = taken != flip;
      if (flip) {
        t.mispredicts_injected++;
        x.pred_next = x.uop.pred_taken ? s.exec.target : fall;
        t.cursor_correct = false;
        t.cursor_pc = x.pred_next;
      }
    } else if (x.uop.fu == Fu::Jalr) {
      if (options_.mispredict > 0.0 && wrong_turn(random_)) {
        t.mispredicts_injected++;
        x.pred_next = fall != s.next_pc ? fall : fall + 4;
        t.cursor_correct = false;
        t.cursor_pc = x.pred_next;
      }
    }
    if (i == t.halt_index) t.cursor_stopped = true;

    // Fetch waits at fence.i and sfence.vma until their flush. The oracle has
    // already run the stores before them, so code fetched past them would be
    // checked against the new bytes, while the trace cache may rightly still
    // hold the old ones until the invalidate.
    if (x.uop.fu == Fu::Sys && (x.uop.op == SysFenceI || x.uop.op == SysSfenceVma)) t.cursor_stopped = true;
    return true;
  }

  // wrong path: bytes of the harness memory, static prediction
  uint64_t pc = sext_pc(t.cursor_pc);
  SparseMemory &memory = t.program->memory();
  uint32_t bits = static_cast<uint32_t>(memory.peek(pc, 2));
  if (!is_compressed(bits)) bits |= static_cast<uint32_t>(memory.peek(pc + 2, 2)) << 16;
  Decoded d = decode(pc, bits);
  x.uop = d.uop;
  x.raw = d.raw;
  x.length = d.length;
  x.correct = false;
  uint64_t fall = pc + d.length;
  x.pred_next = fall;
  if (x.uop.fu == Fu::Br) {
    bool backward = x.uop.imm.branch_offset() < 0;
    x.uop.pred_taken = backward;
    if (backward) x.pred_next = pc + static_cast<uint64_t>(x.uop.imm.branch_offset());
  } else if (x.uop.fu == Fu::Jal) {
    x.pred_next = pc + static_cast<uint64_t>(x.uop.imm.branch_offset());
  }
  x.pred_next = sext_pc(x.pred_next);
  t.cursor_pc = x.pred_next;
  return true;
}

// Trace boundary rule, applied along the predicted path
bool Neighborhood::form_block(ThreadState &t) {
  Block b;
  unsigned segments = 1;
  while (true) {
    if (!t.has_lookahead) {
      if (!next_path_instr(t, t.lookahead)) break;
      t.has_lookahead = true;
    }
    const PathInstr &x = t.lookahead;
    if (serializing(x.uop) && !b.instrs.empty()) break;
    b.instrs.push_back(x);
    t.has_lookahead = false;
    const Uop &u = b.instrs.back().uop;
    if (serializing(u)) break;
    if (x.correct && x.oracle == t.halt_index) break;
    if (u.fu == Fu::Br) {
      if (u.pred_taken) b.dirs |= 1u << b.branches;
      b.branches++;
    }
    if (b.instrs.size() == static_cast<size_t>(TraceSlots)) break;
    if (u.fu == Fu::Br && b.branches == TraceMaxBranches) break;
    if (u.fu == Fu::Jalr) break;
    if ((u.fu == Fu::Br && u.pred_taken) || u.fu == Fu::Jal) {
      if (segments == 4) break;
      segments++;
    }
  }
  if (b.instrs.empty()) return false;
  b.start_pc = b.instrs.front().uop.pc;
  b.fetch_id = t.next_fetch_id++ & 0xff;
  b.generation = t.generation;
  if (!use_traces_) {
    b.state = BlockState::Decoding;
    b.decode_ready = cycle_;
  }
  t.blocks.push_back(std::move(b));
  return true;
}

void Neighborhood::deliver(ThreadState &t, const PathInstr &x, unsigned fetch_id, bool trace) {
  auto u = std::make_shared<DynUop>();
  u->serial = next_serial_++;
  u->thread = t.thread;
  u->position = t.next_position++;
  u->generation = t.generation;
  u->segment_index = t.segment_count[t.generation]++;
  u->path = x;
  u->fetch_id = fetch_id;
  u->trace = trace;
  u->needs_resolution = x.uop.fu == Fu::Br || x.uop.fu == Fu::Jalr;
  t.flight.push_back(u);
  t.uops_delivered++;
}

// ---------------------------------------------------------------------------
// Redirects
// ---------------------------------------------------------------------------

void Neighborhood::redirect(ThreadState &t, const DynPtr &branch) {
  t.generation++;
  branch->redirect_generation = t.generation;
  bool after = false;
  for (DynPtr &u : t.flight) {
    if (after) u->stale = true;
    if (u == branch) after = true;
  }
  for (Block &b : t.blocks) {
    if (b.state == BlockState::Requested) t.orphans.push_back(b);
  }
  t.blocks.clear();
  t.has_lookahead = false;
  if (branch->path.correct) {
    t.cursor_correct = true;
    t.cursor_oracle = branch->path.oracle + 1;
    t.cursor_stopped = branch->path.oracle >= t.halt_index;
  } else {
    t.cursor_correct = false;
    t.cursor_pc = branch->resolved_target;
    t.cursor_stopped = false;
  }
  t.redirected_now = true;
  t.repair_request = true;
  form_block(t);
}

void Neighborhood::restart_thread(ThreadState &t) {
  t.generation++;
  t.blocks.clear();
  t.orphans.clear();
  t.has_lookahead = false;
  t.repair_request = false;
  t.cursor_correct = true;
  t.cursor_oracle = t.oracle_base;
  t.cursor_stopped = t.done || t.oracle_base > t.halt_index;
  if (request_pending_ && request_thread_ == t.thread) request_pending_ = false;
}

// ---------------------------------------------------------------------------
// Requests and decode groups
// ---------------------------------------------------------------------------

void Neighborhood::drive_front_end(PinsIn &in) {
  presented_request_ = false;
  presented_group_ = false;
  std::bernoulli_distribution bubble(options_.stall);

  for (ThreadState &t : threads_) {
    if (t.active && !t.done && t.blocks.empty()) form_block(t);
  }

  // one lookup a cycle, the redirected thread first; of two redirected
  // threads thread 0, the one whose request ready is high. A thread redirected
  // earlier whose correct-path request is not yet taken comes next, because
  // the engine keeps its priority in the cycle after the resolution.
  if (use_traces_) {
    auto formed = [this](unsigned k) {
      const ThreadState &t = threads_[k];
      return t.active && !t.blocks.empty() && t.blocks.front().state == BlockState::Formed;
    };
    int chosen = -1;
    for (unsigned k = 0; k < NumThreads && chosen < 0; k++) {
      if (formed(k) && threads_[k].redirected_now) chosen = k;
    }
    for (unsigned k = 0; k < NumThreads && chosen < 0; k++) {
      if (formed(k) && threads_[k].repair_request) chosen = k;
    }
    for (unsigned n = 0; n < NumThreads && chosen < 0; n++) {
      unsigned k = (lookup_turn_ + n) % NumThreads;
      if (formed(k)) chosen = k;
    }
    bool hold = chosen >= 0 && !threads_[chosen].redirected_now && !expect_taken_after_reset_ &&
                options_.stall > 0.0 && bubble(random_) && !threads_[chosen].repair_request;
    if (chosen >= 0 && !hold) {
      const Block &b = threads_[chosen].blocks.front();
      in.treq_valid = true;
      in.treq_thread = chosen;
      in.treq_pc = b.start_pc & PcMask;
      in.treq_dirs = b.dirs;
      in.treq_fetch_id = b.fetch_id;
      in.treq_ctx = recovery_context(chosen);
      presented_request_ = true;
      presented_request_thread_ = chosen;
      lookup_turn_ = (chosen + 1) % NumThreads;
    }
  }

  // With the trace path disabled, requests are presented for the front block
  // of a thread but never taken, and its blocks go straight to the decode port.
  if (trace_ports_ && options_.trace_off) {
    for (ThreadState &t : threads_) {
      if (!t.active || t.blocks.empty()) continue;
      in.treq_valid = true;
      in.treq_thread = t.thread;
      in.treq_pc = t.blocks.front().start_pc & PcMask;
      in.treq_fetch_id = t.blocks.front().fetch_id;
      break;
    }
  }

  // one decode group a cycle
  int chosen = -1;
  for (unsigned n = 0; n < NumThreads; n++) {
    unsigned k = (decode_turn_ + n) % NumThreads;
    ThreadState &t = threads_[k];
    if (!t.active || t.blocks.empty()) continue;
    const Block &b = t.blocks.front();
    if (b.state == BlockState::Decoding && b.decode_ready <= cycle_) {
      chosen = k;
      break;
    }
  }
  bool hold = chosen >= 0 && !expect_taken_after_reset_ && options_.stall > 0.0 && bubble(random_);
  if (chosen >= 0 && !hold) {
    const Block &b = threads_[chosen].blocks.front();
    size_t n = 0;
    while (n < static_cast<size_t>(DecodeWidth) && b.next + n < b.instrs.size()) {
      const Uop &u = b.instrs[b.next + n].uop;
      n++;
      if (control(u) || serializing(u)) break;
      if (b.next + n < b.instrs.size() && serializing(b.instrs[b.next + n].uop)) break;
    }
    in.dec_thread = chosen;
    in.dec_ctx = recovery_context(chosen);
    for (size_t i = 0; i < n; i++) {
      Uop u = b.instrs[b.next + i].uop;
      u.pc &= PcMask;
      in.dec_valid[i] = true;
      in.dec_uop[i] = u;
      in.dec_fetch_id[i] = b.fetch_id;
      in.dec_block_start[i] = b.next + i == 0;
      in.dec_block_end[i] = b.next + i + 1 == b.instrs.size();
    }
    presented_group_ = true;
    presented_group_thread_ = chosen;
    presented_group_size_ = n;
    decode_turn_ = (chosen + 1) % NumThreads;
  }
}

// ---------------------------------------------------------------------------
// Port observations
// ---------------------------------------------------------------------------

void Neighborhood::observe_front_end(const PinsIn &in, const PinsOut &out) {
  // ready rules that the front end can see
  for (unsigned k = 0; k < NumThreads && trace_ports_; k++) {
    if (out.flush_valid[k] && out.flush_all[k] && out.treq_ready[k]) {
      fail(k, "treq_ready high in a cycle of a full flush");
    }
  }

  if (trace_ports_ && options_.trace_off && trace_disabled_) {
    for (unsigned k = 0; k < NumThreads; k++) {
      if (out.treq_ready[k]) fail(k, "treq_ready high while the trace path is disabled");
    }
    if (out.tresp_valid) fail(-1, "trace response while the trace path is disabled");
  }

  // response to last cycle's request
  if (trace_ports_ && !options_.trace_off) {
    if (out.tresp_valid && !request_pending_) {
      fail(-1, "trace response without a request taken in the previous cycle");
    } else if (request_pending_ && !out.tresp_valid) {
      fail(request_thread_, "no trace response one cycle after a request was taken");
      request_pending_ = false;
    } else if (request_pending_) {
      request_pending_ = false;
      ThreadState &t = threads_[request_thread_];
      if (out.tresp_thread != request_thread_) {
        fail(request_thread_, "trace response names thread %u", out.tresp_thread);
      }
      Block *block = nullptr;
      bool orphan = false;
      if (!t.blocks.empty() && t.blocks.front().state == BlockState::Requested) {
        block = &t.blocks.front();
      } else if (!t.orphans.empty()) {
        block = &t.orphans.front();
        orphan = true;
      }
      if (options_.log_front_end) {
        std::printf("%8" PRIu64 " t%u response %s count %u branches %u next %010" PRIx64 " block %010" PRIx64 "\n",
                    cycle_, request_thread_, out.tresp_hit ? "hit " : "miss", out.tresp_count, out.tresp_branches,
                    out.tresp_next_pc, block ? block->start_pc : 0);
      }
      for (RepairSample &s : repair_samples_) {
        if (s.thread == request_thread_ && s.resolution + 1 == cycle_ && s.request_taken) s.hit = out.tresp_hit;
      }
      if (!block) {
        // The block was dropped by a full flush in the request's cycle
      } else {
        if (out.tresp_fetch_id != block->fetch_id) {
          fail(t.thread, "trace response fetch id %u, request had %u", out.tresp_fetch_id, block->fetch_id);
        }
        if (out.tresp_hit && (options_.trace_off || options_.decode_only)) {
          fail(t.thread, "trace hit at %010" PRIx64 " while the trace path is disabled", block->start_pc);
        }
        if (out.tresp_hit) {
          t.hits++;
          size_t count = out.tresp_count;
          size_t size = block->instrs.size();
          unsigned branches = 0;
          for (size_t i = 0; i < std::min(count, size); i++) branches += block->instrs[i].uop.fu == Fu::Br;
          if (count == 0 || count != size) {
            fail(t.thread, "hit at %010" PRIx64 " holds %zu uops, the block rule gives %zu", block->start_pc,
                 count, size);
          } else {
            const PathInstr &last = block->instrs.back();
            bool indirect = last.uop.fu == Fu::Jalr;
            if (out.tresp_branches != branches || out.tresp_indirect != indirect) {
              fail(t.thread, "hit at %010" PRIx64 " reports %u branches indirect %d, path has %u and %d",
                   block->start_pc, out.tresp_branches, out.tresp_indirect, branches, indirect);
            }
            if (!indirect && sext_pc(out.tresp_next_pc) != sext_pc(last.pred_next)) {
              fail(t.thread, "hit at %010" PRIx64 " gives next pc %010" PRIx64 ", path continues at %010" PRIx64,
                   block->start_pc, out.tresp_next_pc, last.pred_next);
            }
          }

          // a hit needs an install notice of a matching trace
          auto known = [&](const std::map<std::pair<unsigned, uint64_t>, std::vector<InstalledTrace>> &table) {
            auto it = table.find({t.thread, block->start_pc & PcMask});
            if (it == table.end()) return false;
            for (const InstalledTrace &x : it->second) {
              unsigned mask = (1u << x.branches) - 1;
              if (x.count == count && x.branches == out.tresp_branches && (x.dirs & mask) == (block->dirs & mask)) {
                return true;
              }
            }
            return false;
          };
          if (!known(installed_) && !(cycle_ - invalidate_cycle_ <= 2 && known(invalidated_))) {
            fail(t.thread, "hit at %010" PRIx64 " dirs %u count %zu without a matching install notice",
                 block->start_pc, block->dirs, count);
          }

          size_t taken = std::min(count, size);
          unsigned saved_generation = t.generation;
          if (orphan) t.generation = block->generation;
          for (size_t i = 0; i < taken; i++) {
            deliver(t, block->instrs[i], block->fetch_id, true);
            if (orphan) t.flight.back()->stale = true;
          }
          t.generation = saved_generation;
          t.hit_uops += taken;
          if (orphan) {
            t.orphans.pop_front();
          } else if (taken < size) {
            block->instrs.erase(block->instrs.begin(), block->instrs.begin() + taken);
            block->start_pc = block->instrs.front().uop.pc;
            block->dirs = 0;
            block->branches = 0;
            for (const PathInstr &x : block->instrs) {
              if (x.uop.fu == Fu::Br) {
                if (x.uop.pred_taken) block->dirs |= 1u << block->branches;
                block->branches++;
              }
            }
            block->fetch_id = t.next_fetch_id++ & 0xff;
            block->state = BlockState::Formed;
          } else {
            t.blocks.pop_front();
          }
        } else {
          if (out.tresp_count || out.tresp_branches || out.tresp_indirect || out.tresp_next_pc) {
            fail(t.thread, "miss response with nonzero fields");
          }
          if (orphan) {
            t.orphans.pop_front();
          } else {
            std::uniform_int_distribution<unsigned> extra(0, options_.stall > 0.0 ? 3 : 0);
            block->state = BlockState::Decoding;
            block->decode_ready = cycle_ + options_.decode_delay + extra(random_);
          }
        }
      }
    }

    // request taken this cycle
    if (presented_request_ && out.treq_ready[presented_request_thread_]) {
      ThreadState &t = threads_[presented_request_thread_];
      Block &b = t.blocks.front();
      b.state = BlockState::Requested;
      b.request_cycle = cycle_;
      t.repair_request = false;
      t.lookups++;
      for (RepairSample &s : repair_samples_) {
        if (s.thread == t.thread && s.resolution == cycle_) s.request_taken = true;
      }
      if (options_.log_front_end) {
        std::printf("%8" PRIu64 " t%u request %010" PRIx64 " dirs %u fetch id %u\n", cycle_, t.thread, b.start_pc,
                    b.dirs, b.fetch_id);
      }
      request_pending_ = true;
      request_thread_ = t.thread;
    }
  }

  // decode group taken this cycle
  if (presented_group_ && out.dec_ready[presented_group_thread_]) {
    ThreadState &t = threads_[presented_group_thread_];
    Block &b = t.blocks.front();
    for (size_t i = 0; i < presented_group_size_; i++) {
      deliver(t, b.instrs[b.next + i], b.fetch_id, false);
      t.flight.back()->block_start = b.next + i == 0;
      t.flight.back()->block_end = b.next + i + 1 == b.instrs.size();
    }
    b.next += presented_group_size_;
    t.groups++;
    if (b.next == b.instrs.size()) t.blocks.pop_front();
  }
  (void)in;
  for (ThreadState &t : threads_) t.redirected_now = false;
}

void Neighborhood::observe_fill(const PinsOut &out) {
  if (!trace_ports_ || !out.fill_valid) return;
  if (out.fill_thread >= NumThreads || out.fill_count == 0 || out.fill_count > TraceSlots ||
      out.fill_branches > TraceMaxBranches) {
    fail(-1, "install notice with thread %u count %u branches %u", out.fill_thread, out.fill_count,
         out.fill_branches);
    return;
  }
  if (options_.trace_off || options_.decode_only) {
    fail(out.fill_thread, "install notice at %010" PRIx64 " while capture is stopped", out.fill_pc);
  }
  threads_[out.fill_thread].installs++;
  if (options_.log_front_end) {
    std::printf("%8" PRIu64 " t%u install %010" PRIx64 " count %u branches %u dirs %u next %010" PRIx64 "\n", cycle_,
                out.fill_thread, out.fill_pc, out.fill_count, out.fill_branches, out.fill_dirs, out.fill_next_pc);
  }
  auto &list = installed_[{out.fill_thread, out.fill_pc & PcMask}];
  list.push_back(InstalledTrace{out.fill_branches, out.fill_dirs, out.fill_count, out.fill_next_pc});
}

}  // namespace dsc
