// =============================================================================
// engine_ports.h : engine top-level ports as C++ values
// =============================================================================

#ifndef ENGINE_PORTS_H
#define ENGINE_PORTS_H

#include <array>
#include <cstdint>

#include "dsc_uop.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Package sizes seen at the ports
// ---------------------------------------------------------------------------

constexpr int NumThreads     = 2;
constexpr int DecodeWidth    = 4;
constexpr int BundleWidth    = 6;
constexpr int CommitWidth    = 6;
constexpr int NumIssuePorts  = 9;
constexpr int NumLoadPorts   = 2;
constexpr int NumLateLanes   = 2;
constexpr int NumCompLanes   = 13;
constexpr int PoisonWidth    = 16;
constexpr int AgeWidth       = 9;
constexpr unsigned AgeMask   = (1u << AgeWidth) - 1;
constexpr int TraceMaxBranches = 3;
constexpr int TraceSlots     = 16;

constexpr int IntTagsPerThread = 128;
constexpr int FpTagsPerThread  = 96;
constexpr int NumIntTags       = 256;
constexpr int NumFpTags        = 192;
constexpr int NumTags          = NumIntTags + NumFpTags;

constexpr int RobCols      = 4;
constexpr int LoadCredits  = 24;
constexpr int StoreCredits = 16;

// Issue ports and completion lanes
constexpr int PortI0  = 0;
constexpr int PortI1  = 1;
constexpr int PortI2  = 2;
constexpr int PortI3  = 3;
constexpr int PortLd0 = 4;
constexpr int PortLd1 = 5;
constexpr int PortSt  = 6;
constexpr int PortFp0 = 7;
constexpr int PortFp1 = 8;
constexpr int LaneLate0 = 9;
constexpr int LaneLsq0  = 11;

// Fixed latencies from select
constexpr int LatAlu          = 1;
constexpr int LatMul          = 3;
constexpr int LatLoad         = 3;
constexpr int LatFpu          = 4;
constexpr int LoadOutcomeLat  = 5;
constexpr int CompleteMinLat  = 3;
constexpr int ResolveMinLat   = 4;
constexpr int LateWakeMinLat  = 7;
constexpr int CompLatFpu      = 4;
constexpr int CompLatLoad     = 6;

enum LoadOutcome : unsigned { LoadHit = 0, LoadMiss = 1, LoadConflict = 2 };

// ---------------------------------------------------------------------------
// Field values
// ---------------------------------------------------------------------------

struct Ptag {
  bool fp = false;
  unsigned idx = 0;

  unsigned index() const { return fp ? NumIntTags + idx : idx; }
  bool operator==(const Ptag &other) const { return fp == other.fp && idx == other.idx; }
  bool operator!=(const Ptag &other) const { return !(*this == other); }
};

struct PtagRef {
  bool valid = false;
  Ptag tag;
};

struct Ctx {
  bool virt = false;
  unsigned asid = 0;

  unsigned bits() const { return (static_cast<unsigned>(virt) << 16) | (asid & 0xffff); }
};

struct CkptRef {
  bool valid = false;
  unsigned id = 0;
  unsigned exit = 0;

  unsigned bits() const { return (static_cast<unsigned>(valid) << 6) | ((id & 15) << 2) | (exit & 3); }
  static CkptRef from(unsigned bits) { return CkptRef{((bits >> 6) & 1) != 0, (bits >> 2) & 15, bits & 3}; }
};

struct Issue {
  unsigned thread = 0;
  unsigned rob_id = 0;
  unsigned age = 0;
  Uop uop;
  unsigned fetch_id = 0;
  std::array<PtagRef, NumSrcs> src_tag{};
  PtagRef dst_tag;
  CkptRef ckpt;
  uint32_t poison = 0;
  bool load_bit_valid = false;
  unsigned load_bit = 0;
};

struct Completion {
  unsigned thread = 0;
  unsigned rob_id = 0;
  uint32_t poison = 0;
  bool exception = false;
  unsigned cause = 0;
  uint64_t tval = 0;
};

struct Resolution {
  unsigned rob_id = 0;
  unsigned age = 0;
  uint32_t poison = 0;
  CkptRef ckpt;
  bool mispredict = false;
  bool taken = false;
  uint64_t target = 0;
};

struct LateWake {
  unsigned thread = 0;
  Ptag tag;
  unsigned age = 0;
};

struct LsqAlloc {
  unsigned thread = 0;
  unsigned rob_id = 0;
  unsigned age = 0;
  bool store = false;
};

struct CommitLane {
  unsigned rob_id = 0;
  uint64_t pc = 0;
  AregRef dst;
  Ptag tag;
  bool store = false;
  bool load = false;
};

struct TrapReport {
  unsigned thread = 0;
  uint64_t pc = 0;
  unsigned cause = 0;
  uint64_t tval = 0;
};

// ---------------------------------------------------------------------------
// One cycle of pins
// ---------------------------------------------------------------------------

struct PinsIn {
  bool rst_n = false;
  bool presetn = false;

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;

