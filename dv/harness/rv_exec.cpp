// =============================================================================
// rv_exec.cpp : execution units, shared by the ISS and the harness cluster
// =============================================================================

#include "rv_exec.h"

#include "rv_float.h"

namespace dsc {

namespace {

using s128 = __int128;

uint64_t sext32(uint64_t x) { return static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(x))); }

// ---------------------------------------------------------------------------
// Integer
// ---------------------------------------------------------------------------

ExecResult execute_alu(const Uop &u, const ExecInput &in) {
  ExecResult r;
  if (u.op == AluIllegal) {
    r.exception = true;
    r.cause = CauseIllegal;
    r.tval = in.raw;
    return r;
  }
  uint64_t a = in.src[0];
  uint64_t b = (u.op & AluImm) ? static_cast<uint64_t>(u.imm.operand()) : in.src[1];
  bool word = (u.op & AluWord) != 0;
  unsigned shift = static_cast<unsigned>(b & (word ? 31 : 63));
  uint64_t v = 0;
  switch (u.op & AluFuncMask) {
    case AluAdd: v = a + b; break;
    case AluSub: v = a - b; break;
    case AluSll: v = a << shift; break;
    case AluSlt: v = static_cast<int64_t>(a) < static_cast<int64_t>(b); break;
    case AluSltu: v = a < b; break;
    case AluXor: v = a ^ b; break;
    case AluSrl: v = word ? static_cast<uint32_t>(a) >> shift : a >> shift; break;
    case AluSra:
      v = word ? static_cast<uint64_t>(static_cast<int32_t>(a) >> shift)
               : static_cast<uint64_t>(static_cast<int64_t>(a) >> shift);
      break;
    case AluOr: v = a | b; break;
    case AluAnd: v = a & b; break;
    case AluLui: v = static_cast<uint64_t>(u.imm.operand()); break;
    case AluAuipc: v = uop_pc(u) + static_cast<uint64_t>(u.imm.operand()); break;
    default:
      r.exception = true;
      r.cause = CauseIllegal;
      r.tval = in.raw;
      return r;
  }
  r.writes = true;
  r.value = word ? sext32(v) : v;
  return r;
}

ExecResult execute_mul(const Uop &u, const ExecInput &in) {
  ExecResult r;
  uint64_t a = in.src[0];
  uint64_t b = in.src[1];
  r.writes = true;
  if (u.op & MulWord) {
    r.value = sext32(static_cast<uint32_t>(a) * static_cast<uint32_t>(b));
    return r;
  }
  switch (u.op & 3) {
    case MulMul: r.value = a * b; break;
    case MulMulh:
      r.value = static_cast<uint64_t>((static_cast<s128>(static_cast<int64_t>(a)) * static_cast<int64_t>(b)) >> 64);
      break;
    case MulMulhsu:
      r.value = static_cast<uint64_t>((static_cast<s128>(static_cast<int64_t>(a)) * static_cast<s128>(b)) >> 64);
      break;
    default: r.value = static_cast<uint64_t>((static_cast<u128>(a) * b) >> 64); break;
  }
  return r;
}

ExecResult execute_div(const Uop &u, const ExecInput &in) {
  ExecResult r;
  r.writes = true;
  bool word = (u.op & MulWord) != 0;
  unsigned function = u.op & 3;
  if (word) {
    int32_t a = static_cast<int32_t>(in.src[0]);
    int32_t b = static_cast<int32_t>(in.src[1]);
    uint32_t ua = static_cast<uint32_t>(a);
    uint32_t ub = static_cast<uint32_t>(b);
    uint32_t v = 0;
    switch (function) {
      case DivDiv: v = b == 0 ? ~0u : (a == INT32_MIN && b == -1) ? ua : static_cast<uint32_t>(a / b); break;
      case DivDivu: v = ub == 0 ? ~0u : ua / ub; break;
      case DivRem: v = b == 0 ? ua : (a == INT32_MIN && b == -1) ? 0 : static_cast<uint32_t>(a % b); break;
      default: v = ub == 0 ? ua : ua % ub; break;
    }
    r.value = sext32(v);
    return r;
  }
  int64_t a = static_cast<int64_t>(in.src[0]);
  int64_t b = static_cast<int64_t>(in.src[1]);
  uint64_t ua = in.src[0];
  uint64_t ub = in.src[1];
  switch (function) {
    case DivDiv: r.value = b == 0 ? ~0ull : (a == INT64_MIN && b == -1) ? ua : static_cast<uint64_t>(a / b); break;
    case DivDivu: r.value = ub == 0 ? ~0ull : ua / ub; break;
    case DivRem: r.value = b == 0 ? ua : (a == INT64_MIN && b == -1) ? 0 : static_cast<uint64_t>(a % b); break;
    default: r.value = ub == 0 ? ua : ua % ub; break;
  }
  return r;
}

