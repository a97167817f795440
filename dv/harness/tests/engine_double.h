// =============================================================================
// engine_double.h : in-order stand-in engine for the harness self-test
// =============================================================================

#ifndef ENGINE_DOUBLE_H
#define ENGINE_DOUBLE_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "engine_ports.h"

namespace dsc {

// Renames, issues in order, commits in order and recovers every mispredict
// at commit, by the port rules only. Faults can be planted to show that the
// harness catches them.
class EngineDouble : public Engine {
 public:
  enum class Fault { None, StaleSource, EarlyIssue, WrongTag, CommitBeforeWake };

  explicit EngineDouble(bool trace_ports, Fault fault = Fault::None) : trace_ports_(trace_ports), fault_(fault) {}

  bool has_trace_ports() const override { return trace_ports_; }
  void drive(const PinsIn &in) override { in_ = in; }
  void sample(PinsOut &out) override;
  void clock_edge() override;

 private:
  struct Entry {
    Issue issue;
    bool issued = false;
    bool completed = false;
    bool resolved = false;
    bool mispredict = false;
    bool exception = false;
    unsigned cause = 0;
    uint64_t tval = 0;
    uint64_t target = 0;
    Ptag previous;
    uint64_t ready_at = 0;
    bool trace = false;
    bool block_start = false;
    bool block_end = false;
    bool allocated = false;
    bool late = false;
    bool woken = false;
  };

  struct StoredTrace {
    uint64_t pc = 0;
    unsigned branches = 0;
    unsigned dirs = 0;
    uint64_t next_pc = 0;
    bool indirect = false;
    std::vector<Uop> uops;
  };

  struct Thread {
    std::array<Ptag, 63> map{};
    std::array<Ptag, 63> arch{};
    std::deque<unsigned> free_int;
    std::deque<unsigned> free_fp;
    std::deque<Entry> rob;
    unsigned next_age = 0;
    unsigned next_slot = 0;
    unsigned loads = 0;
    unsigned stores = 0;
    bool outstanding = false;
    bool response = false;
    unsigned response_fetch_id = 0;
    int response_hit = -1;
    std::vector<Uop> capture;
    std::vector<StoredTrace> traces;
    bool fill = false;
    StoredTrace filled;
    std::deque<StoredTrace> pending;
  };

  void reset();
  void flush_thread(unsigned t);
  bool done(const Entry &e) const;
  bool sources_ready(const Entry &e) const;
  void rename(unsigned t, const Uop &u, unsigned fetch_id, bool trace, bool start, bool end);
  void capture(unsigned t, const Entry &e);
  unsigned rob_id(unsigned t, unsigned slot) const { return ((t * 28 + (slot / 4) % 28) << 2) | (slot % 4); }

  bool trace_ports_;
  Fault fault_;
  PinsIn in_;
  PinsOut out_;
  uint64_t cycle_ = 0;
  std::array<Thread, NumThreads> threads_;
  std::array<bool, NumTags> ready_{};
  std::array<uint64_t, NumTags> ready_cycle_{};
  std::vector<std::pair<uint64_t, unsigned>> broadcasts_;
  struct Clear {
    uint64_t cycle;
    unsigned bit;
    unsigned thread;
  };
  std::vector<Clear> clears_;
  std::array<unsigned, NumLoadPorts> next_bit_{};
  unsigned commit_turn_ = 0;
  std::array<uint32_t, 16> regs_{};
  std::array<std::array<uint64_t, 14>, NumThreads> counters_{};
  uint32_t latch_ = 0;
  bool pending_flush_[NumThreads] = {false, false};
  uint64_t pending_pc_[NumThreads] = {0, 0};
  bool pending_trap_ = false;
  TrapReport trap_;
};

}  // namespace dsc

#endif
