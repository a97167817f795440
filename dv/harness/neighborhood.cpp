// =============================================================================
// neighborhood.cpp : options, cycle loop, resets, APB and results
// =============================================================================

#include "neighborhood.h"

#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

#include "dsc_regs.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Command line
// ---------------------------------------------------------------------------

const char *usage_text() {
  return "usage: Vdsc_top --t0 ELF [--t1 ELF] [options]\n"
         "  --spike              compare every committed register write with spike --log-commits\n"
         "  --spike-binary PATH  simulator to run (default spike)\n"
         "  --seed N             random seed (default 1)\n"
         "  --mispredict P       wrong-path rate per conditional branch and indirect jump\n"
         "  --l1miss P           load miss rate\n"
         "  --l1miss0 P          load miss rate of thread 0 alone\n"
         "  --l1miss1 P          load miss rate of thread 1 alone\n"
         "  --bank-conflict P    load bank-conflict rate (default 0.02 with misses, else 0)\n"
         "  --stall P            random harness timing: bubbles and late reports\n"
         "  --decode-only        never request traces, deliver every block by the decode port\n"
         "  --trace-off          clear the trace-path enable, so every request must miss\n"
         "  --branchy            hold resolutions back, so that checkpoints run out\n"
         "  --expect-walks       fail when no walk was counted\n"
         "  --max-cycles N       end the run as a failure after N cycles\n"
         "  --watchdog N         cycles without a commit that count as a hang (default 20000)\n"
         "  --reset-at N         assert rst_n alone at cycle N, in mid-traffic\n"
         "  --preset-at N        assert presetn alone at cycle N, in mid-traffic\n"
         "  --reset-cycles N     length of each mid-run reset (default 4)\n"
         "  --decode-delay N     cycles from a miss to the first decode group (default 2)\n"
         "  --divide-latency N   cycles from a divide's select to its result, at least 7\n"
         "  --complete-before-wake P  complete a late or LSQ-lane result before its late wakeup with\n"
         "                       probability P, and hold the wakeup 20 to 400 cycles past the completion\n"
         "  --trace-off-idle N   turn the trace path off N times, each once both decode enables are low,\n"
         "                       and fail unless both enables are high from the next cycle\n"
         "  --measure-from N     clear the counters at cycle N\n"
         "  --measure-cycles N   freeze the counters N cycles later\n"
         "  --rob-cap0 N         ROB cap of thread 0 in rows, written at the start\n"
         "  --sched-cap0 N       scheduler cap of thread 0 in entries, written at the start\n"
         "  --replay-threshold N replay threshold register, written at the start\n"
         "  --replay-window N    replay window register, written at the start (0 disables demotion)\n"
         "  --expect-rename-rate X     fail below X uops renamed per cycle\n"
         "  --expect-map-reads X       fail above X map reads per trace uop\n"
         "  --expect-repair-latency X  fail above X cycles per repair, or without repairs\n"
         "  --expect-no-decode         fail when a decode group is taken in the window\n"
         "  --expect-occupancy X       fail below X scheduler entries held on average in the window\n"
         "  --expect-rows0 N           fail unless thread 0 holds N ROB rows at once in the window\n"
         "  --expect-commits1 N        fail when thread 1 commits fewer than N uops in the window\n"
         "  --expect-comparators X     fail at or above X percent of the wakeup comparators enabled\n"
         "  --expect-shadow-dispatch   fail unless a memory uop is dispatched in a missed load's shadow\n"
         "  --expect-shadow-broadcast  fail unless a cancel kills a multiply or FPU result reserved past it\n"
         "  --expect-replay-branch     fail unless a replayed trace branch mispredicts at the minimum latency\n"
         "  --expect-demotion          fail unless a thread is demoted by the replay throttle\n"
         "  --min-cycles N             fail when the run is shorter than N cycles\n"
         "  --log-front-end      print every trace request, response, install notice and flush\n"
         "  --quiet              print only failures and the summary\n"
         "  --repair-probe       hold each sampled mispredict until the counters around it can be read\n"
         "  --min-repair-samples N     fail with fewer than N trace-exit repairs sampled\n"
         "  --expect-other-rate X      fail when the other thread keeps less than X of its rename rate\n"
         "  --pair-resolutions   hold a mispredict until the other thread has one to present with it\n"
         "  --older-mid-walk     present a mispredict of an older branch while its thread's walk runs\n"
         "  --asid-switch        give a thread a new address-space context at each sfence.vma\n"
         "  --expect-corner NAME fail when the corner case NAME was never reached\n"
         "  --expect-event NAME  fail when the checkers never counted the event NAME\n"
         "  --fail-on-event NAME fail when the checkers counted the event NAME\n";
}

// Per-thread miss rates default to --l1miss, and conflicts come with misses
void resolve_load_rates(Options &o) {
  for (double &miss : o.l1miss_thread) {
    if (miss < 0.0) miss = o.l1miss;
  }
  bool misses = o.l1miss_thread[0] > 0.0 || o.l1miss_thread[1] > 0.0;
  if (o.bank_conflict < 0.0) o.bank_conflict = misses ? 0.02 : 0.0;
}