// ---------------------------------------------------------------------------
// Control transfers
// ---------------------------------------------------------------------------

ExecResult execute_control(const Uop &u, const ExecInput &in) {
  ExecResult r;
  uint64_t pc = uop_pc(u);
  uint64_t fall_through = pc + uop_length(u);
  int64_t offset = u.imm.branch_offset();

  if (u.fu == Fu::Br) {
    uint64_t a = in.src[0];
    uint64_t b = in.src[1];
    bool taken = false;
    switch (u.op) {
      case BrEq: taken = a == b; break;
      case BrNe: taken = a != b; break;
      case BrLt: taken = static_cast<int64_t>(a) < static_cast<int64_t>(b); break;
      case BrGe: taken = static_cast<int64_t>(a) >= static_cast<int64_t>(b); break;
      case BrLtu: taken = a < b; break;
      default: taken = a >= b; break;
    }
    r.taken = taken;
    r.target = pc + static_cast<uint64_t>(offset);
    r.next_pc = taken ? r.target : fall_through;
    r.mispredict = taken != u.pred_taken;
    return r;
  }

  r.taken = true;
  r.writes = true;
  r.value = fall_through;
  if (u.fu == Fu::Jal) {
    r.target = pc + static_cast<uint64_t>(offset);
  } else {
    r.target = (in.src[0] + static_cast<uint64_t>(u.imm.sext())) & ~1ull;
  }
  r.next_pc = r.target;
  return r;
}

// ---------------------------------------------------------------------------
// Memory address generation
// ---------------------------------------------------------------------------

ExecResult execute_memory(const Uop &u, const ExecInput &in) {
  ExecResult r;
  if (u.fu == Fu::Amo) {
    r.address = in.src[0];
    r.size = (u.op & AmoDouble) ? 8 : 4;
    r.store_data = in.src[1];
    if (r.address & (r.size - 1)) {
      r.exception = true;
      r.cause = amo_function(u) == AmoLr ? CauseLoadMisaligned : CauseStoreMisaligned;
      r.tval = r.address;
    }
    return r;
  }

  r.address = in.src[0] + static_cast<uint64_t>(u.imm.sext());
  r.size = 1u << (u.op & 3);
  if (u.fu == Fu::Store) {
    uint64_t data = in.src[1];
    r.store_data = r.size == 8 ? data : data & ((1ull << (8 * r.size)) - 1);
  }
  if (r.address & (r.size - 1)) {
    r.exception = true;
    r.cause = u.fu == Fu::Store ? CauseStoreMisaligned : CauseLoadMisaligned;
    r.tval = r.address;
  }
  return r;
}

// ---------------------------------------------------------------------------
// Floating point
// ---------------------------------------------------------------------------

bool uses_rounding(uint8_t function, bool divide_unit) {
  if (divide_unit) return true;
  switch (function) {
    case FpAdd: case FpSub: case FpMul: case FpCvtW: case FpCvtWu: case FpCvtL: case FpCvtLu:
    case FpCvtFromW: case FpCvtFromWu: case FpCvtFromL: case FpCvtFromLu: case FpCvtFp:
    case FpMadd: case FpMsub: case FpNmsub: case FpNmadd:
      return true;
    default:
      return false;
  }
}

