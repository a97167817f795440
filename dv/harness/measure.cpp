// =============================================================================
// measure.cpp : counter block, measurement window, scheduler occupancy
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "dsc_regs.h"
#include "neighborhood.h"

namespace dsc {

namespace {

constexpr unsigned SchedEntries = 96;
constexpr unsigned SchedBanks = 4;

const char *counter_name(unsigned k) {
  switch (k) {
    case DSC_CNT_CYCLES: return "cycles";
    case DSC_CNT_RENAMED: return "uops renamed";
    case DSC_CNT_TRACE_RENAMED: return "trace uops renamed";
    case DSC_CNT_LOOKUPS: return "trace lookups";
    case DSC_CNT_HITS: return "trace hits";
    case DSC_CNT_MAP_READS: return "map reads";
    case DSC_CNT_COMPARATORS: return "comparators enabled";
    case DSC_CNT_REPLAYS: return "replays";
    case DSC_CNT_REPAIRS: return "repairs";
    case DSC_CNT_REPAIR_CYCLES: return "repair cycles";
    case DSC_CNT_WALKS: return "walks";
    case DSC_CNT_WALK_CYCLES: return "walk cycles";
    case DSC_CNT_DECODE_ACTIVE: return "decode active";
    case DSC_CNT_COMMITS: return "commits";
    case DSC_CNT_BANK_GATED: return "bank cycles gated";
    case DSC_CNT_TC_ENABLES: return "trace-cache way enables";
    default: return nullptr;
  }
}

double ratio(uint64_t a, uint64_t b) { return b ? static_cast<double>(a) / static_cast<double>(b) : 0.0; }

double mean(const std::vector<uint64_t> &v) {
  uint64_t total = 0;
  for (uint64_t x : v) total += x;
  return v.empty() ? 0.0 : static_cast<double>(total) / static_cast<double>(v.size());
}

uint64_t most(const std::vector<uint64_t> &v) { return v.empty() ? 0 : *std::max_element(v.begin(), v.end()); }

std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char *pattern, ...) {
  char text[256];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof(text), pattern, args);
  va_end(args);
  return text;
}

// ---------------------------------------------------------------------------
// Counter block
// ---------------------------------------------------------------------------

// Prints the raw counters of both threads, then the figures in the order added
class CounterBlock {
 public:
  void counter(const std::string &name, uint64_t thread0, uint64_t thread1) {
    counters_.push_back(Counter{name, thread0, thread1});
  }

  void figure(const std::string &name, double value, int decimals, const std::string &note = "") {
    figures_.push_back(Figure{name, format("%.*f", decimals, value), note});
  }

  void count(const std::string &name, uint64_t value, const std::string &note = "") {
    figures_.push_back(Figure{name, format("%" PRIu64, value), note});
  }

  void missing(const std::string &name, const std::string &note) { figures_.push_back(Figure{name, "-", note}); }

  void print(const std::string &title) const {
    std::printf("%s\n", title.c_str());
    std::printf("  %-40s %10s %10s\n", "counter", "thread 0", "thread 1");
    for (const Counter &c : counters_) {
      std::printf("  %-40s %10" PRIu64 " %10" PRIu64 "\n", c.name.c_str(), c.thread0, c.thread1);
    }
    std::printf("Measured figures\n");
    for (const Figure &f : figures_) {
      std::printf("  %-40s %10s%s%s\n", f.name.c_str(), f.value.c_str(), f.note.empty() ? "" : "   ",
                  f.note.c_str());
    }
  }

 private:
  struct Counter {
    std::string name;
    uint64_t thread0;
    uint64_t thread1;
  };
  struct Figure {
    std::string name;
    std::string value;
    std::string note;
  };
  std::vector<Counter> counters_;
  std::vector<Figure> figures_;
};

}  // namespace

// ---------------------------------------------------------------------------
// Measurement window
// ---------------------------------------------------------------------------

// The window holds the cycles the counters count: from the cycle in which the
// clear is written up to the cycle before the freeze is written.
void Neighborhood::open_window() {
  window_ = Window{};
  window_.open = true;
  window_.first = cycle_;
}

void Neighborhood::close_window() {
  if (window_.open) window_.closed = true;
}