namespace {
Options with_load_rates(Options o) {
  resolve_load_rates(o);
  return o;
}
}  // namespace

bool parse_options(int argc, char **argv, Options &o, std::string &message) {
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+verilator", 0) == 0) continue;
    auto value = [&](const char *name) -> const char * {
      if (i + 1 >= argc) throw std::runtime_error(std::string(name) + " needs a value");
      return argv[++i];
    };
    try {
      if (a == "--t0") o.elf[0] = value("--t0");
      else if (a == "--t1") o.elf[1] = value("--t1");
      else if (a == "--spike") o.spike = true;
      else if (a == "--spike-binary") o.spike_binary = value("--spike-binary");
      else if (a == "--seed") o.seed = std::stoull(value("--seed"));
      else if (a == "--mispredict") o.mispredict = std::stod(value("--mispredict"));
      else if (a == "--l1miss") o.l1miss = std::stod(value("--l1miss"));
      else if (a == "--l1miss0") o.l1miss_thread[0] = std::stod(value("--l1miss0"));
      else if (a == "--l1miss1") o.l1miss_thread[1] = std::stod(value("--l1miss1"));
      else if (a == "--bank-conflict") o.bank_conflict = std::stod(value("--bank-conflict"));
      else if (a == "--replay-threshold") o.replay_threshold = std::stoll(value("--replay-threshold"));
      else if (a == "--replay-window") o.replay_window = std::stoll(value("--replay-window"));
      else if (a == "--expect-shadow-dispatch") o.expect_shadow_dispatch = true;
      else if (a == "--expect-shadow-broadcast") o.expect_shadow_broadcast = true;
      else if (a == "--expect-replay-branch") o.expect_replay_branch = true;
      else if (a == "--expect-demotion") o.expect_demotion = true;
      else if (a == "--min-cycles") o.min_cycles = std::stoull(value("--min-cycles"));
      else if (a == "--stall") o.stall = std::stod(value("--stall"));
      else if (a == "--decode-only") o.decode_only = true;
      else if (a == "--trace-off") o.trace_off = true;
      else if (a == "--branchy") o.branchy = true;
      else if (a == "--expect-walks") o.expect_walks = true;
      else if (a == "--max-cycles") o.max_cycles = std::stoull(value("--max-cycles"));
      else if (a == "--watchdog") o.watchdog = std::stoull(value("--watchdog"));
      else if (a == "--reset-at") o.reset_at = std::stoull(value("--reset-at"));
      else if (a == "--preset-at") o.preset_at = std::stoull(value("--preset-at"));
      else if (a == "--reset-cycles") o.reset_cycles = std::stoul(value("--reset-cycles"));
      else if (a == "--decode-delay") o.decode_delay = std::stoul(value("--decode-delay"));
      else if (a == "--divide-latency") o.divide_latency = std::stoul(value("--divide-latency"));
      else if (a == "--complete-before-wake") o.complete_before_wake = std::stod(value("--complete-before-wake"));
      else if (a == "--trace-off-idle") o.trace_off_idle = std::stoul(value("--trace-off-idle"));
      else if (a == "--measure-from") o.measure_from = std::stoull(value("--measure-from"));
      else if (a == "--measure-cycles") o.measure_cycles = std::stoull(value("--measure-cycles"));
      else if (a == "--rob-cap0") o.rob_cap0 = std::stoul(value("--rob-cap0"));
      else if (a == "--sched-cap0") o.sched_cap0 = std::stoul(value("--sched-cap0"));
      else if (a == "--expect-rename-rate") o.expect_rename_rate = std::stod(value("--expect-rename-rate"));
      else if (a == "--expect-map-reads") o.expect_map_reads = std::stod(value("--expect-map-reads"));
      else if (a == "--expect-repair-latency") o.expect_repair_latency = std::stod(value("--expect-repair-latency"));
      else if (a == "--expect-no-decode") o.expect_no_decode = true;
      else if (a == "--expect-occupancy") o.expect_occupancy = std::stod(value("--expect-occupancy"));
      else if (a == "--expect-rows0") o.expect_rows0 = std::stoul(value("--expect-rows0"));
      else if (a == "--expect-commits1") o.expect_commits1 = std::stoull(value("--expect-commits1"));
      else if (a == "--expect-comparators") o.expect_comparators = std::stod(value("--expect-comparators"));
      else if (a == "--quiet") o.quiet = true;
      else if (a == "--log-front-end") o.log_front_end = true;
      else if (a == "--repair-probe") o.repair_probe = true;
      else if (a == "--min-repair-samples") o.min_repair_samples = std::stoul(value("--min-repair-samples"));
      else if (a == "--expect-other-rate") o.expect_other_rate = std::stod(value("--expect-other-rate"));
      else if (a == "--pair-resolutions") o.pair_resolutions = true;
      else if (a == "--older-mid-walk") o.older_mid_walk = true;
      else if (a == "--asid-switch") o.asid_switch = true;
      else if (a == "--expect-corner") o.expect_corners.push_back(value("--expect-corner"));
      else if (a == "--expect-event") o.expect_events.push_back(value("--expect-event"));
      else if (a == "--fail-on-event") o.fail_on_events.push_back(value("--fail-on-event"));
      else {
        message = "unknown option " + a;
        return false;
      }
    } catch (const std::exception &e) {
      message = std::string("bad value for ") + a + ": " + e.what();
      return false;
    }
  }
  if (o.elf[0].empty() && o.elf[1].empty()) {
    message = "no program given";
    return false;
  }
  auto rate = [](double p) { return p >= 0.0 && p <= 1.0; };
  resolve_load_rates(o);
  bool rates = rate(o.mispredict) && rate(o.l1miss) && rate(o.stall) && rate(o.bank_conflict) &&
               rate(o.complete_before_wake);
  for (double miss : o.l1miss_thread) rates &= rate(miss) && rate(miss + o.bank_conflict);
  if (!rates) {
    message = "rates lie between 0 and 1, and a miss and a conflict rate together too";
    return false;
  }
  if (o.replay_threshold > 0xffff || o.replay_window > 0xffff) {
    message = "the replay threshold and window are 16-bit fields";
    return false;
  }
  if (o.trace_off_idle && (o.trace_off || o.decode_only)) {
    message = "--trace-off-idle needs the trace path on at the start";
    return false;
  }
  if (o.reset_cycles == 0) o.reset_cycles = 1;
  if (o.decode_delay == 0) o.decode_delay = 1;
  return true;
}