ExecResult execute_fp(const Uop &u, const ExecInput &in) {
  ExecResult r;
  bool is_double = (u.op & FpDouble) != 0;
  const fp::Format &f = is_double ? fp::Double : fp::Single;
  uint8_t function = u.op & FpFuncMask;
  bool divide_unit = u.fu == Fu::Fdiv;

  auto illegal = [&]() {
    r = ExecResult{};
    r.exception = true;
    r.cause = CauseIllegal;
    r.tval = in.raw;
    return r;
  };

  unsigned rm = u.imm.value & 7;
  if (rm == 7) rm = in.frm;
  if (uses_rounding(function, divide_unit) && rm > fp::Rmm) return illegal();

  // Single operands must be NaN-boxed, or they read as the canonical NaN.
  auto operand = [&](int i, bool single) -> uint64_t {
    uint64_t v = in.src[i];
    if (!single) return v;
    return (v & fp::BoxMask) == fp::BoxMask ? (v & 0xffffffffull) : fp::CanonicalNanSingle;
  };
  auto a = [&]() { return operand(0, !is_double); };
  auto b = [&]() { return operand(1, !is_double); };
  auto c = [&]() { return operand(2, !is_double); };
  auto fp_result = [&](uint64_t v) {
    r.writes = true;
    r.value = is_double ? v : (v | fp::BoxMask);
  };
  auto int_result = [&](uint64_t v) {
    r.writes = true;
    r.value = v;
  };

  unsigned &flags = r.fflags;
  if (divide_unit) {
    if (function == FpDiv) fp_result(fp::div(f, a(), b(), rm, flags));
    else if (function == FpSqrt) fp_result(fp::sqrt(f, a(), rm, flags));
    else return illegal();
    return r;
  }

  uint64_t sign_bit = 1ull << (f.total_bits() - 1);
  switch (function) {
    case FpAdd: fp_result(fp::add(f, a(), b(), rm, flags)); break;
    case FpSub: fp_result(fp::sub(f, a(), b(), rm, flags)); break;
    case FpMul: fp_result(fp::mul(f, a(), b(), rm, flags)); break;
    case FpMin: fp_result(fp::min(f, a(), b(), flags)); break;
    case FpMax: fp_result(fp::max(f, a(), b(), flags)); break;
    case FpSgnj: fp_result((a() & ~sign_bit) | (b() & sign_bit)); break;
    case FpSgnjn: fp_result((a() & ~sign_bit) | (~b() & sign_bit)); break;
    case FpSgnjx: fp_result(a() ^ (b() & sign_bit)); break;
    case FpEq: int_result(fp::equal(f, a(), b(), flags)); break;
    case FpLt: int_result(fp::less(f, a(), b(), flags)); break;
    case FpLe: int_result(fp::less_equal(f, a(), b(), flags)); break;
    case FpClass: int_result(fp::classify(f, a())); break;
    case FpMvToInt: int_result(is_double ? in.src[0] : sext32(in.src[0])); break;
    case FpMvFromInt: fp_result(is_double ? in.src[0] : (in.src[0] & 0xffffffffull)); break;
    case FpCvtW: int_result(fp::to_integer(f, a(), true, false, rm, flags)); break;
    case FpCvtWu: int_result(fp::to_integer(f, a(), false, false, rm, flags)); break;
    case FpCvtL: int_result(fp::to_integer(f, a(), true, true, rm, flags)); break;
    case FpCvtLu: int_result(fp::to_integer(f, a(), false, true, rm, flags)); break;
    case FpCvtFromW: fp_result(fp::from_integer(f, in.src[0], true, false, rm, flags)); break;
    case FpCvtFromWu: fp_result(fp::from_integer(f, in.src[0], false, false, rm, flags)); break;
    case FpCvtFromL: fp_result(fp::from_integer(f, in.src[0], true, true, rm, flags)); break;
    case FpCvtFromLu: fp_result(fp::from_integer(f, in.src[0], false, true, rm, flags)); break;
    case FpCvtFp: {
      const fp::Format &from = is_double ? fp::Single : fp::Double;
      fp_result(fp::convert(f, from, operand(0, is_double), rm, flags));
      break;
    }
    case FpMadd: fp_result(fp::fused(f, a(), b(), c(), false, false, rm, flags)); break;
    case FpMsub: fp_result(fp::fused(f, a(), b(), c(), false, true, rm, flags)); break;
    case FpNmsub: fp_result(fp::fused(f, a(), b(), c(), true, false, rm, flags)); break;
    case FpNmadd: fp_result(fp::fused(f, a(), b(), c(), true, true, rm, flags)); break;
    default: return illegal();
  }
  return r;
}

ExecResult execute_system(const Uop &u, const ExecInput &in) {
  ExecResult r;
  switch (u.op) {
    case SysEcall:
      r.exception = true;
      r.cause = CauseEcallM;
      break;
    case SysEbreak:
      r.exception = true;
      r.cause = CauseBreakpoint;
      r.tval = uop_pc(u);
      break;
    case SysSret:
      r.exception = true;
      r.cause = CauseIllegal;
      r.tval = in.raw;
      break;
    default:
      break;
  }
  return r;
}

}  // namespace

// ---------------------------------------------------------------------------
// Public entry points
// ---------------------------------------------------------------------------

