// =============================================================================
// recovery_stats.h : repair latency, walks and recovery corner cases
// =============================================================================

#ifndef RECOVERY_STATS_H
#define RECOVERY_STATS_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

namespace dsc {

struct Neighborhood::Recovery {
  // repair probe
  enum class Phase { Idle, Before, Armed, After };
  Phase phase = Phase::Idle;
  std::array<bool, NumThreads> subject{};
  uint64_t resolution = 0;
  bool after_pushed = false;
  bool valid = false;
  std::array<std::array<ApbOp, 4>, NumThreads> before{};
  std::array<std::array<ApbOp, 4>, NumThreads> after{};
  std::array<ApbOp, 4> renamed{};
  std::array<bool, NumThreads> trace{};
  std::array<bool, NumThreads> ckpt_valid{};
  std::array<bool, NumThreads> request_taken{};
  std::array<bool, NumThreads> hit{};
  std::array<uint64_t, NumThreads> walk_uops{};
  std::array<uint64_t, NumThreads> walk_entries{};
  std::array<uint64_t, NumThreads> last_mispredict{};
  unsigned next_subject = 0;

  // histograms by latency in cycles
  std::map<uint64_t, uint64_t> trace_hit;
  std::map<uint64_t, uint64_t> other_repair;
  std::map<uint64_t, uint64_t> walk;
  std::map<uint64_t, uint64_t> both;
  uint64_t unclassified = 0;
  uint64_t walk_uops_total = 0;
  uint64_t walk_cycles_total = 0;

  // walks whose ROB span is known, dead columns of cut rows included
  uint64_t walks_spanned = 0;
  uint64_t walk_span_uops = 0;
  uint64_t walk_span_entries = 0;
  uint64_t walk_span_cycles = 0;
  uint64_t walk_span_least = 0;
  uint64_t walk_late = 0;

  // other thread's renamed uops inside repair windows, by that thread
  std::array<uint64_t, NumThreads> window_renamed{};
  std::array<uint64_t, NumThreads> window_cycles{};
  uint64_t windows = 0;
  bool snapshot_pushed = false;
  uint64_t snapshot_cycle = UINT64_MAX;
  std::array<ApbOp, 2 * NumThreads> snapshot{};

  // walks the harness can foresee (no checkpoint named)
  std::array<uint64_t, NumThreads> walk_start{};
  std::array<uint64_t, NumThreads> walk_end{};

  // an older mispredict presented in the middle of a walk, one per walk, in a
  // cycle drawn when the walk's middle begins
  std::array<DynPtr, NumThreads> walk_branch{};
  std::array<uint64_t, NumThreads> mid_walk_of{};
  std::array<uint64_t, NumThreads> mid_walk_at{};
  std::array<ExecPtr, NumThreads> mid_walk_exec{};
  std::array<uint64_t, NumThreads> mid_walk_cycle{};
  std::array<bool, NumThreads> mid_walk_ckpt{};
  uint64_t mid_walk_windows = 0;
  uint64_t mid_walk_beside_other = 0;
  uint64_t mid_walk_after_commit = 0;
  uint64_t mid_walk_without_older = 0;
  uint64_t mid_walk_presented = 0;
  uint64_t mid_walk_ended = 0;
  uint64_t mid_walk_paired = 0;
  uint64_t mid_walk_flushed = 0;
  std::array<uint64_t, 2> mid_walk_by_ckpt{};
  uint64_t mid_walk_earliest = UINT64_MAX;
  uint64_t mid_walk_latest = 0;

  // checkpoint exhaustion under --branchy, one thread held at a time
  enum class Hold { Open, Frozen, Walking };
  Hold hold = Hold::Open;
  unsigned held_thread = 0;
  uint64_t hold_change = 0;
  uint64_t holds = 0;
  uint64_t holds_timed_out = 0;
  uint64_t walk_triggers = 0;
  uint64_t walk_short = 0;