// ---------------------------------------------------------------------------
// Construction
// ---------------------------------------------------------------------------

Neighborhood::Neighborhood(Engine &engine, const Options &options)
    : engine_(engine),
      options_(with_load_rates(options)),
      random_(options.seed),
      lsq_(options.seed, options_.l1miss_thread, options_.bank_conflict) {
  trace_ports_ = engine.has_trace_ports();
  use_traces_ = trace_ports_ && !options.decode_only && !options.trace_off;
  tag_owner_.fill(0);
  mapped_count_.fill(0);
  recovery_ = std::make_unique<Recovery>();
}

Neighborhood::Check &Neighborhood::check(const std::string &name) {
  for (Check &c : checks_) {
    if (c.name == name) return c;
  }
  checks_.push_back(Check{name, false});
  return checks_.back();
}

void Neighborhood::fail(int thread, const char *format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (thread >= 0 && threads_[thread].active) {
    check("thread " + std::to_string(thread) + " " + threads_[thread].name).failed = true;
  } else if (thread != NoCheck) {
    check("port rules").failed = true;
  }
  errors_++;
  if (errors_ <= options_.max_errors) {
    std::printf("ERROR cycle %" PRIu64 ": %s%s%s\n", cycle_, thread >= 0 ? "thread " : "",
                thread >= 0 ? (std::to_string(thread) + ": ").c_str() : "", text);
  } else if (errors_ == options_.max_errors + 1) {
    std::printf("ERROR further errors are not printed\n");
  }
  if (errors_ >= 5 * options_.max_errors) {
    stop_ = true;
    stop_reason_ = "too many errors";
  }
}

void Neighborhood::note(const char *format, ...) {
  if (options_.quiet) return;
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
}

std::string Neighborhood::uop_text(const DynPtr &u) const {
  if (!u) return "(none)";
  char text[256];
  std::snprintf(text, sizeof(text), "#%" PRIu64 " pc %010" PRIx64 " %s%s age %s%u", u->position,
                u->path.uop.pc, describe(u->path.uop).c_str(), u->path.correct ? "" : " (wrong path)",
                u->age_known ? "" : "~", u->age);
  return text;
}

bool Neighborhood::all_done() const {
  for (const ThreadState &t : threads_) {
    if (t.active && !t.done) return false;
  }
  return true;
}

// ---------------------------------------------------------------------------
// Cycle loop
// ---------------------------------------------------------------------------

void Neighborhood::cycle() {
  PinsIn in;
  drive(in);
  engine_.drive(in);
  PinsOut out;
  engine_.sample(out);
  std::array<PortEvents, NumThreads> before{};
  count_port_events(before);
  observe(in, out);
  count_port_events(cycle_events_);
  for (unsigned k = 0; k < NumThreads; k++) {
    cycle_events_[k].commits -= before[k].commits;
    cycle_events_[k].lookups -= before[k].lookups;
    cycle_events_[k].hits -= before[k].hits;
  }
  track_throttle();
  engine_.clock_edge();
  cycle_++;
  track_repairs();
}

void Neighborhood::count_port_events(std::array<PortEvents, NumThreads> &events) const {
  for (unsigned k = 0; k < NumThreads; k++) {
    events[k].commits = threads_[k].commits;
    events[k].lookups = threads_[k].lookups;
    events[k].hits = threads_[k].hits;
  }
}

