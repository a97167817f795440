// =============================================================================
// neighborhood.h : front end, execution cluster and checks around the engine
// =============================================================================

#ifndef NEIGHBORHOOD_H
#define NEIGHBORHOOD_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "dsc_regs.h"
#include "engine_ports.h"
#include "lsq.h"
#include "rv_exec.h"
#include "rv_iss.h"
#include "thread_program.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Run options
// ---------------------------------------------------------------------------

struct Options {
  std::array<std::string, NumThreads> elf;
  bool spike = false;
  std::string spike_binary = "spike";
  uint64_t seed = 1;
  double mispredict = 0.0;
  double l1miss = 0.0;
  std::array<double, NumThreads> l1miss_thread{-1.0, -1.0};
  double bank_conflict = -1.0;
  int64_t replay_threshold = -1;
  int64_t replay_window = -1;
  double stall = 0.0;
  bool decode_only = false;
  bool branchy = false;
  bool expect_walks = false;
  bool trace_off = false;
  bool quiet = false;
  bool log_front_end = false;
  uint64_t max_cycles = 20000000;
  uint64_t watchdog = 20000;
  uint64_t reset_at = 0;
  uint64_t preset_at = 0;
  unsigned reset_cycles = 4;
  unsigned decode_delay = 2;
  uint64_t measure_from = 0;
  uint64_t measure_cycles = 0;
  unsigned max_errors = 20;
  unsigned rob_cap0 = 0;
  unsigned sched_cap0 = 0;
  double expect_rename_rate = 0.0;
  double expect_map_reads = 0.0;
  double expect_repair_latency = 0.0;
  bool expect_no_decode = false;
  double expect_occupancy = 0.0;
  unsigned expect_rows0 = 0;
  uint64_t expect_commits1 = 0;
  double expect_comparators = 0.0;
  unsigned divide_latency = 0;
  double complete_before_wake = 0.0;
  unsigned trace_off_idle = 0;
  bool expect_shadow_dispatch = false;
  bool expect_shadow_broadcast = false;
  bool expect_replay_branch = false;
  bool expect_demotion = false;
  uint64_t min_cycles = 0;

  // recovery measurement and steering
  bool repair_probe = false;
  unsigned min_repair_samples = 0;
  double expect_other_rate = 0.0;
  bool pair_resolutions = false;
  bool older_mid_walk = false;
  bool asid_switch = false;
  std::vector<std::string> expect_corners;
  std::vector<std::string> expect_events;
  std::vector<std::string> fail_on_events;
};

void resolve_load_rates(Options &options);

// Parses the command line; returns false with a message on a bad option
bool parse_options(int argc, char **argv, Options &options, std::string &message);
const char *usage_text();

// ---------------------------------------------------------------------------
// Dynamic uops
// ---------------------------------------------------------------------------

// One instruction along the path the front end follows
struct PathInstr {
  Uop uop;
  uint32_t raw = 0;
  unsigned length = 4;
  bool correct = false;
  uint64_t oracle = 0;
  uint64_t pred_next = 0;
};

struct Exec;

struct DynUop {
  uint64_t serial = 0;
  unsigned thread = 0;
  uint64_t position = 0;
  unsigned generation = 0;
  unsigned segment_index = 0;
  PathInstr path;
  unsigned fetch_id = 0;
  bool trace = false;
  bool block_start = false;
  bool block_end = false;
  bool stale = false;
  bool squashed = false;

  // seen at the engine's ports
  bool age_known = false;
  unsigned age = 0;
  bool rob_known = false;
  unsigned rob_id = 0;
  bool dst_known = false;
  PtagRef dst_tag;
  bool lsq_allocated = false;
  unsigned issues = 0;
  uint64_t last_select = 0;
  bool dispatch_known = false;
  uint64_t dispatch_cycle = 0;

  // replay
  unsigned conflicts = 0;
  bool replay_pending = false;
  uint64_t cancel_cycle = 0;
  bool replayed = false;
  bool replayed_by_miss = false;
  bool shadow_counted = false;
  std::vector<std::weak_ptr<Exec>> load_issues;