  // mispredicts without a checkpoint, and younger ones in cycle 1 of a recovery
  uint64_t foreseen_walks = 0;
  uint64_t younger_in_cycle1 = 0;
  uint64_t older_in_walk_cycle1 = 0;
  std::array<bool, NumThreads> previous_walk{};
  std::array<DynPtr, NumThreads> previous_branch{};
  std::array<uint64_t, NumThreads> previous_cycle{};

  // Single trace-exit repairs whose request is taken in cycle 0 and hits in
  // cycle 1, followed to the dispatch of their first correct-path uop
  struct Followed {
    bool armed = false;
    uint64_t resolution = 0;
    DynPtr branch;
    unsigned older_writers = 0;
    unsigned older_loads = 0;
    unsigned wrong_writers = 0;
    unsigned wrong_dispatched = 0;
  };
  std::array<Followed, NumThreads> followed{};
  uint64_t followed_total = 0;
  uint64_t followed_other_first = 0;
  uint64_t followed_lost = 0;
  std::map<uint64_t, uint64_t> first_load_dispatch;

  // of these, repairs whose wrong path holds the thread's free integer tags
  uint64_t tags_held = 0;
  uint64_t tags_held_late = 0;
  std::string tags_held_first_late;
  std::map<uint64_t, uint64_t> tags_held_dispatch;
  std::map<unsigned, uint64_t> wrong_writers_seen;
  std::map<unsigned, uint64_t> older_writers_seen;

  // corner cases
  uint64_t first_exit = 0;
  uint64_t first_exit_in_rename = 0;
  uint64_t simultaneous = 0;
  uint64_t simultaneous_mid_walk = 0;
  uint64_t simultaneous_walk_start = 0;
  uint64_t trace_traps = 0;
  uint64_t trap_mid_trace = 0;
  uint64_t invalidates = 0;
  uint64_t invalidate_read = 0;
  uint64_t invalidate_fill = 0;
  uint64_t invalidate_pending = 0;
  uint64_t invalidate_read_pending = 0;
  std::map<std::pair<unsigned, uint64_t>, uint64_t> block_retired;

  // full flushes by thread and cause (index 1 a trap), and those that found
  // every bank of the thread held, with their waiting uops by bank (the ALU
  // uops last)
  std::array<std::array<uint64_t, 2>, NumThreads> full_flushes{};
  std::array<std::array<uint64_t, 2>, NumThreads> full_flush_loaded{};
  std::array<uint64_t, NumThreads> full_flush_both{};
  std::array<uint64_t, NumThreads> full_flush_alone{};
  std::array<uint64_t, NumThreads> full_flush_squashed{};
  std::array<std::array<uint64_t, 5>, NumThreads> full_flush_waiting{};

  // decode blocks by the cycle their last uop retired, and the fewest cycles
  // from there to an install notice of the same block
  using Block = std::pair<unsigned, uint64_t>;
  std::array<Block, NumThreads> retiring{};
  std::deque<std::pair<Block, uint64_t>> awaiting_install;
  std::map<Block, uint64_t> fastest_install;

  // invalidates with an F2 hit, and the blocks then waiting with their age
  std::vector<std::vector<std::pair<Block, uint64_t>>> read_meetings;
  uint64_t invalidate_cycle = UINT64_MAX;
  std::array<unsigned, NumThreads> fetch_id{};
  std::array<unsigned, NumThreads> generation{};
  std::array<bool, NumThreads> committed_trace{};

  // address-space contexts
  std::array<unsigned, NumThreads> sfences{};
  std::set<std::tuple<unsigned, uint64_t, unsigned>> notices;
  std::set<std::tuple<unsigned, uint64_t, unsigned>> notices_before;
  std::set<std::tuple<unsigned, uint64_t, unsigned>> noticed_ever;
  bool request_taken_last = false;
  unsigned request_thread = 0;
  uint64_t request_pc = 0;
  unsigned request_ctx = 0;
  uint64_t context_requests = 0;
  uint64_t context_hits = 0;
};

}  // namespace dsc

#endif