// ---------------------------------------------------------------------------
// Repair latency
// ---------------------------------------------------------------------------

// CntRepairs and CntRepairCycles of the thread are read in the resolution cycle
// and again RepairWindow cycles later. A sample counts when exactly one repair
// fell between the reads and the correct-path request of the resolution cycle
// was taken and hit, which is the condition of the target.
namespace {
constexpr uint64_t RepairWindow = 40;
}

void Neighborhood::start_repair_sample(unsigned thread, bool both) {
  if (options_.repair_probe) return;
  RepairSample &s = repair_samples_.emplace_back();
  s.thread = thread;
  s.resolution = cycle_;
  s.both = both;
  s.reads[0].address = DSC_COUNT_LO(thread, DSC_CNT_REPAIRS);
  s.reads[1].address = DSC_COUNT_LO(thread, DSC_CNT_REPAIR_CYCLES);
  apb_queue_.push_back(&s.reads[0]);
  apb_queue_.push_back(&s.reads[1]);
}

void Neighborhood::track_repairs() {
  for (RepairSample &s : repair_samples_) {
    if (s.second_reads || cycle_ < s.resolution + RepairWindow || repairs_closed_) continue;
    s.reads[2].address = DSC_COUNT_LO(s.thread, DSC_CNT_REPAIRS);
    s.reads[3].address = DSC_COUNT_LO(s.thread, DSC_CNT_REPAIR_CYCLES);
    apb_queue_.push_back(&s.reads[2]);
    apb_queue_.push_back(&s.reads[3]);
    s.second_reads = true;
  }
  while (!repair_samples_.empty()) {
    const RepairSample &s = repair_samples_.front();
    if (repairs_closed_ && !s.second_reads && s.reads[1].done) {
      repair_samples_.pop_front();
      continue;
    }
    if (!s.reads[3].done) break;
    uint32_t repairs = s.reads[2].read - s.reads[0].read;
    uint32_t cycles = s.reads[3].read - s.reads[1].read;
    if (repairs == 1 && s.request_taken && s.hit && !s.reads[0].error && !s.reads[3].error) {
      (s.both ? repair_latency_both_ : repair_latency_single_).push_back(cycles);
      if (options_.log_front_end) {
        std::printf("%8" PRIu64 " t%u repair latency %u\n", s.resolution, s.thread, cycles);
      }
    }
    repair_samples_.pop_front();
  }
}

// A stopped run holds the engine in rst_n, which keeps the registers and
// counters, so that no port waits for a report the harness no longer sends.
void Neighborhood::drive(PinsIn &in) {
  in.rst_n = rst_n_ && !stop_;
  in.presetn = presetn_;
  recovery_drive();
  drive_apb(in);
  if (!rst_n_ || stop_) return;
  drive_cluster(in);
  if (front_end_enabled_) drive_front_end(in);
}

void Neighborhood::observe(const PinsIn &in, const PinsOut &out) {
  observe_apb(out);
  if (!presetn_ && (out.pready || out.prdata != 0 || out.pslverr)) {
    fail(-1, "APB outputs not idle while presetn is low (pready %d prdata %08x pslverr %d)", out.pready,
         out.prdata, out.pslverr);
  }
  if (!rst_n_) {
    check_reset_outputs(out);
    return;
  }
  if (stop_) return;

  if (expect_taken_after_reset_) {
    expect_taken_after_reset_ = false;
    Check &c = check("first access after rst_n");
    bool readies = true;
    for (int k = 0; k < NumThreads; k++) {
      readies &= out.dec_ready[k];
      if (use_traces_) readies &= out.treq_ready[k];
    }
    if (!readies) {
      c.failed = true;
      fail(-1, "request and decode readies not all high in the first cycle after rst_n");
    }
    if (!presented_request_ && !presented_group_) {
      c.failed = true;
      fail(-1, "the harness had no transfer to present in the first cycle after rst_n");
    }
  }

  // Order inside a cycle: issues read the register file before this cycle's
  // broadcasts land, commits precede the trap and the flushes they cause.
  for (int p = 0; p < NumIssuePorts; p++) {
    if (out.iss_valid[p]) issue(out.iss[p], p);
  }
  apply_prf_writes();
  observe_poison(out.poison_clear, out.poison_cancel, in);
  observe_front_end(in, out);
  observe_fill(out);
  observe_lsq(out);
  observe_commit(out);
  recovery_before_flush(out);
  observe_trap_and_flush(in, out);
  measure_window(in, out);
  track_trace_toggle(out);
  recovery_observe(in, out);

  for (ThreadState &t : threads_) {
    if (!t.active || t.done || !front_end_enabled_ || stop_) continue;
    if (cycle_ - t.last_commit_cycle > options_.watchdog) {
      fail(t.thread, "no commit for %" PRIu64 " cycles (hang), %zu uops in flight, oldest %s, %zu blocks (first %d), "
                     "treq_ready %d dec_ready %d",
           options_.watchdog, t.flight.size(), t.flight.empty() ? "(none)" : uop_text(t.flight.front()).c_str(),
           t.blocks.size(), t.blocks.empty() ? -1 : static_cast<int>(t.blocks.front().state),
           trace_ports_ ? out.treq_ready[t.thread] : -1, out.dec_ready[t.thread]);
      stop_ = true;
      stop_reason_ = "watchdog";
    }
  }
}