  // execution state
  bool executing = false;
  bool completed = false;
  bool exception = false;
  unsigned cause = 0;
  uint64_t tval = 0;
  bool needs_resolution = false;
  bool resolved = false;
  bool mispredicted = false;
  uint64_t resolved_target = 0;
  uint64_t resolve_cycle = 0;
  unsigned redirect_generation = 0;
  bool repaired = false;
  bool value_written = false;
  bool committed = false;
  uint64_t commit_cycle = 0;

  // scheduler occupancy as the ports show it
  bool dispatch_seen = false;
  bool waiting = false;
};

using DynPtr = std::shared_ptr<DynUop>;

// An issued uop in the execution cluster, until its last report
struct Exec {
  DynPtr uop;
  Issue issue;
  unsigned port = 0;
  uint64_t select = 0;
  uint32_t poison = 0;
  bool live = true;
  bool finished = false;
  bool woken = false;
  unsigned reports = 0;

  // a late result completed ahead of its wakeup, which waits past it
  bool wake_last = false;
  uint64_t completion_cycle = 0;
  unsigned completion_lane = 0;

  LoadOutcome outcome = LoadHit;
  bool outcome_presented = false;
  uint32_t shadow_bits = 0;
  ExecResult result;
  uint64_t value = 0;
  bool writes = false;
  bool exception = false;
  unsigned cause = 0;
  uint64_t tval = 0;

  // a mispredict held for pairing, from the cycle it was first due
  bool pair_held = false;
  uint64_t pair_held_since = 0;
};

using ExecPtr = std::shared_ptr<Exec>;

// ---------------------------------------------------------------------------
// Front end of one thread
// ---------------------------------------------------------------------------

enum class BlockState { Formed, Requested, Decoding };

struct Block {
  std::vector<PathInstr> instrs;
  uint64_t start_pc = 0;
  unsigned dirs = 0;
  unsigned branches = 0;
  unsigned fetch_id = 0;
  BlockState state = BlockState::Formed;
  uint64_t request_cycle = 0;
  uint64_t decode_ready = 0;
  size_t next = 0;
  unsigned generation = 0;
};

struct InstalledTrace {
  unsigned branches = 0;
  unsigned dirs = 0;
  unsigned count = 0;
  uint64_t next_pc = 0;
};

// events at the ports that the counters also count
struct PortEvents {
  uint64_t commits = 0;
  uint64_t lookups = 0;
  uint64_t hits = 0;
};

struct ThreadState {
  unsigned thread = 0;
  bool active = false;
  std::unique_ptr<ThreadProgram> program;
  std::string name;

  // oracle window from the oldest uncommitted instruction
  std::deque<IssStep> oracle;
  std::deque<unsigned> oracle_frm;
  uint64_t oracle_base = 0;
  bool oracle_halted = false;
  uint64_t halt_index = UINT64_MAX;
  Iss *iss = nullptr;

  // fetch cursor
  bool cursor_correct = true;
  uint64_t cursor_oracle = 0;
  uint64_t cursor_pc = 0;
  bool cursor_stopped = false;
  unsigned generation = 0;
  unsigned next_fetch_id = 0;
  std::deque<Block> blocks;
  std::deque<Block> orphans;
  bool redirected_now = false;
  bool repair_request = false;
  bool has_lookahead = false;
  PathInstr lookahead;

  // in flight, oldest first
  std::deque<DynPtr> flight;
  uint64_t next_position = 0;
  std::map<unsigned, unsigned> segment_count;
  std::map<unsigned, std::set<unsigned>> segment_anchors;

  // committed state
  std::array<Ptag, 63> arch_map{};
  std::array<uint64_t, 32> arch_x{};
  std::array<uint64_t, 32> arch_f{};
  uint64_t commits = 0;
  uint64_t uops_delivered = 0;
  size_t spike_cursor = 0;
  bool done = false;
  bool failed = false;
  uint64_t exit_value = 0;
  uint64_t last_commit_cycle = 0;

  // expectations for this cycle
  bool expect_full_flush = false;
  uint64_t expect_flush_pc = 0;
  bool check_flush_pc = false;
  DynPtr last_mispredict;
  uint64_t last_mispredict_cycle = UINT64_MAX;
  DynPtr prior_mispredict;
  uint64_t prior_mispredict_cycle = UINT64_MAX;