void Neighborhood::measure_window(const PinsIn &in, const PinsOut &out) {
  if (window_clear_.done && !window_.open) open_window();
  if (window_freeze_.done) close_window();
  if (!window_.open || window_.closed) return;

  window_.cycles++;
  for (unsigned k = 0; k < NumThreads; k++) {
    if (out.dec_enable[k]) window_.decode_enabled[k]++;
  }
  if (in.dec_valid[0] && in.dec_thread < NumThreads && out.dec_ready[in.dec_thread]) {
    window_.decode_groups[in.dec_thread]++;
  }
  for (int p = 0; p < NumIssuePorts; p++) {
    if (!out.iss_valid[p]) continue;
    Fu fu = out.iss[p].uop.fu;
    window_.issues++;
    if (fu == Fu::Br || fu == Fu::Jal || fu == Fu::Jalr) window_.control_issues++;
  }
  window_.occupancy_sum += occupancy_;
  window_.occupancy_peak = std::max(window_.occupancy_peak, occupancy_);

  // ROB rows of the uops whose ROB id a port has shown
  for (unsigned t = 0; t < NumThreads; t++) {
    std::set<unsigned> rows;
    for (const DynPtr &u : threads_[t].flight) {
      if (u->rob_known && !u->squashed) rows.insert(u->rob_id / RobCols);
    }
    window_.rows_peak[t] = std::max(window_.rows_peak[t], static_cast<unsigned>(rows.size()));
  }
}

// ---------------------------------------------------------------------------
// Scheduler occupancy
// ---------------------------------------------------------------------------

// The ports show a dispatch only for a memory uop (LSQ allocation), but
// dispatch is in program order, so an allocation or an issue proves every
// older uop of the thread dispatched. An entry is counted from that proof to
// its uop's first issue. This is a lower bound, because the last bundles are
// seen late and entries held for poison after select are not counted.
void Neighborhood::note_dispatched(ThreadState &t, const DynPtr &u) {
  if (u->dispatch_seen) return;
  auto it = std::find(t.flight.rbegin(), t.flight.rend(), u);
  if (it == t.flight.rend()) {
    u->dispatch_seen = true;
    return;
  }
  for (; it != t.flight.rend() && !(*it)->dispatch_seen; ++it) {
    DynUop &older = **it;
    older.dispatch_seen = true;
    if (older.issues == 0) {
      older.waiting = true;
      occupancy_++;
    }
  }
}

void Neighborhood::note_issued(const DynPtr &u) {
  if (!u->waiting) return;
  u->waiting = false;
  occupancy_--;
}

void Neighborhood::note_squashed(const DynPtr &u) { note_issued(u); }

// ---------------------------------------------------------------------------
// Counters and targets
// ---------------------------------------------------------------------------

