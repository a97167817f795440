// =============================================================================
// top_main.cpp : Verilator model of dsc_top inside the neighborhood
// =============================================================================

#include <cstdio>
#include <memory>
#include <string>
#include <type_traits>

#include "Vdsc_top.h"
#include "neighborhood.h"
#include "verilated.h"

namespace {

using namespace dsc;

// ---------------------------------------------------------------------------
// Signals as 32-bit words
// ---------------------------------------------------------------------------

template <typename T>
void put(T &signal, const uint32_t *words) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t value = words[0];
    if (sizeof(T) > 4) value |= static_cast<uint64_t>(words[1]) << 32;
    signal = static_cast<T>(value);
  } else {
    for (size_t i = 0; i < sizeof(signal) / 4; i++) signal[i] = words[i];
  }
}

template <typename T>
void get(const T &signal, uint32_t *words) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t value = signal;
    words[0] = static_cast<uint32_t>(value);
    words[1] = static_cast<uint32_t>(value >> 32);
  } else {
    for (size_t i = 0; i < sizeof(signal) / 4; i++) words[i] = signal[i];
  }
}

template <typename T>
uint64_t get_value(const T &signal) {
  uint32_t words[4] = {0, 0, 0, 0};
  get(signal, words);
  return words[0] | (static_cast<uint64_t>(words[1]) << 32);
}

constexpr int MaxWords = 64;

class VerilatedEngine : public Engine {
 public:
  VerilatedEngine(int argc, char **argv) : context_(std::make_unique<VerilatedContext>()) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    top_ = std::make_unique<Vdsc_top>(context_.get());
  }

#ifdef DSC_LITE
  bool has_trace_ports() const override { return false; }
#else
  bool has_trace_ports() const override { return true; }