  // statistics
  uint64_t lookups = 0;
  uint64_t hits = 0;
  uint64_t hit_uops = 0;
  uint64_t installs = 0;
  uint64_t groups = 0;
  uint64_t mispredicts_injected = 0;
  uint64_t resolutions = 0;
  uint64_t flushes = 0;
  uint64_t traps = 0;
};

// ---------------------------------------------------------------------------
// The neighborhood
// ---------------------------------------------------------------------------

class Neighborhood {
 public:
  Neighborhood(Engine &engine, const Options &options);
  ~Neighborhood();

  // Runs the programs to their end; returns the process exit status
  int run();

 private:
  // cycle loop
  void cycle();
  void count_port_events(std::array<PortEvents, NumThreads> &events) const;
  void drive(PinsIn &in);
  void observe(const PinsIn &in, const PinsOut &out);
  bool all_done() const;

  // front end
  void load_programs();
  const IssStep &oracle_step(ThreadState &t, uint64_t index);
  unsigned oracle_frm(ThreadState &t, uint64_t index);
  bool next_path_instr(ThreadState &t, PathInstr &instr);
  bool form_block(ThreadState &t);
  void drive_front_end(PinsIn &in);
  void redirect(ThreadState &t, const DynPtr &branch);
  void restart_thread(ThreadState &t);
  void deliver(ThreadState &t, const PathInstr &instr, unsigned fetch_id, bool trace);
  void observe_front_end(const PinsIn &in, const PinsOut &out);
  void observe_fill(const PinsOut &out);

  // execution cluster
  void drive_cluster(PinsIn &in);
  void issue(const Issue &issue, unsigned port);
  void apply_prf_writes();
  void observe_poison(uint32_t clear, uint32_t cancel, const PinsIn &in);
  uint64_t read_source(const Issue &issue, int index, const DynPtr &uop);
  void schedule_reports(const ExecPtr &exec);
  void drop_exec_of(const DynPtr &uop);
  bool clean_path(const ThreadState &t, const DynPtr &uop) const;
  bool late_wake_pending(unsigned thread, const Ptag &tag) const;
  std::string late_wake_note(const PtagRef &tag) const;
  void report_late_wakes();

  // load replay
  void replay_issue(const ExecPtr &exec);
  void replay_outcome(const ExecPtr &exec);
  void replay_masks(uint32_t clear, uint32_t cancel);
  void replay_drop(const ExecPtr &exec, uint32_t cancel);
  void release_bit(const ExecPtr &exec);
  bool doomed(uint32_t poison) const;
  void throttle_write(unsigned threshold, unsigned window);
  void track_throttle();
  void reset_replay();
  void report_replays();

  // reference model
  DynPtr match_age(ThreadState &t, unsigned age, const Uop *uop, unsigned fetch_id, int memory_kind);
  void check_sources(ThreadState &t, const DynPtr &uop, const Issue &issue);
  void check_destination(ThreadState &t, const DynPtr &uop, const Issue &issue);
  void observe_lsq(const PinsOut &out);
  void observe_commit(const PinsOut &out);
  void commit_one(ThreadState &t, const CommitLane &lane);
  void observe_trap_and_flush(const PinsIn &in, const PinsOut &out);
  void squash_after(ThreadState &t, const DynPtr &branch);
  void squash_all(ThreadState &t);
  void squash_uop(ThreadState &t, const DynPtr &uop);
  void check_reset_outputs(const PinsOut &out);
  void reset_neighborhood();

  // APB and counters
  struct ApbOp {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    bool started = false;
    bool done = false;
    uint32_t read = 0;
    bool error = false;
    uint64_t cycle = 0;
  };
  // One-cycle repair latency, read from the counters around each repair
  struct RepairSample {
    unsigned thread = 0;
    uint64_t resolution = 0;
    bool both = false;
    bool request_taken = false;
    bool hit = false;
    bool second_reads = false;
    std::array<ApbOp, 4> reads{};
  };
  void start_repair_sample(unsigned thread, bool both);
  void track_repairs();

