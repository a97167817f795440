// =============================================================================
// dsc_uop.h : C++ mirror of the package's uop format
// =============================================================================

#ifndef DSC_UOP_H
#define DSC_UOP_H

#include <array>
#include <cstdint>
#include <string>

namespace dsc {

using u128 = unsigned __int128;

// ---------------------------------------------------------------------------
// Package widths
// ---------------------------------------------------------------------------

constexpr int PcWidth        = 39;
constexpr int FuWidth        = 4;
constexpr int OpWidth        = 8;
constexpr int NumSrcs        = 3;
constexpr int AregWidth      = 6;
constexpr int AregRefWidth   = AregWidth + 1;
constexpr int ImmValueWidth  = 20;
constexpr int UimmWidth      = ImmValueWidth + 1;
constexpr int UopWidth       = PcWidth + 1 + FuWidth + OpWidth + NumSrcs * AregRefWidth +
                               AregRefWidth + UimmWidth + 1;
constexpr int UopWords       = (UopWidth + 31) / 32;

static_assert(AregRefWidth == 7, "areg_ref_t is valid, fp, num[4:0]");
static_assert(UimmWidth == 21, "uimm_t is upper plus a 20-bit value");
static_assert(UopWidth == 102, "uop_t is 102 bits");

// Field positions, least significant bit of each, first field most significant
constexpr int UopPredTakenLsb = 0;
constexpr int UopImmLsb       = UopPredTakenLsb + 1;
constexpr int UopDstLsb       = UopImmLsb + UimmWidth;
constexpr int UopSrcLsb       = UopDstLsb + AregRefWidth;
constexpr int UopOpLsb        = UopSrcLsb + NumSrcs * AregRefWidth;
constexpr int UopFuLsb        = UopOpLsb + OpWidth;
constexpr int UopRvcLsb       = UopFuLsb + FuWidth;
constexpr int UopPcLsb        = UopRvcLsb + 1;

static_assert(UopPcLsb + PcWidth == UopWidth, "pc is the top field");

// ---------------------------------------------------------------------------
// Function classes
// ---------------------------------------------------------------------------

enum class Fu : uint8_t {
  Alu   = 0,
  Mul   = 1,
  Div   = 2,
  Br    = 3,
  Jal   = 4,
  Jalr  = 5,
  Load  = 6,
  Store = 7,
  Fpu   = 8,
  Fdiv  = 9,
  Csr   = 10,
  Sys   = 11,
  Amo   = 12
};

const char *fu_name(Fu fu);

// ---------------------------------------------------------------------------
// Operation codes
// ---------------------------------------------------------------------------

// FuAlu: function in bits 3:0, bit 4 word, bit 5 immediate operand
constexpr uint8_t AluAdd   = 0x0;
constexpr uint8_t AluSub   = 0x1;
constexpr uint8_t AluSll   = 0x2;
constexpr uint8_t AluSlt   = 0x3;
constexpr uint8_t AluSltu  = 0x4;
constexpr uint8_t AluXor   = 0x5;
constexpr uint8_t AluSrl   = 0x6;
constexpr uint8_t AluSra   = 0x7;
constexpr uint8_t AluOr    = 0x8;
constexpr uint8_t AluAnd   = 0x9;
constexpr uint8_t AluLui   = 0xa;
constexpr uint8_t AluAuipc = 0xb;
constexpr uint8_t AluFuncMask = 0x0f;
constexpr uint8_t AluWord  = 0x10;
constexpr uint8_t AluImm   = 0x20;

// An instruction the decoder refuses travels as an ALU uop that traps
constexpr uint8_t AluIllegal = 0xff;

// FuMul and FuDiv: function in bits 1:0, bit 4 word
constexpr uint8_t MulMul    = 0x0;
constexpr uint8_t MulMulh   = 0x1;
constexpr uint8_t MulMulhsu = 0x2;
constexpr uint8_t MulMulhu  = 0x3;
constexpr uint8_t DivDiv    = 0x0;
constexpr uint8_t DivDivu   = 0x1;
constexpr uint8_t DivRem    = 0x2;
constexpr uint8_t DivRemu   = 0x3;
constexpr uint8_t MulWord   = 0x10;

// FuBr: the branch funct3
constexpr uint8_t BrEq  = 0x0;
constexpr uint8_t BrNe  = 0x1;
constexpr uint8_t BrLt  = 0x4;
constexpr uint8_t BrGe  = 0x5;
constexpr uint8_t BrLtu = 0x6;
constexpr uint8_t BrGeu = 0x7;

// FuJal and FuJalr: hints for the return-address stack
constexpr uint8_t JumpLink   = 0x1;
constexpr uint8_t JumpReturn = 0x2;

// FuLoad and FuStore: the memory funct3, bit 3 for an FP register
constexpr uint8_t MemByte     = 0x0;
constexpr uint8_t MemHalf     = 0x1;
constexpr uint8_t MemWord     = 0x2;
constexpr uint8_t MemDouble   = 0x3;
constexpr uint8_t MemUnsigned = 0x4;
constexpr uint8_t MemFp       = 0x8;

// FuFpu and FuFdiv: function in bits 4:0, bit 7 double precision
constexpr uint8_t FpAdd      = 0;
constexpr uint8_t FpSub      = 1;
constexpr uint8_t FpMul      = 2;
constexpr uint8_t FpMin      = 3;
constexpr uint8_t FpMax      = 4;
constexpr uint8_t FpSgnj     = 5;
constexpr uint8_t FpSgnjn    = 6;
constexpr uint8_t FpSgnjx    = 7;
constexpr uint8_t FpEq       = 8;
constexpr uint8_t FpLt       = 9;
constexpr uint8_t FpLe       = 10;
constexpr uint8_t FpClass    = 11;
constexpr uint8_t FpMvToInt  = 12;
constexpr uint8_t FpMvFromInt = 13;
constexpr uint8_t FpCvtW     = 14;
constexpr uint8_t FpCvtWu    = 15;
constexpr uint8_t FpCvtL     = 16;
constexpr uint8_t FpCvtLu    = 17;
constexpr uint8_t FpCvtFromW = 18;
constexpr uint8_t FpCvtFromWu = 19;
constexpr uint8_t FpCvtFromL = 20;
constexpr uint8_t FpCvtFromLu = 21;
constexpr uint8_t FpCvtFp    = 22;
constexpr uint8_t FpMadd     = 24;
constexpr uint8_t FpMsub     = 25;
constexpr uint8_t FpNmsub    = 26;
constexpr uint8_t FpNmadd    = 27;
constexpr uint8_t FpDiv      = 0;
constexpr uint8_t FpSqrt     = 1;
constexpr uint8_t FpFuncMask = 0x1f;
constexpr uint8_t FpDouble   = 0x80;

// FuCsr: the CSR funct3; immediate holds zimm in bits 16:12 and the address in 11:0
constexpr uint8_t CsrRw  = 0x1;
constexpr uint8_t CsrRs  = 0x2;
constexpr uint8_t CsrRc  = 0x3;
constexpr uint8_t CsrRwi = 0x5;
constexpr uint8_t CsrRsi = 0x6;
constexpr uint8_t CsrRci = 0x7;

// FuSys: the package's operations
constexpr uint8_t SysFence     = 0;
constexpr uint8_t SysFenceI    = 1;
constexpr uint8_t SysSfenceVma = 2;
constexpr uint8_t SysEcall     = 3;
constexpr uint8_t SysEbreak    = 4;
constexpr uint8_t SysMret      = 5;
constexpr uint8_t SysWfi       = 6;
constexpr uint8_t SysSret      = 7;

// FuAmo: funct5 in bits 7:3, aq bit 2, rl bit 1, bit 0 double word
constexpr uint8_t AmoAdd  = 0x00;
constexpr uint8_t AmoSwap = 0x01;
constexpr uint8_t AmoLr   = 0x02;
constexpr uint8_t AmoSc   = 0x03;
constexpr uint8_t AmoXor  = 0x04;
constexpr uint8_t AmoOr   = 0x08;
constexpr uint8_t AmoAnd  = 0x0c;
constexpr uint8_t AmoMin  = 0x10;
constexpr uint8_t AmoMax  = 0x14;
constexpr uint8_t AmoMinu = 0x18;
constexpr uint8_t AmoMaxu = 0x1c;
constexpr uint8_t AmoFuncShift = 3;
constexpr uint8_t AmoAq   = 0x04;
constexpr uint8_t AmoRl   = 0x02;
constexpr uint8_t AmoDouble = 0x01;

// ---------------------------------------------------------------------------
// Fields
// ---------------------------------------------------------------------------

struct AregRef {
  bool valid = false;
  bool fp = false;
  uint8_t num = 0;