#endif

  void drive(const PinsIn &in) override {
    uint32_t w[MaxWords];
    Vdsc_top &t = *top_;
    t.rst_n = in.rst_n;
    t.presetn = in.presetn;
    t.psel = in.psel;
    t.penable = in.penable;
    t.pwrite = in.pwrite;
    t.paddr = in.paddr & 0xfff;
    t.pwdata = in.pwdata;

#ifndef DSC_LITE
    t.treq_valid = in.treq_valid;
    t.treq_thread = in.treq_thread;
    t.treq_pc = in.treq_pc & ((1ull << PcWidth) - 1);
    t.treq_dirs = in.treq_dirs & 7;
    t.treq_fetch_id = in.treq_fetch_id & 0xff;
    t.treq_ctx = in.treq_ctx.bits();
#endif

    unsigned valid = 0;
    unsigned start = 0;
    unsigned end = 0;
    uint32_t fetch = 0;
    std::fill(w, w + MaxWords, 0);
    for (int i = 0; i < DecodeWidth; i++) {
      valid |= static_cast<unsigned>(in.dec_valid[i]) << i;
      start |= static_cast<unsigned>(in.dec_block_start[i]) << i;
      end |= static_cast<unsigned>(in.dec_block_end[i]) << i;
      fetch |= (in.dec_fetch_id[i] & 0xff) << (8 * i);
      set_wide(w, UopWidth * i, UopWidth, pack_uop(in.dec_uop[i]));
    }
    t.dec_valid = valid;
    t.dec_thread = in.dec_thread;
    t.dec_ctx = in.dec_ctx.bits();
    put(t.dec_uop, w);
    t.dec_fetch_id = fetch;
    t.dec_block_start = start;
    t.dec_block_end = end;

    std::fill(w, w + MaxWords, 0);
    valid = 0;
    for (int i = 0; i < NumLateLanes; i++) {
      valid |= static_cast<unsigned>(in.late_valid[i]) << i;
      pack_late(w, LateWakeBits * i, in.late[i]);
    }
    t.late_valid = valid;
    put(t.late, w);

    std::fill(w, w + MaxWords, 0);
    valid = 0;
    for (int i = 0; i < NumCompLanes; i++) {
      valid |= static_cast<unsigned>(in.comp_valid[i]) << i;
      pack_completion(w, CompletionBits * i, in.comp[i]);
    }
    t.comp_valid = valid;
    put(t.comp, w);

    std::fill(w, w + MaxWords, 0);
    valid = 0;
    for (int i = 0; i < NumThreads; i++) {
      valid |= static_cast<unsigned>(in.res_valid[i]) << i;
      pack_resolution(w, ResolutionBits * i, in.res[i]);
    }
    t.res_valid = valid;
    put(t.res, w);

    valid = 0;
    unsigned outcome = 0;
    for (int i = 0; i < NumLoadPorts; i++) {
      valid |= static_cast<unsigned>(in.ld_resp_valid[i]) << i;
      outcome |= (in.ld_resp[i] & 3) << (2 * i);
    }
    t.ld_resp_valid = valid;
    t.ld_resp = outcome;

    unsigned loads = 0;
    unsigned stores = 0;
    for (int i = 0; i < NumThreads; i++) {
      loads |= (in.load_credit_return[i] & 3) << (2 * i);
      stores |= static_cast<unsigned>(in.store_credit_return[i]) << i;
    }
    t.lsq_load_credit_return = loads;
    t.lsq_store_credit_return = stores;
  }

  void sample(PinsOut &out) override {
    Vdsc_top &t = *top_;
    t.clk = 0;
    t.eval();
    uint32_t w[MaxWords];

    out.prdata = t.prdata;
    out.pready = t.pready;
    out.pslverr = t.pslverr;

#ifndef DSC_LITE
    for (int i = 0; i < NumThreads; i++) out.treq_ready[i] = (t.treq_ready >> i) & 1;
    out.tresp_valid = t.tresp_valid;
    out.tresp_thread = t.tresp_thread;
    out.tresp_hit = t.tresp_hit;
    out.tresp_branches = t.tresp_branches;
    out.tresp_indirect = t.tresp_indirect;
    out.tresp_count = t.tresp_count;
    out.tresp_next_pc = get_value(t.tresp_next_pc);
    out.tresp_fetch_id = t.tresp_fetch_id;
    out.fill_valid = t.fill_valid;
    out.fill_thread = t.fill_thread;
    out.fill_pc = get_value(t.fill_pc);
    uint32_t ctx = t.fill_ctx;
    out.fill_ctx = Ctx{((ctx >> 16) & 1) != 0, ctx & 0xffff};
    out.fill_branches = t.fill_branches;
    out.fill_dirs = t.fill_dirs;
    out.fill_count = t.fill_count;
    out.fill_next_pc = get_value(t.fill_next_pc);
#endif

    for (int i = 0; i < NumThreads; i++) {
      out.dec_ready[i] = (t.dec_ready >> i) & 1;
      out.dec_enable[i] = (t.dec_enable >> i) & 1;
    }

    get(t.iss, w);
    for (int p = 0; p < NumIssuePorts; p++) {
      out.iss_valid[p] = (t.iss_valid >> p) & 1;
      if (out.iss_valid[p]) out.iss[p] = unpack_issue(w, IssueBits * p);
    }
    out.poison_clear = t.poison_clear;
    out.poison_cancel = t.poison_cancel;

    get(t.lsq_alloc, w);
    for (int i = 0; i < BundleWidth; i++) {
      out.lsq_alloc_valid[i] = (t.lsq_alloc_valid >> i) & 1;
      if (out.lsq_alloc_valid[i]) out.lsq_alloc[i] = unpack_lsq_alloc(w, LsqAllocBits * i);
    }

    get(t.commit, w);
    out.commit_thread = t.commit_thread;
    for (int i = 0; i < CommitWidth; i++) {
      out.commit_valid[i] = (t.commit_valid >> i) & 1;
      if (out.commit_valid[i]) out.commit[i] = unpack_commit(w, CommitBits * i);
    }

    out.trap_valid = t.trap_valid;
    get(t.trap, w);
    out.trap = unpack_trap(w, 0);

    get(t.flush_pc, w);
    for (int i = 0; i < NumThreads; i++) {
      out.flush_valid[i] = (t.flush_valid >> i) & 1;
      out.flush_all[i] = (t.flush_all >> i) & 1;
      out.flush_age[i] = (t.flush_age >> (AgeWidth * i)) & AgeMask;
      out.flush_pc[i] = get_field(w, PcWidth * i, PcWidth);
    }
  }

  void clock_edge() override {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    if (context_->errorCount() > reported_errors_) {
      reported_errors_ = context_->errorCount();
      if (!assertion_noted_) {
        std::printf("ERROR assertion failed in the design (see the message above)\n");
        assertion_noted_ = true;
      }
    }
  }

  void finish() override {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
  }

  int assertion_failures() const override { return context_->errorCount(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdsc_top> top_;
  int reported_errors_ = 0;
  bool assertion_noted_ = false;
};

}  // namespace

int main(int argc, char **argv) {
  Options options;
  std::string message;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "--help") {
      std::fputs(usage_text(), stdout);
      return 0;
    }
  }
  if (!parse_options(argc, argv, options, message)) {
    std::fprintf(stderr, "%s\n%s", message.c_str(), usage_text());
    return 2;
  }
  VerilatedEngine engine(argc, argv);
  Neighborhood neighborhood(engine, options);
  return neighborhood.run();
}