  void drive_apb(PinsIn &in);
  void observe_apb(const PinsOut &out);
  uint32_t apb_read(uint32_t address, bool *error = nullptr);
  void apb_write(uint32_t address, uint32_t data);
  uint64_t read_counter(unsigned thread, unsigned index);
  void report_counters();

  // trace path turned off while both decode enables are low, then on again
  enum class ToggleState { Idle, TurningOff, Off, TurningOn };
  struct TraceToggle {
    ToggleState state = ToggleState::Idle;
    ApbOp off;
    ApbOp on;
    uint64_t off_cycle = 0;
    uint64_t next_from = 0;
    unsigned writes = 0;
    unsigned events = 0;
    unsigned late_cycles = 0;
  };
  TraceToggle toggle_;
  void track_trace_toggle(const PinsOut &out);
  void report_trace_toggle();

  // measurement window and scheduler occupancy, seen at the ports
  void open_window();
  void close_window();
  void measure_window(const PinsIn &in, const PinsOut &out);
  void note_dispatched(ThreadState &t, const DynPtr &uop);
  void note_issued(const DynPtr &uop);
  void note_squashed(const DynPtr &uop);
  // recovery measurement and corner cases (recovery_stats.cpp)
  struct Recovery;
  std::unique_ptr<Recovery> recovery_;
  void recovery_drive();
  bool recovery_hold(unsigned thread, const ExecPtr &exec);
  bool branchy_frozen(const ExecPtr &exec) const;
  void recovery_presented(const PinsIn &in, const bool *mispredicts);
  void recovery_before_flush(const PinsOut &out);
  void recovery_commit(ThreadState &t, const DynPtr &uop);
  void recovery_observe(const PinsIn &in, const PinsOut &out);
  void recovery_report();
  void report_checker_events();
  void recovery_reset();
  Ctx recovery_context(unsigned thread) const;
  bool resolution_mispredicts(const ExecPtr &exec) const;
  void older_mid_walk(unsigned thread, std::array<ExecPtr, NumThreads> &picked);
  bool in_walk_middle(unsigned thread) const;

  // results; a failure of thread NoCheck marks only the check set by its caller
  static constexpr int NoCheck = -2;
  void fail(int thread, const char *format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char *format, ...) __attribute__((format(printf, 2, 3)));
  std::string uop_text(const DynPtr &uop) const;

  Engine &engine_;
  Options options_;
  std::mt19937_64 random_;
  bool trace_ports_ = false;
  bool use_traces_ = false;
  // Set once the write that disables the trace path has landed
  bool trace_disabled_ = false;

  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool presetn_ = false;
  bool front_end_enabled_ = false;
  uint64_t reset_release_cycle_ = 0;
  uint64_t preset_release_cycle_ = 0;
  bool presetn_pulsed_ = false;
  bool rst_pulsed_ = false;

  // The counters count an event in the cycle after it, so those of the last
  // cycle before rst_n falls are not counted
  std::array<PortEvents, NumThreads> cycle_events_{};
  std::array<PortEvents, NumThreads> uncounted_events_{};

  std::array<ThreadState, NumThreads> threads_;
  uint64_t next_serial_ = 1;
  unsigned lookup_turn_ = 0;
  unsigned decode_turn_ = 0;

  // trace request in flight
  bool request_pending_ = false;
  unsigned request_thread_ = 0;
  bool presented_request_ = false;
  unsigned presented_request_thread_ = 0;
  bool presented_group_ = false;
  unsigned presented_group_thread_ = 0;
  size_t presented_group_size_ = 0;
  bool expect_taken_after_reset_ = false;

  // trace predictor
  std::map<std::pair<unsigned, uint64_t>, std::vector<InstalledTrace>> installed_;
  std::map<std::pair<unsigned, uint64_t>, std::vector<InstalledTrace>> invalidated_;
  uint64_t invalidate_cycle_ = 0;

