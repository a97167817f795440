// =============================================================================
// lsq.h : load-store queue model of the neighborhood
// =============================================================================

#ifndef LSQ_H
#define LSQ_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "dsc_regs.h"
#include "engine_ports.h"

namespace dsc {

struct DynUop;

// Reissue bound of the specification. The harness counts every cycle from
// operands ready again to the next select, which is never fewer than the
// candidate cycles that the bound counts.
constexpr uint64_t ReissueBound = 23;

// Conflicts a reissued load may see before it is answered with a hit or a miss
constexpr unsigned MaxConflicts = 2;

// Longest miss, in cycles from select to the late wakeup
constexpr unsigned MissLatMax = 60;

// Replay figures of one thread, as the neighborhood saw them at the ports
struct ReplayStats {
  uint64_t issued = 0;
  uint64_t first_issue = 0;
  uint64_t last_issue = 0;
  uint64_t outcomes = 0;
  uint64_t hits = 0;
  uint64_t misses = 0;
  uint64_t conflicts = 0;
  uint64_t cancel_bits = 0;
  uint64_t dropped = 0;
  uint64_t reissues = 0;
  uint64_t demotion_cycles = 0;
  uint64_t reissue_raw_max = 0;
  uint64_t reissue_max = 0;
  uint64_t shadow_dispatch = 0;
  uint64_t shadow_dispatch_cancelled = 0;
  uint64_t shadow_broadcast = 0;
  uint64_t shadow_broadcast_cancelled = 0;
  uint64_t replay_branch = 0;
};

class LoadStoreQueue {
 public:
  LoadStoreQueue(uint64_t seed, const std::array<double, NumThreads> &miss, double conflict);

  // credits
  void reset();
  bool allocate(const LsqAlloc &alloc, const std::shared_ptr<DynUop> &uop);
  void release(unsigned thread, const std::shared_ptr<DynUop> &uop, uint64_t when);
  unsigned load_returns(unsigned thread, uint64_t cycle);
  bool store_return(unsigned thread, uint64_t cycle);

  // outcomes
  bool misses() const { return enabled_; }
  LoadOutcome outcome(unsigned thread, unsigned conflicts);
  unsigned miss_latency();

 private:
  struct Entry {
    LsqAlloc alloc;
    std::shared_ptr<DynUop> uop;
  };
  struct Credits {
    unsigned loads_out = 0;
    unsigned stores_out = 0;
    std::deque<uint64_t> load_returns;
    std::deque<uint64_t> store_returns;
    std::vector<Entry> entries;
  };

  std::array<Credits, NumThreads> credits_{};
  std::array<double, NumThreads> miss_{};
  double conflict_ = 0.0;
  bool enabled_ = false;
  std::mt19937_64 random_;
};

}  // namespace dsc

#endif