// ---------------------------------------------------------------------------
// Resets
// ---------------------------------------------------------------------------

void Neighborhood::check_reset_outputs(const PinsOut &out) {
  Check &c = check("outputs during rst_n");
  std::string bad;
  auto flag = [&](bool wrong, const char *name) {
    if (wrong) bad += std::string(bad.empty() ? "" : ", ") + name;
  };
  for (int k = 0; k < NumThreads; k++) {
    flag(out.dec_ready[k], k ? "dec_ready[1]" : "dec_ready[0]");
    flag(!out.flush_valid[k] || !out.flush_all[k], k ? "flush of thread 1" : "flush of thread 0");
    if (trace_ports_) flag(out.treq_ready[k], k ? "treq_ready[1]" : "treq_ready[0]");
  }
  bool issue = false;
  bool commit = false;
  bool lsq = false;
  for (bool v : out.iss_valid) issue |= v;
  for (bool v : out.commit_valid) commit |= v;
  for (bool v : out.lsq_alloc_valid) lsq |= v;
  flag(issue, "iss_valid");
  flag(commit, "commit_valid");
  flag(lsq, "lsq_alloc_valid");
  flag(out.trap_valid, "trap_valid");
  flag(out.tresp_valid, "tresp_valid");
  flag(out.fill_valid, "fill_valid");
  flag(out.poison_clear || out.poison_cancel, "poison masks");
  if (!bad.empty() && !c.failed) {
    c.failed = true;
    fail(-1, "while rst_n is low every ready and valid must be low and both threads must show a full flush (%s)",
         bad.c_str());
  }
}

void Neighborhood::reset_neighborhood() {
  for (ThreadState &t : threads_) {
    if (t.active) squash_all(t);
    t.expect_full_flush = false;
    t.last_mispredict.reset();
    t.last_mispredict_cycle = UINT64_MAX;
    t.prior_mispredict.reset();
    t.prior_mispredict_cycle = UINT64_MAX;
    t.last_commit_cycle = cycle_;
    if (t.active) restart_thread(t);

    // The engine's maps restart from the reset mapping, so the register file
    // takes the committed values under those tags.
    unsigned int_base = t.thread * IntTagsPerThread;
    unsigned fp_base = t.thread * FpTagsPerThread;
    for (unsigned r = 1; r < 32; r++) {
      t.arch_map[r - 1] = Ptag{false, int_base + r - 1};
      prf_[int_base + r - 1] = t.arch_x[r];
    }
    for (unsigned r = 0; r < 32; r++) {
      t.arch_map[31 + r] = Ptag{true, fp_base + r};
      prf_[NumIntTags + fp_base + r] = t.arch_f[r];
    }
  }
  prf_written_.fill(0);
  tag_owner_.fill(0);
  mapped_count_.fill(0);
  for (ThreadState &t : threads_) {
    for (const Ptag &tag : t.arch_map) mapped_count_[tag.index()]++;
  }
  prf_writes_.clear();
  installed_.clear();
  invalidated_.clear();
  recovery_reset();
  for (auto &lane : fixed_lane_) lane.clear();
  for (auto &lane : load_outcome_) lane.clear();
  late_wakes_.clear();
  last_wake_.fill(nullptr);
  late_completions_.clear();
  lsq_completions_.clear();
  for (auto &queue : resolutions_) queue.clear();
  for (ExecPtr &e : executing_) e->live = false;
  executing_.clear();
  presented_resolution_.fill(nullptr);
  presented_completions_.clear();
  reset_replay();
  request_pending_ = false;
}

// ---------------------------------------------------------------------------
// APB
// ---------------------------------------------------------------------------

void Neighborhood::drive_apb(PinsIn &in) {
  apb_access_ = false;
  if (apb_queue_.empty()) return;
  ApbOp *op = apb_queue_.front();
  in.psel = true;
  in.pwrite = op->write;
  in.paddr = op->address;
  in.pwdata = op->data;
  if (!op->started) {
    op->started = true;
    in.penable = false;
  } else {
    in.penable = true;
    apb_access_ = true;
  }
}

void Neighborhood::observe_apb(const PinsOut &out) {
  if (!apb_access_ || apb_queue_.empty()) return;
  if (!out.pready) return;
  ApbOp *op = apb_queue_.front();
  op->done = true;
  op->read = out.prdata;
  op->error = out.pslverr;
  op->cycle = cycle_;
  apb_queue_.pop_front();
}