  // physical register file
  std::array<uint64_t, NumTags> prf_{};
  std::array<uint64_t, NumTags> prf_written_{};
  std::array<uint64_t, NumTags> tag_owner_{};
  std::array<int, NumTags> mapped_count_{};
  struct PrfWrite {
    uint64_t cycle;
    unsigned index;
    uint64_t value;
    ExecPtr exec;
  };
  std::vector<PrfWrite> prf_writes_;

  // scheduled reports
  struct Report {
    uint64_t cycle;
    ExecPtr exec;
  };
  std::array<std::map<uint64_t, ExecPtr>, NumIssuePorts> fixed_lane_;
  std::array<std::map<uint64_t, ExecPtr>, NumLoadPorts> load_outcome_;
  std::vector<Report> late_wakes_;
  std::vector<Report> late_completions_;
  std::vector<Report> lsq_completions_;
  std::array<std::vector<Report>, NumThreads> resolutions_;
  std::vector<ExecPtr> executing_;
  std::array<ExecPtr, NumThreads> presented_resolution_{};
  std::vector<ExecPtr> presented_completions_;

  // late wakeups held past their uop's completion
  struct LateWakeStats {
    uint64_t completed_first = 0;
    uint64_t after_commit = 0;
    uint64_t after_reuse = 0;
  };
  LateWakeStats late_stats_;
  std::array<ExecPtr, NumTags> last_wake_{};
  std::array<uint64_t, NumTags> last_wake_cycle_{};

  // load-store queue and poison bits
  struct PoisonBit {
    bool held = false;
    ExecPtr load;
    uint64_t select = 0;
    uint64_t free_from = 0;
  };
  struct ShadowDispatch {
    unsigned thread = 0;
    ExecPtr load;
  };
  LoadStoreQueue lsq_;
  std::array<PoisonBit, PoisonWidth> bits_{};
  std::vector<ExecPtr> outcomes_now_;
  std::vector<ExecPtr> outcomes_last_;
  std::vector<ShadowDispatch> shadow_dispatches_;
  std::array<ReplayStats, NumThreads> replay_{};
  std::array<std::string, NumThreads> reissue_worst_{};
  uint64_t run_cycles_ = 0;

  // replay throttle model
  unsigned throttle_threshold_ = DSC_REPLAY_THR_RESET;
  unsigned throttle_window_ = DSC_REPLAY_WIN_RESET;
  bool throttle_pending_ = false;
  unsigned throttle_next_threshold_ = 0;
  unsigned throttle_next_window_ = 0;
  uint64_t throttle_start_ = 0;
  std::array<uint64_t, NumThreads> throttle_count_{};
  std::array<bool, NumThreads> throttle_demoted_{};
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, NumThreads> demotions_{};

  // repair samples, whose counter reads wait in the APB queue
  std::deque<RepairSample> repair_samples_;
  std::vector<uint64_t> repair_latency_single_;
  std::vector<uint64_t> repair_latency_both_;
  bool repairs_closed_ = false;

  // APB
  std::deque<ApbOp *> apb_queue_;
  bool apb_access_ = false;

  // checks
  struct Check {
    std::string name;
    bool failed = false;
  };
  std::vector<Check> checks_;
  Check &check(const std::string &name);
  unsigned errors_ = 0;
  bool stop_ = false;
  std::string stop_reason_;

  // counters and measured figures
  std::array<std::array<uint64_t, DSC_NUM_COUNTERS>, NumThreads> counters_{};
  uint64_t simultaneous_repairs_ = 0;
  uint64_t single_repairs_ = 0;

  // window of the measured figures, from the counter clear to the freeze
  struct Window {
    bool open = false;
    bool closed = false;
    uint64_t first = 0;
    uint64_t cycles = 0;
    std::array<uint64_t, NumThreads> decode_enabled{};
    std::array<uint64_t, NumThreads> decode_groups{};
    uint64_t issues = 0;
    uint64_t control_issues = 0;
    uint64_t occupancy_sum = 0;
    unsigned occupancy_peak = 0;
    std::array<unsigned, NumThreads> rows_peak{};
  };
  Window window_;
  ApbOp window_clear_;
  ApbOp window_freeze_;
  unsigned occupancy_ = 0;
};

}  // namespace dsc

#include "recovery_stats.h"

#endif
