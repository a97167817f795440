// =============================================================================
// rv_iss.h : RV64GC machine-mode instruction-set model
// =============================================================================

#ifndef RV_ISS_H
#define RV_ISS_H

#include <array>
#include <cstdint>
#include <vector>

#include "rv_decode.h"
#include "rv_exec.h"
#include "sparse_memory.h"
#include "spike_log.h"

namespace dsc {

// ---------------------------------------------------------------------------
// CSR addresses
// ---------------------------------------------------------------------------

constexpr uint32_t CsrFflags   = 0x001;
constexpr uint32_t CsrFrm      = 0x002;
constexpr uint32_t CsrFcsr     = 0x003;
constexpr uint32_t CsrMstatus  = 0x300;
constexpr uint32_t CsrMisa     = 0x301;
constexpr uint32_t CsrMedeleg  = 0x302;
constexpr uint32_t CsrMideleg  = 0x303;
constexpr uint32_t CsrMie      = 0x304;
constexpr uint32_t CsrMtvec    = 0x305;
constexpr uint32_t CsrMscratch = 0x340;
constexpr uint32_t CsrMepc     = 0x341;
constexpr uint32_t CsrMcause   = 0x342;
constexpr uint32_t CsrMtval    = 0x343;
constexpr uint32_t CsrMip      = 0x344;
constexpr uint32_t CsrMcycle   = 0xb00;
constexpr uint32_t CsrMinstret = 0xb02;
constexpr uint32_t CsrCycle    = 0xc00;
constexpr uint32_t CsrInstret  = 0xc02;
constexpr uint32_t CsrMhartid  = 0xf14;

// One instruction, or the trap it took
struct IssStep {
  uint64_t pc = 0;
  Decoded decoded;
  ExecResult exec;

  bool trapped = false;
  unsigned cause = 0;
  uint64_t tval = 0;

  bool writes = false;
  bool fp = false;
  uint8_t reg = 0;
  uint64_t value = 0;

  bool load = false;
  bool store = false;
  uint64_t address = 0;
  uint64_t store_value = 0;

  bool fflags_changed = false;
  uint64_t next_pc = 0;
};

class Iss {
 public:
  Iss(SparseMemory &memory, uint64_t entry);

  void set_tohost(uint64_t address) { tohost_ = address; }

  IssStep step();

  bool halted() const { return halted_; }
  uint64_t exit_value() const { return exit_value_; }
  uint64_t instret() const { return instret_; }

  uint64_t pc() const { return pc_; }
  uint64_t x(unsigned n) const { return n == 0 ? 0 : x_[n]; }
  uint64_t f(unsigned n) const { return f_[n]; }
  unsigned fflags() const { return fflags_; }
  unsigned frm() const { return frm_; }
  uint64_t mstatus() const;

  // Operand values of a uop from the architectural state
  ExecInput operands(const Uop &uop, uint32_t raw) const;

 private:
  bool csr_read(uint32_t address, uint64_t &value) const;
  bool csr_write(uint32_t address, uint64_t value);
  void take_trap(IssStep &s, unsigned cause, uint64_t tval);
  void do_mret();
  bool fetch(uint64_t pc, uint32_t &bits) const;

  SparseMemory &memory_;
  uint64_t pc_;
  std::array<uint64_t, 32> x_{};
  std::array<uint64_t, 32> f_{};

  unsigned fflags_ = 0;
  unsigned frm_ = 0;
  uint64_t mstatus_;
  uint64_t mtvec_ = 0;
  uint64_t mepc_ = 0;
  uint64_t mcause_ = 0;
  uint64_t mtval_ = 0;
  uint64_t mscratch_ = 0;
  uint64_t mie_ = 0;
  uint64_t medeleg_ = 0;
  uint64_t mideleg_ = 0;
  uint64_t instret_ = 0;

  bool reservation_valid_ = false;
  uint64_t reservation_ = 0;

  uint64_t tohost_ = ~0ull;
  bool halted_ = false;
  uint64_t exit_value_ = 0;
};

// ---------------------------------------------------------------------------
// Lock-step check against the reference simulator's log
// ---------------------------------------------------------------------------

struct LockstepReport {
  bool passed = false;
  uint64_t instructions = 0;
  uint64_t traps = 0;
  uint64_t register_writes = 0;
  uint64_t fflags_checks = 0;
  std::string first_mismatch;
};

LockstepReport lockstep(Iss &iss, const SpikeTrace &trace, uint64_t step_limit);

}  // namespace dsc

#endif