  static AregRef integer(unsigned n) { return AregRef{true, false, static_cast<uint8_t>(n)}; }
  static AregRef floating(unsigned n) { return AregRef{true, true, static_cast<uint8_t>(n)}; }
  bool operator==(const AregRef &other) const {
    return valid == other.valid && fp == other.fp && num == other.num;
  }
};

struct Uimm {
  bool upper = false;
  uint32_t value = 0;  // 20 bits

  static Uimm low(int64_t v) { return Uimm{false, static_cast<uint32_t>(v) & 0xfffffu}; }
  static Uimm high(int64_t v) { return Uimm{true, static_cast<uint32_t>(v) & 0xfffffu}; }
  // Branches and jal: the value counts halfwords
  static Uimm halfwords(int64_t offset) { return low(offset >> 1); }
  int64_t sext() const;
  int64_t operand() const;
  int64_t branch_offset() const { return sext() * 2; }
  bool operator==(const Uimm &other) const { return upper == other.upper && value == other.value; }
};

struct Uop {
  uint64_t pc = 0;
  bool rvc = false;
  Fu fu = Fu::Alu;
  uint8_t op = 0;
  std::array<AregRef, NumSrcs> src{};
  AregRef dst{};
  Uimm imm{};
  bool pred_taken = false;

  bool operator==(const Uop &other) const {
    return pc == other.pc && rvc == other.rvc && fu == other.fu && op == other.op && src == other.src &&
           dst == other.dst && imm == other.imm && pred_taken == other.pred_taken;
  }
};

// ---------------------------------------------------------------------------
// Packing
// ---------------------------------------------------------------------------

uint32_t pack_areg_ref(const AregRef &ref);
AregRef unpack_areg_ref(uint32_t bits);
uint32_t pack_uimm(const Uimm &imm);
Uimm unpack_uimm(uint32_t bits);

u128 pack_uop(const Uop &uop);
Uop unpack_uop(u128 bits);

// Verilator's wide-signal order: word 0 holds bits 31:0
std::array<uint32_t, UopWords> uop_words(const Uop &uop);
Uop uop_from_words(const uint32_t *words);

std::string describe(const Uop &uop);

}  // namespace dsc

#endif
