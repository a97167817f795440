// =============================================================================
// rv_exec.h : execution units, shared by the ISS and the harness cluster
// =============================================================================

#ifndef RV_EXEC_H
#define RV_EXEC_H

#include <array>
#include <cstdint>

#include "dsc_uop.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Exception causes
// ---------------------------------------------------------------------------

constexpr unsigned CauseFetchFault      = 1;
constexpr unsigned CauseIllegal         = 2;
constexpr unsigned CauseBreakpoint      = 3;
constexpr unsigned CauseLoadMisaligned  = 4;
constexpr unsigned CauseLoadFault       = 5;
constexpr unsigned CauseStoreMisaligned = 6;
constexpr unsigned CauseStoreFault      = 7;
constexpr unsigned CauseEcallM          = 11;

struct ExecInput {
  std::array<uint64_t, NumSrcs> src{};  // x0 reads 0, FP registers as their 64-bit contents
  unsigned frm = 0;
  uint32_t raw = 0;                     // instruction bits, the tval of an illegal instruction
};

struct ExecResult {
  bool writes = false;
  uint64_t value = 0;
  unsigned fflags = 0;

  bool exception = false;
  unsigned cause = 0;
  uint64_t tval = 0;

  // control transfers
  bool taken = false;
  uint64_t target = 0;
  uint64_t next_pc = 0;
  bool mispredict = false;

  // memory: address generation and store data
  uint64_t address = 0;
  unsigned size = 0;
  uint64_t store_data = 0;
};

// Sign-extended PC of a uop, whose pc field holds 39 bits
uint64_t uop_pc(const Uop &uop);
unsigned uop_length(const Uop &uop);

// Every class but the data half of loads, AMOs and CSRs
ExecResult execute(const Uop &uop, const ExecInput &in);

// Loaded bytes to the register value (sign or zero extension, NaN boxing)
uint64_t load_value(const Uop &uop, uint64_t data);

// AMO: value written back to memory, and the register result from the old value
uint64_t amo_store_value(const Uop &uop, uint64_t old_value, uint64_t operand);
uint64_t amo_result(const Uop &uop, uint64_t old_value);
unsigned amo_function(const Uop &uop);

// CSR: whether the instruction writes, and the new value
struct CsrUpdate {
  bool write = false;
  uint64_t value = 0;
};
CsrUpdate csr_update(const Uop &uop, uint64_t old_value, uint64_t rs1_value);
uint32_t csr_address(const Uop &uop);

}  // namespace dsc

#endif