void Neighborhood::report_counters() {
  for (unsigned t = 0; t < NumThreads; t++) {
    for (unsigned k = 0; k < DSC_NUM_COUNTERS; k++) counters_[t][k] = read_counter(t, k);
  }
  auto sum = [&](unsigned k) { return counters_[0][k] + counters_[1][k]; };

  uint64_t cycles = std::max(counters_[0][DSC_CNT_CYCLES], counters_[1][DSC_CNT_CYCLES]);
  double rate = ratio(sum(DSC_CNT_RENAMED), cycles);
  double hit_fraction = ratio(sum(DSC_CNT_HITS), sum(DSC_CNT_LOOKUPS));
  double map_reads = ratio(sum(DSC_CNT_MAP_READS), sum(DSC_CNT_TRACE_RENAMED));
  double comparators = ratio(sum(DSC_CNT_COMPARATORS), cycles);
  double comparator_percent = 100.0 * comparators / DSC_NUM_COMPARATORS;
  double repair = ratio(sum(DSC_CNT_REPAIR_CYCLES), sum(DSC_CNT_REPAIRS));
  double hit_repair = mean(repair_latency_single_);
  double occupancy = ratio(window_.occupancy_sum, window_.cycles);
  std::array<double, NumThreads> decode_enabled{};
  for (unsigned k = 0; k < NumThreads; k++) decode_enabled[k] = ratio(window_.decode_enabled[k], window_.cycles);
  uint64_t decode_groups = window_.decode_groups[0] + window_.decode_groups[1];

  CounterBlock block;
  for (unsigned k = 0; k < DSC_NUM_COUNTERS; k++) {
    const char *name = counter_name(k);
    block.counter(name ? name : format("counter %u", k), counters_[0][k], counters_[1][k]);
  }

  // target figures
  block.figure("uops renamed per cycle", rate, 3, "target >= 5.0 on trace-resident loops, no mispredicts or stalls");
  if (trace_ports_) {
    block.figure("trace-cache hit fraction", hit_fraction, 3);
    block.figure("map-table reads per trace uop", map_reads, 3, "target <= 0.7");
  } else {
    block.missing("trace-cache hit fraction", "no trace path in this build");
    block.missing("map-table reads per trace uop", "no trace path in this build");
  }
  block.figure("comparators enabled per cycle", comparators, 2,
               format("of %u, %.1f%%, target < 40%% with the scheduler half full", DSC_NUM_COMPARATORS,
                      comparator_percent));
  block.count("replays", sum(DSC_CNT_REPLAYS));
  block.figure("repair latency per event", repair, 3, format("over %" PRIu64 " repairs", sum(DSC_CNT_REPAIRS)));

  // repairs in detail
  block.figure("repair latency, trace hit", hit_repair, 3,
               format("target <= 2, over %zu repairs whose correct path hit (max %" PRIu64 ")",
                      repair_latency_single_.size(), most(repair_latency_single_)));
  block.figure("repair latency, both threads", mean(repair_latency_both_), 3,
               format("limit 3, over %zu such repairs in both threads at once (max %" PRIu64 ")",
                      repair_latency_both_.size(), most(repair_latency_both_)));
  block.count("mispredict resolutions presented", single_repairs_,
              format("single, %" PRIu64 " in both threads at once", simultaneous_repairs_));
  block.count("walks", sum(DSC_CNT_WALKS), format("%" PRIu64 " walk cycles", sum(DSC_CNT_WALK_CYCLES)));

  // decode path and scheduler at the ports
  block.figure("decode enabled fraction", (decode_enabled[0] + decode_enabled[1]) / NumThreads, 3,
               format("thread 0 %.3f, thread 1 %.3f, over %" PRIu64 " cycles at the ports", decode_enabled[0],
                      decode_enabled[1], window_.cycles));
  block.count("decode groups taken", decode_groups,
              options_.expect_no_decode ? "target 0 in the window" : "in the window");
  block.count("ROB rows held, peak", std::max(window_.rows_peak[0], window_.rows_peak[1]),
              format("at least, thread 0 %u, thread 1 %u, in the window", window_.rows_peak[0],
                     window_.rows_peak[1]));
  block.figure("uops issued per cycle", ratio(window_.issues, window_.cycles), 3,
               "in the window, cancelled issues included");
  block.figure("control transfers issued per cycle", ratio(window_.control_issues, window_.cycles), 3,
               "in the window, at most 1 on the branch port");
  block.figure("scheduler entries held", occupancy, 1,
               format("at least, of %u on average (%.1f%%), peak %u", SchedEntries,
                      100.0 * occupancy / SchedEntries, window_.occupancy_peak));

  // power enables
  // The engine-wide counters sit in one thread's block and read zero in the
  // other, so the larger of the two is taken.
  auto engine = [&](unsigned k) { return std::max(counters_[0][k], counters_[1][k]); };
  if (trace_ports_) {
    block.figure("trace-cache ways enabled per lookup", ratio(engine(DSC_CNT_TC_ENABLES), sum(DSC_CNT_LOOKUPS)), 3,
                 "of 4 ways");
  } else {
    block.missing("trace-cache ways enabled per lookup", "no trace path in this build");
  }
  block.figure("scheduler bank-cycles gated", ratio(engine(DSC_CNT_BANK_GATED), SchedBanks * cycles), 3);

  std::string title = format("Counters over %" PRIu64 " cycles", cycles);
  if (options_.measure_cycles) {
    title += format(", window from run cycle %" PRIu64, options_.measure_from);
  }
  block.print(title);
  recovery_report();

  // Targets asked for on the command line
  bool window_done = window_.open && window_.closed && window_.cycles > 0;
  if (options_.measure_cycles) {
    Check &c = check("measurement window");
    if (!window_done) {
      c.failed = true;
      fail(NoCheck, "the run ended before its measurement window of %" PRIu64 " cycles from run cycle %" PRIu64
                    " was complete", options_.measure_cycles, options_.measure_from);
    }
  }
  if (options_.expect_rename_rate > 0.0) {
    Check &c = check("target uops renamed per cycle");
    if (rate < options_.expect_rename_rate) {
      c.failed = true;
      fail(NoCheck, "renamed %.3f uops per cycle, target %.1f", rate, options_.expect_rename_rate);
    }
  }
  if (options_.expect_map_reads > 0.0) {
    Check &c = check("target map reads per trace uop");
    if (sum(DSC_CNT_TRACE_RENAMED) == 0 || map_reads > options_.expect_map_reads) {
      c.failed = true;
      fail(NoCheck, "%.3f map reads per trace uop over %" PRIu64 " trace uops, target %.1f", map_reads,
           sum(DSC_CNT_TRACE_RENAMED), options_.expect_map_reads);
    }
  }
  if (options_.expect_repair_latency > 0.0) {
    Check &c = check("target repair latency");
    double bound = options_.expect_repair_latency;
    double both = mean(repair_latency_both_);
    if (repair_latency_single_.empty() || static_cast<double>(most(repair_latency_single_)) > bound) {
      c.failed = true;
      fail(NoCheck, "repair latency up to %" PRIu64 " (mean %.3f) over %zu repairs whose correct path hit, bound %.1f",
           most(repair_latency_single_), hit_repair, repair_latency_single_.size(), bound);
    }
    if (static_cast<double>(most(repair_latency_both_)) > bound + 1.0) {
      c.failed = true;
      fail(NoCheck, "repair latency up to %" PRIu64 " (mean %.3f) over %zu repairs in both threads at once, limit %.1f",
           most(repair_latency_both_), both, repair_latency_both_.size(), bound + 1.0);
    }
  }
  if (options_.expect_no_decode) {
    Check &c = check("no decode group in the window");
    if (!window_done || decode_groups > 0) {
      c.failed = true;
      fail(NoCheck, "%" PRIu64 " decode groups taken in the window (thread 0 %" PRIu64 ", thread 1 %" PRIu64
                    "), the trace path must rename the loop with the decoder idle",
           decode_groups, window_.decode_groups[0], window_.decode_groups[1]);
    }
  }
  if (options_.expect_occupancy > 0.0) {
    Check &c = check("scheduler half full");
    if (!window_done || occupancy < options_.expect_occupancy) {
      c.failed = true;
      fail(NoCheck, "%.1f scheduler entries held on average over %" PRIu64 " cycles, target %.1f", occupancy,
           window_.cycles, options_.expect_occupancy);
    }
  }
  if (options_.expect_rows0 > 0) {
    Check &c = check("thread 0 ROB rows");
    if (!window_done || window_.rows_peak[0] < options_.expect_rows0) {
      c.failed = true;
      fail(NoCheck, "thread 0 held at most %u ROB rows at once in the window, expected %u", window_.rows_peak[0],
           options_.expect_rows0);
    }
  }
  if (options_.expect_commits1 > 0) {
    Check &c = check("thread 1 progress");
    if (!window_done || counters_[1][DSC_CNT_COMMITS] < options_.expect_commits1) {
      c.failed = true;
      fail(NoCheck, "thread 1 committed %" PRIu64 " uops in the window, expected at least %" PRIu64,
           counters_[1][DSC_CNT_COMMITS], options_.expect_commits1);
    }
  }
  if (options_.expect_comparators > 0.0) {
    Check &c = check("target comparators enabled");
    if (cycles == 0 || comparator_percent >= options_.expect_comparators) {
      c.failed = true;
      fail(NoCheck, "%.1f%% of the %u wakeup comparators enabled per cycle over %" PRIu64 " cycles, target < %.1f%%",
           comparator_percent, DSC_NUM_COMPARATORS, cycles, options_.expect_comparators);
    }
  }

  // Counters against what the ports showed, unless presetn cleared them mid-run
  if (rst_pulsed_) {
    std::printf("  requests taken in the last cycle before rst_n, not looked up: %" PRIu64 " and %" PRIu64 "\n",
                uncounted_events_[0].lookups, uncounted_events_[1].lookups);
  }
  if (!presetn_pulsed_ && options_.measure_cycles == 0 && !stop_) {
    Check &c = check("counters against the ports");
    for (unsigned t = 0; t < NumThreads; t++) {
      const ThreadState &s = threads_[t];
      const PortEvents &lost = uncounted_events_[t];
      if (counters_[t][DSC_CNT_COMMITS] != s.commits - lost.commits) {
        c.failed = true;
        fail(NoCheck, "thread %u CntCommits %" PRIu64 ", commit port showed %" PRIu64 " counted", t,
             counters_[t][DSC_CNT_COMMITS], s.commits - lost.commits);
      }
      if (trace_ports_ && counters_[t][DSC_CNT_LOOKUPS] != s.lookups - lost.lookups) {
        c.failed = true;
        fail(NoCheck, "thread %u CntLookups %" PRIu64 ", requests taken %" PRIu64 " counted", t,
             counters_[t][DSC_CNT_LOOKUPS], s.lookups - lost.lookups);
      }
      if (trace_ports_ && counters_[t][DSC_CNT_HITS] != s.hits - lost.hits) {
        c.failed = true;
        fail(NoCheck, "thread %u CntHits %" PRIu64 ", hit responses %" PRIu64 " counted", t, counters_[t][DSC_CNT_HITS],
             s.hits - lost.hits);
      }
      if (counters_[t][DSC_CNT_RENAMED] < s.commits) {
        c.failed = true;
        fail(NoCheck, "thread %u CntRenamed %" PRIu64 " below its commits %" PRIu64, t, counters_[t][DSC_CNT_RENAMED],
             s.commits);
      }
    }
  }
}

}  // namespace dsc