uint32_t Neighborhood::apb_read(uint32_t address, bool *error) {
  ApbOp op;
  op.address = address;
  apb_queue_.push_back(&op);
  for (int i = 0; i < 32 && !op.done; i++) cycle();
  if (!op.done) {
    apb_queue_.erase(std::remove(apb_queue_.begin(), apb_queue_.end(), &op), apb_queue_.end());
    check("APB registers").failed = true;
    fail(-1, "APB read of %03x never completed (pready low)", address);
    return 0;
  }
  if (error) *error = op.error;
  return op.read;
}

void Neighborhood::apb_write(uint32_t address, uint32_t data) {
  ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  apb_queue_.push_back(&op);
  for (int i = 0; i < 32 && !op.done; i++) cycle();
  if (!op.done) {
    apb_queue_.erase(std::remove(apb_queue_.begin(), apb_queue_.end(), &op), apb_queue_.end());
    check("APB registers").failed = true;
    fail(-1, "APB write of %03x never completed (pready low)", address);
  }
}

// ---------------------------------------------------------------------------
// Trace path turned off with both decode enables low
// ---------------------------------------------------------------------------

// RegCtrl is written without TRACE_EN once both enables are low, then with it
// again after TraceOffCycles. From the cycle after the first write's access
// phase through the access phase of the second, both decode enables must be
// high and no trace request may be taken.
namespace {
constexpr uint64_t TraceOffCycles = 16;
constexpr uint64_t TraceToggleGap = 600;
}  // namespace

void Neighborhood::track_trace_toggle(const PinsOut &out) {
  if (!options_.trace_off_idle || !trace_ports_) return;
  TraceToggle &g = toggle_;
  bool both_low = !out.dec_enable[0] && !out.dec_enable[1];
  auto check_off = [&]() {
    if (out.dec_enable[0] && out.dec_enable[1] && !out.treq_ready[0] && !out.treq_ready[1]) return;
    g.late_cycles++;
    fail(NoCheck, "cycle a+%" PRIu64 " of the trace path turned off in access phase a = %" PRIu64
                  ": dec_enable %u and treq_ready %u, expected 3 and 0",
         cycle_ - g.off_cycle, g.off_cycle, out.dec_enable[0] + 2u * out.dec_enable[1],
         out.treq_ready[0] + 2u * out.treq_ready[1]);
  };

  switch (g.state) {
    case ToggleState::Idle:
      if (g.writes < options_.trace_off_idle && cycle_ >= g.next_from && both_low) {
        g.off = ApbOp{};
        g.off.write = true;
        g.off.address = DSC_REG_CTRL;
        g.off.data = DSC_CTRL_RESET & ~DSC_CTRL_TRACE_EN;
        apb_queue_.push_back(&g.off);
        g.state = ToggleState::TurningOff;
      }
      break;
    case ToggleState::TurningOff:
      if (!g.off.done) break;
      g.off_cycle = cycle_;
      g.writes++;
      if (both_low) g.events++;
      note("trace path turned off in cycle %" PRIu64 " with dec_enable %u\n", cycle_,
           out.dec_enable[0] + 2u * out.dec_enable[1]);
      g.state = ToggleState::Off;
      break;
    case ToggleState::Off:
      check_off();
      if (cycle_ >= g.off_cycle + TraceOffCycles) {
        g.on = ApbOp{};
        g.on.write = true;
        g.on.address = DSC_REG_CTRL;
        g.on.data = DSC_CTRL_RESET;
        apb_queue_.push_back(&g.on);
        g.state = ToggleState::TurningOn;
      }
      break;
    case ToggleState::TurningOn:
      check_off();
      if (g.on.done) {
        g.next_from = cycle_ + TraceToggleGap;
        g.state = ToggleState::Idle;
      }
      break;
  }
}

void Neighborhood::report_trace_toggle() {
  if (!options_.trace_off_idle || !trace_ports_) return;
  std::printf("Trace path turned off %u times, %u of them with both decode enables low, %u cycles with an enable "
              "low or a request ready while off\n",
              toggle_.writes, toggle_.events, toggle_.late_cycles);
  Check &c = check("decode enables with the trace path off");
  if (toggle_.late_cycles) c.failed = true;
  if (toggle_.events == 0) {
    c.failed = true;
    std::printf("ERROR the trace path was never turned off with both decode enables low\n");
  }
}

uint64_t Neighborhood::read_counter(unsigned thread, unsigned index) {
  uint64_t low = apb_read(DSC_COUNT_LO(thread, index));
  uint64_t high = apb_read(DSC_COUNT_HI(thread, index));
  return (high << 32) | low;
}

// ---------------------------------------------------------------------------
// Run
// ---------------------------------------------------------------------------