  bool treq_valid = false;
  unsigned treq_thread = 0;
  uint64_t treq_pc = 0;
  unsigned treq_dirs = 0;
  unsigned treq_fetch_id = 0;
  Ctx treq_ctx;

  std::array<bool, DecodeWidth> dec_valid{};
  unsigned dec_thread = 0;
  Ctx dec_ctx;
  std::array<Uop, DecodeWidth> dec_uop{};
  std::array<unsigned, DecodeWidth> dec_fetch_id{};
  std::array<bool, DecodeWidth> dec_block_start{};
  std::array<bool, DecodeWidth> dec_block_end{};

  std::array<bool, NumLateLanes> late_valid{};
  std::array<LateWake, NumLateLanes> late{};

  std::array<bool, NumCompLanes> comp_valid{};
  std::array<Completion, NumCompLanes> comp{};

  std::array<bool, NumThreads> res_valid{};
  std::array<Resolution, NumThreads> res{};

  std::array<bool, NumLoadPorts> ld_resp_valid{};
  std::array<unsigned, NumLoadPorts> ld_resp{};

  std::array<unsigned, NumThreads> load_credit_return{};
  std::array<bool, NumThreads> store_credit_return{};
};

struct PinsOut {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;

  std::array<bool, NumThreads> treq_ready{};
  bool tresp_valid = false;
  unsigned tresp_thread = 0;
  bool tresp_hit = false;
  unsigned tresp_branches = 0;
  bool tresp_indirect = false;
  unsigned tresp_count = 0;
  uint64_t tresp_next_pc = 0;
  unsigned tresp_fetch_id = 0;

  bool fill_valid = false;
  unsigned fill_thread = 0;
  uint64_t fill_pc = 0;
  Ctx fill_ctx;
  unsigned fill_branches = 0;
  unsigned fill_dirs = 0;
  unsigned fill_count = 0;
  uint64_t fill_next_pc = 0;

  std::array<bool, NumThreads> dec_ready{};
  std::array<bool, NumThreads> dec_enable{};

  std::array<bool, NumIssuePorts> iss_valid{};
  std::array<Issue, NumIssuePorts> iss{};

  uint32_t poison_clear = 0;
  uint32_t poison_cancel = 0;

  std::array<bool, BundleWidth> lsq_alloc_valid{};
  std::array<LsqAlloc, BundleWidth> lsq_alloc{};

  std::array<bool, CommitWidth> commit_valid{};
  unsigned commit_thread = 0;
  std::array<CommitLane, CommitWidth> commit{};

  bool trap_valid = false;
  TrapReport trap;

  std::array<bool, NumThreads> flush_valid{};
  std::array<bool, NumThreads> flush_all{};
  std::array<unsigned, NumThreads> flush_age{};
  std::array<uint64_t, NumThreads> flush_pc{};
};

// The design behind the pins: the Verilator model, or a stand-in in the tests
class Engine {
 public:
  virtual ~Engine() = default;
  virtual bool has_trace_ports() const = 0;
  virtual void drive(const PinsIn &in) = 0;
  // Settles the outputs of the current cycle with the clock low
  virtual void sample(PinsOut &out) = 0;
  virtual void clock_edge() = 0;
  virtual void finish() {}
  virtual int assertion_failures() const { return 0; }
};

// ---------------------------------------------------------------------------
// Bit fields of packed ports
// ---------------------------------------------------------------------------

// words hold bits 31:0 in word 0, as Verilator lays out wide signals
uint64_t get_field(const uint32_t *words, int lsb, int width);
void set_field(uint32_t *words, int lsb, int width, uint64_t value);
u128 get_wide(const uint32_t *words, int lsb, int width);
void set_wide(uint32_t *words, int lsb, int width, u128 value);

// Packed widths, least significant element first in an array port
constexpr int IssueBits      = 196;
constexpr int CompletionBits = 96;
constexpr int ResolutionBits = 81;
constexpr int LateWakeBits   = 19;
constexpr int LsqAllocBits   = 19;
constexpr int CommitBits     = 65;
constexpr int TrapBits       = 110;

Issue unpack_issue(const uint32_t *words, int lsb);
void pack_issue(uint32_t *words, int lsb, const Issue &issue);
void pack_completion(uint32_t *words, int lsb, const Completion &c);
Completion unpack_completion(const uint32_t *words, int lsb);
void pack_resolution(uint32_t *words, int lsb, const Resolution &r);
Resolution unpack_resolution(const uint32_t *words, int lsb);
void pack_late(uint32_t *words, int lsb, const LateWake &w);
LateWake unpack_late(const uint32_t *words, int lsb);
LsqAlloc unpack_lsq_alloc(const uint32_t *words, int lsb);
void pack_lsq_alloc(uint32_t *words, int lsb, const LsqAlloc &a);
CommitLane unpack_commit(const uint32_t *words, int lsb);
void pack_commit(uint32_t *words, int lsb, const CommitLane &c);
TrapReport unpack_trap(const uint32_t *words, int lsb);
void pack_trap(uint32_t *words, int lsb, const TrapReport &t);

}  // namespace dsc

#endif