uint64_t uop_pc(const Uop &uop) {
  uint64_t pc = uop.pc & ((1ull << PcWidth) - 1);
  uint64_t top = 1ull << (PcWidth - 1);
  return (pc ^ top) - top;
}

unsigned uop_length(const Uop &uop) { return uop.rvc ? 2 : 4; }

ExecResult execute(const Uop &uop, const ExecInput &in) {
  ExecResult r;
  switch (uop.fu) {
    case Fu::Alu: r = execute_alu(uop, in); break;
    case Fu::Mul: r = execute_mul(uop, in); break;
    case Fu::Div: r = execute_div(uop, in); break;
    case Fu::Br:
    case Fu::Jal:
    case Fu::Jalr: r = execute_control(uop, in); break;
    case Fu::Load:
    case Fu::Store:
    case Fu::Amo: r = execute_memory(uop, in); break;
    case Fu::Fpu:
    case Fu::Fdiv: r = execute_fp(uop, in); break;
    case Fu::Sys: r = execute_system(uop, in); break;
    case Fu::Csr: break;
    default:
      r.exception = true;
      r.cause = CauseIllegal;
      r.tval = in.raw;
      break;
  }
  if (!uop.dst.valid || (!uop.dst.fp && uop.dst.num == 0)) r.writes = false;
  if (uop.fu != Fu::Br && uop.fu != Fu::Jal && uop.fu != Fu::Jalr) r.next_pc = uop_pc(uop) + uop_length(uop);
  return r;
}

uint64_t load_value(const Uop &uop, uint64_t data) {
  unsigned size_code = uop.op & 3;
  if (uop.op & MemFp) return size_code == 2 ? ((data & 0xffffffffull) | fp::BoxMask) : data;
  bool is_unsigned = (uop.op & MemUnsigned) != 0;
  switch (size_code) {
    case 0: return is_unsigned ? (data & 0xff) : static_cast<uint64_t>(static_cast<int8_t>(data));
    case 1: return is_unsigned ? (data & 0xffff) : static_cast<uint64_t>(static_cast<int16_t>(data));
    case 2: return is_unsigned ? (data & 0xffffffffull) : sext32(data);
    default: return data;
  }
}

unsigned amo_function(const Uop &uop) { return uop.op >> AmoFuncShift; }

uint64_t amo_result(const Uop &uop, uint64_t old_value) {
  return (uop.op & AmoDouble) ? old_value : sext32(old_value);
}

uint64_t amo_store_value(const Uop &uop, uint64_t old_value, uint64_t operand) {
  bool dword = (uop.op & AmoDouble) != 0;
  uint64_t a = dword ? old_value : sext32(old_value);
  uint64_t b = dword ? operand : sext32(operand);
  uint64_t v = 0;
  switch (amo_function(uop)) {
    case AmoAdd: v = a + b; break;
    case AmoSwap: v = b; break;
    case AmoXor: v = a ^ b; break;
    case AmoOr: v = a | b; break;
    case AmoAnd: v = a & b; break;
    case AmoMin: v = static_cast<int64_t>(a) < static_cast<int64_t>(b) ? a : b; break;
    case AmoMax: v = static_cast<int64_t>(a) > static_cast<int64_t>(b) ? a : b; break;
    case AmoMinu: v = dword ? (a < b ? a : b) : (static_cast<uint32_t>(a) < static_cast<uint32_t>(b) ? a : b); break;
    case AmoMaxu: v = dword ? (a > b ? a : b) : (static_cast<uint32_t>(a) > static_cast<uint32_t>(b) ? a : b); break;
    default: v = b; break;
  }
  return dword ? v : (v & 0xffffffffull);
}

uint32_t csr_address(const Uop &uop) { return uop.imm.value & 0xfff; }

CsrUpdate csr_update(const Uop &uop, uint64_t old_value, uint64_t rs1_value) {
  bool immediate = (uop.op & 4) != 0;
  uint64_t zimm = (uop.imm.value >> 12) & 0x1f;
  uint64_t operand = immediate ? zimm : rs1_value;
  bool operand_field_zero = immediate ? zimm == 0 : uop.src[0].num == 0;
  CsrUpdate update;
  switch (uop.op & 3) {
    case 1:
      update.write = true;
      update.value = operand;
      break;
    case 2:
      update.write = !operand_field_zero;
      update.value = old_value | operand;
      break;
    default:
      update.write = !operand_field_zero;
      update.value = old_value & ~operand;
      break;
  }
  return update;
}

}  // namespace dsc