int Neighborhood::run() {
  try {
    load_programs();
  } catch (const std::exception &e) {
    std::printf("ERROR %s\n", e.what());
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  // Power-on reset of both domains
  rst_n_ = false;
  presetn_ = false;
  reset_neighborhood();
  for (unsigned i = 0; i < options_.reset_cycles + 1; i++) cycle();
  rst_n_ = true;
  presetn_ = true;

  // Identification and setup, front end held
  Check &regs = check("APB registers");
  bool error = false;
  uint32_t id = apb_read(DSC_REG_ID, &error);
  if (id != DSC_ID_VALUE || error) {
    regs.failed = true;
    fail(-1, "RegId reads %08x (error %d), expected %08x", id, error, DSC_ID_VALUE);
  }
  uint32_t config = apb_read(DSC_REG_CONFIG);
  if ((config & DSC_CONFIG_TRACE) != (trace_ports_ ? DSC_CONFIG_TRACE : 0u)) {
    regs.failed = true;
    fail(-1, "RegConfig reads %08x, trace bit does not match the build", config);
  }
  uint32_t ctrl = apb_read(DSC_REG_CTRL);
  uint32_t ctrl_reset = trace_ports_ ? DSC_CTRL_RESET : (DSC_CTRL_RESET & ~DSC_CTRL_TRACE_EN);
  if (ctrl != ctrl_reset) {
    regs.failed = true;
    fail(-1, "RegCtrl reads %08x after reset, expected %08x", ctrl, ctrl_reset);
  }
  apb_read(0x008, &error);
  if (!error) {
    regs.failed = true;
    fail(-1, "read of unmapped offset 0x008 gave no pslverr");
  }
  apb_write(DSC_REG_DECODE_HYST, 9);
  if (apb_read(DSC_REG_DECODE_HYST) != 9) {
    regs.failed = true;
    fail(-1, "RegDecodeHyst does not keep a written 9");
  }
  if (options_.trace_off_idle) apb_write(DSC_REG_DECODE_HYST, DSC_DECODE_HYST_RESET);
  if (options_.decode_only || options_.trace_off) {
    uint32_t value = DSC_CTRL_RESET & ~DSC_CTRL_TRACE_EN;
    apb_write(DSC_REG_CTRL, value);
    trace_disabled_ = true;
    if (apb_read(DSC_REG_CTRL) != value) {
      regs.failed = true;
      fail(-1, "RegCtrl does not keep a written %08x", value);
    }
  }
  if (options_.rob_cap0) apb_write(DSC_REG_ROB_CAP0, options_.rob_cap0);
  if (options_.sched_cap0) apb_write(DSC_REG_SCHED_CAP0, options_.sched_cap0);
  if (options_.replay_threshold >= 0 || options_.replay_window >= 0) {
    unsigned threshold = options_.replay_threshold >= 0 ? options_.replay_threshold : DSC_REPLAY_THR_RESET;
    unsigned window = options_.replay_window >= 0 ? options_.replay_window : DSC_REPLAY_WIN_RESET;
    apb_write(DSC_REG_REPLAY_THR, threshold);
    apb_write(DSC_REG_REPLAY_WIN, window);
    throttle_write(threshold, window);
  }
  apb_write(DSC_REG_COUNT_CTRL, DSC_COUNT_CTRL_CLEAR);
  for (ThreadState &t : threads_) t.last_commit_cycle = cycle_;
  front_end_enabled_ = true;
  if (options_.measure_cycles == 0) open_window();
  uint64_t start = cycle_;
  note("Run starts at cycle %" PRIu64 "\n", start);

  ApbOp preset_probe;
  uint64_t preset_probe_release = 0;
  uint64_t reset_end = 0;
  uint64_t preset_end = 0;

  while (!stop_ && !all_done()) {
    uint64_t run_cycle = cycle_ - start;
    if (run_cycle >= options_.max_cycles) {
      stop_ = true;
      stop_reason_ = "cycle limit";
      fail(-1, "cycle limit of %" PRIu64 " reached", options_.max_cycles);
      break;
    }

    // rst_n alone in mid-traffic
    if (options_.reset_at && run_cycle == options_.reset_at) {
      note("rst_n asserted at cycle %" PRIu64 "\n", cycle_);
      rst_n_ = false;
      rst_pulsed_ = true;
      reset_end = cycle_ + options_.reset_cycles;
      // A request taken in the last cycle is squashed by rst_n before its lookup
      for (unsigned k = 0; k < NumThreads; k++) {
        uncounted_events_[k].lookups += cycle_events_[k].lookups;
      }
      reset_neighborhood();
      check("rst_n alone in mid-traffic");
    }
    if (!rst_n_ && reset_end && cycle_ == reset_end) {
      rst_n_ = true;
      reset_end = 0;
      reset_neighborhood();
      expect_taken_after_reset_ = true;
      check("first access after rst_n");
    }

    // presetn alone in mid-traffic, with an access waiting across its end
    if (options_.preset_at && run_cycle == options_.preset_at) {
      note("presetn asserted at cycle %" PRIu64 "\n", cycle_);
      presetn_ = false;
      presetn_pulsed_ = true;
      preset_end = cycle_ + options_.reset_cycles;
      throttle_write(DSC_REPLAY_THR_RESET, DSC_REPLAY_WIN_RESET);
      preset_probe.address = DSC_REG_DECODE_HYST;
      apb_queue_.push_back(&preset_probe);
      check("presetn alone in mid-traffic");
    }
    if (!presetn_ && preset_end && cycle_ == preset_end) {
      presetn_ = true;
      preset_end = 0;
      preset_probe_release = cycle_;
    }
    if (preset_probe_release && preset_probe.done) {
      Check &c = check("first access after presetn");
      if (preset_probe.read != DSC_DECODE_HYST_RESET) {
        c.failed = true;
        fail(-1, "read waiting across presetn returned %u, expected the reset value %u", preset_probe.read,
             DSC_DECODE_HYST_RESET);
      }
      preset_probe_release = 0;
    }

    // measurement window
    if (options_.measure_cycles && run_cycle == options_.measure_from) {
      window_clear_.write = true;
      window_clear_.address = DSC_REG_COUNT_CTRL;
      window_clear_.data = DSC_COUNT_CTRL_CLEAR;
      apb_queue_.push_back(&window_clear_);
    }
    if (options_.measure_cycles && run_cycle == options_.measure_from + options_.measure_cycles) {
      window_freeze_.write = true;
      window_freeze_.address = DSC_REG_COUNT_CTRL;
      window_freeze_.data = DSC_COUNT_CTRL_FREEZE;
      apb_queue_.push_back(&window_freeze_);
    }

    cycle();
  }

  // Let queued register accesses finish before the counters are read
  if (options_.measure_cycles == 0) close_window();
  repairs_closed_ = true;
  for (int i = 0; i < 64 && !apb_queue_.empty(); i++) cycle();
  if (!apb_queue_.empty()) {
    fail(-1, "APB accesses still waiting at the end of the run");
    apb_queue_.clear();
  }
  if (preset_probe_release) {
    check("first access after presetn").failed = true;
    fail(-1, "read waiting across presetn never completed");
  }
  if (options_.preset_at && !presetn_pulsed_) {
    check("presetn alone in mid-traffic").failed = true;
    fail(-1, "the run ended before presetn was asserted at cycle %" PRIu64, options_.preset_at);
  }
  if (options_.reset_at && !rst_pulsed_) {
    check("rst_n alone in mid-traffic").failed = true;
    fail(-1, "the run ended before rst_n was asserted at cycle %" PRIu64, options_.reset_at);
  }

  front_end_enabled_ = false;
  uint64_t cycles = cycle_ - start;
  run_cycles_ = cycles;
  if (!stop_ || stop_reason_ != "too many errors") {
    report_counters();
    report_replays();
    report_checker_events();
    report_late_wakes();
    report_trace_toggle();
  }

  // Thread results
  std::printf("Run of %" PRIu64 " cycles%s%s\n", cycles, stop_ ? ", stopped by " : "",
              stop_ ? stop_reason_.c_str() : "");
  if (lsq_.misses()) {
    std::printf("  load misses %.3f and %.3f, bank conflicts %.3f\n", options_.l1miss_thread[0],
                options_.l1miss_thread[1], options_.bank_conflict);
  }
  for (ThreadState &t : threads_) {
    if (!t.active) continue;
    Check &c = check("thread " + std::to_string(t.thread) + " " + t.name);
    if (!t.done) {
      c.failed = true;
      if (!stop_) fail(t.thread, "program did not finish");
    } else if (t.exit_value != 1) {
      c.failed = true;
      std::printf("ERROR thread %u: %s exits with code %" PRIu64 "\n", t.thread, t.name.c_str(), t.exit_value >> 1);
    }
    if (options_.spike && t.done && t.spike_cursor != t.program->spike().records().size()) {
      c.failed = true;
      std::printf("ERROR thread %u: %zu of %zu simulator records committed\n", t.thread, t.spike_cursor,
                  t.program->spike().records().size());
    }
    std::printf("  thread %u %-16s commits %8" PRIu64 "  uops delivered %8" PRIu64 "  lookups %7" PRIu64
                "  hits %7" PRIu64 "  installs %6" PRIu64 "  groups %7" PRIu64 "  wrong paths %6" PRIu64 "  traps %4" PRIu64 "\n",
                t.thread, t.name.c_str(), t.commits, t.uops_delivered, t.lookups, t.hits, t.installs, t.groups,
                t.mispredicts_injected, t.traps);
  }
  std::printf("  reference model sees issued tags, committed maps and squashes; it cannot see the free lists,\n"
              "  allocation before issue, or the release of squashed tags\n");

  engine_.finish();
  if (engine_.assertion_failures() > 0) {
    check("design assertions").failed = true;
    std::printf("ERROR %d assertion failures in the design\n", engine_.assertion_failures());
  } else {
    check("design assertions");
  }

  unsigned passed = 0;
  unsigned failed = 0;
  for (const Check &c : checks_) {
    std::printf("%s %s\n", c.failed ? "FAIL" : "PASS", c.name.c_str());
    (c.failed ? failed : passed)++;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace dsc
