// =============================================================================
// rv_decode.cpp : RV64GC instruction to engine uop
// =============================================================================

#include "rv_decode.h"

namespace dsc {

namespace {

// ---------------------------------------------------------------------------
// Field helpers
// ---------------------------------------------------------------------------

constexpr uint32_t bits_of(uint32_t x, int high, int low) {
  return (x >> low) & ((1u << (high - low + 1)) - 1);
}

constexpr int64_t sign_extend(uint64_t x, int width) {
  uint64_t m = 1ull << (width - 1);
  x &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return static_cast<int64_t>((x ^ m) - m);
}

int64_t imm_i(uint32_t insn) { return sign_extend(insn >> 20, 12); }

int64_t imm_s(uint32_t insn) { return sign_extend((bits_of(insn, 31, 25) << 5) | bits_of(insn, 11, 7), 12); }

int64_t imm_b(uint32_t insn) {
  return sign_extend((bits_of(insn, 31, 31) << 12) | (bits_of(insn, 7, 7) << 11) |
                         (bits_of(insn, 30, 25) << 5) | (bits_of(insn, 11, 8) << 1),
                     13);
}

int64_t imm_j(uint32_t insn) {
  return sign_extend((bits_of(insn, 31, 31) << 20) | (bits_of(insn, 19, 12) << 12) |
                         (bits_of(insn, 20, 20) << 11) | (bits_of(insn, 30, 21) << 1),
                     21);
}

// ---------------------------------------------------------------------------
// Encoders for compressed expansion
// ---------------------------------------------------------------------------

uint32_t enc_r(uint32_t opcode, uint32_t rd, uint32_t f3, uint32_t rs1, uint32_t rs2, uint32_t f7) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_i(uint32_t opcode, uint32_t rd, uint32_t f3, uint32_t rs1, int64_t imm) {
  return ((static_cast<uint32_t>(imm) & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_s(uint32_t opcode, uint32_t f3, uint32_t rs1, uint32_t rs2, int64_t imm) {
  uint32_t u = static_cast<uint32_t>(imm) & 0xfff;
  return ((u >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | ((u & 0x1f) << 7) | opcode;
}

uint32_t enc_b(uint32_t f3, uint32_t rs1, uint32_t rs2, int64_t imm) {
  uint32_t u = static_cast<uint32_t>(imm) & 0x1fff;
  return (bits_of(u, 12, 12) << 31) | (bits_of(u, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (bits_of(u, 4, 1) << 8) | (bits_of(u, 11, 11) << 7) | 0x63;
}

uint32_t enc_j(uint32_t rd, int64_t imm) {
  uint32_t u = static_cast<uint32_t>(imm) & 0x1fffff;
  return (bits_of(u, 20, 20) << 31) | (bits_of(u, 10, 1) << 21) | (bits_of(u, 11, 11) << 20) |
         (bits_of(u, 19, 12) << 12) | (rd << 7) | 0x6f;
}

constexpr uint32_t OpcLoad    = 0x03;
constexpr uint32_t OpcLoadFp  = 0x07;
constexpr uint32_t OpcMiscMem = 0x0f;
constexpr uint32_t OpcOpImm   = 0x13;
constexpr uint32_t OpcAuipc   = 0x17;
constexpr uint32_t OpcOpImm32 = 0x1b;
constexpr uint32_t OpcStore   = 0x23;
constexpr uint32_t OpcStoreFp = 0x27;
constexpr uint32_t OpcAmo     = 0x2f;
constexpr uint32_t OpcOp      = 0x33;
constexpr uint32_t OpcLui     = 0x37;
constexpr uint32_t OpcOp32    = 0x3b;
constexpr uint32_t OpcMadd    = 0x43;
constexpr uint32_t OpcMsub    = 0x47;
constexpr uint32_t OpcNmsub   = 0x4b;
constexpr uint32_t OpcNmadd   = 0x4f;
constexpr uint32_t OpcOpFp    = 0x53;
constexpr uint32_t OpcBranch  = 0x63;
constexpr uint32_t OpcJalr    = 0x67;
constexpr uint32_t OpcJal     = 0x6f;
constexpr uint32_t OpcSystem  = 0x73;

// ---------------------------------------------------------------------------
// 32-bit decode
// ---------------------------------------------------------------------------

uint8_t alu_function(uint32_t f3, bool alternate) {
  static const uint8_t table[8] = {AluAdd, AluSll, AluSlt, AluSltu, AluXor, AluSrl, AluOr, AluAnd};
  if (alternate && f3 == 0) return AluSub;
  if (alternate && f3 == 5) return AluSra;
  return table[f3];
}

bool decode_fp(uint32_t insn, Uop &u) {
  uint32_t rd = bits_of(insn, 11, 7);
  uint32_t rs1 = bits_of(insn, 19, 15);
  uint32_t rs2 = bits_of(insn, 24, 20);
  uint32_t f3 = bits_of(insn, 14, 12);
  uint32_t fmt = bits_of(insn, 26, 25);
  uint32_t f5 = bits_of(insn, 31, 27);
  if (fmt > 1) return false;
  uint8_t precision = fmt == 1 ? FpDouble : 0;

  u.fu = Fu::Fpu;
  u.imm = Uimm::low(f3);
  u.dst = AregRef::floating(rd);
  u.src[0] = AregRef::floating(rs1);
  auto binary = [&](uint8_t function) {
    u.op = precision | function;
    u.src[1] = AregRef::floating(rs2);
  };

  switch (f5) {
    case 0x00: binary(FpAdd); return true;
    case 0x01: binary(FpSub); return true;
    case 0x02: binary(FpMul); return true;
    case 0x03:
      binary(FpDiv);
      u.fu = Fu::Fdiv;
      return true;
    case 0x0b:
      if (rs2 != 0) return false;
      u.op = precision | FpSqrt;
      u.fu = Fu::Fdiv;
      return true;
    case 0x04:
      if (f3 > 2) return false;
      binary(static_cast<uint8_t>(FpSgnj + f3));
      return true;
    case 0x05:
      if (f3 > 1) return false;
      binary(f3 == 0 ? FpMin : FpMax);
      return true;
    case 0x08:
      if (rs2 != (fmt ^ 1)) return false;
      u.op = precision | FpCvtFp;
      return true;
    case 0x14:
      if (f3 > 2) return false;
      binary(f3 == 2 ? FpEq : f3 == 1 ? FpLt : FpLe);
      u.dst = AregRef::integer(rd);
      return true;
    case 0x18:
      if (rs2 > 3) return false;
      u.op = precision | static_cast<uint8_t>(FpCvtW + rs2);
      u.dst = AregRef::integer(rd);
      return true;
    case 0x1a:
      if (rs2 > 3) return false;
      u.op = precision | static_cast<uint8_t>(FpCvtFromW + rs2);
      u.src[0] = AregRef::integer(rs1);
      return true;
    case 0x1c:
      if (rs2 != 0 || f3 > 1) return false;
      u.op = precision | (f3 == 0 ? FpMvToInt : FpClass);
      u.dst = AregRef::integer(rd);
      u.imm = Uimm::low(0);
      return true;
    case 0x1e:
      if (rs2 != 0 || f3 != 0) return false;
      u.op = precision | FpMvFromInt;
      u.src[0] = AregRef::integer(rs1);
      u.imm = Uimm::low(0);
      return true;
    default: return false;
  }
}

bool decode_system(uint32_t insn, Uop &u) {
  uint32_t rd = bits_of(insn, 11, 7);
  uint32_t rs1 = bits_of(insn, 19, 15);
  uint32_t f3 = bits_of(insn, 14, 12);
  if (f3 == 0) {
    u.fu = Fu::Sys;
    switch (insn) {
      case 0x00000073: u.op = SysEcall; return true;
      case 0x00100073: u.op = SysEbreak; return true;
      case 0x30200073: u.op = SysMret; return true;
      case 0x10200073: u.op = SysSret; return true;
      case 0x10500073: u.op = SysWfi; return true;
      default: break;
    }
    if (bits_of(insn, 31, 25) == 0x09 && rd == 0) {
      u.op = SysSfenceVma;
      u.src[0] = AregRef::integer(rs1);
      u.src[1] = AregRef::integer(bits_of(insn, 24, 20));
      return true;
    }
    return false;
  }
  if (f3 == 4) return false;
  u.fu = Fu::Csr;
  u.op = static_cast<uint8_t>(f3);
  u.dst = AregRef::integer(rd);
  if (f3 < 4) u.src[0] = AregRef::integer(rs1);
  u.imm = Uimm::low(((f3 >= 4 ? rs1 : 0) << 12) | bits_of(insn, 31, 20));
  return true;
}

bool decode32(uint32_t insn, Uop &u) {
  uint32_t opcode = insn & 0x7f;
  uint32_t rd = bits_of(insn, 11, 7);
  uint32_t f3 = bits_of(insn, 14, 12);
  uint32_t rs1 = bits_of(insn, 19, 15);
  uint32_t rs2 = bits_of(insn, 24, 20);
  uint32_t f7 = bits_of(insn, 31, 25);

  switch (opcode) {
    case OpcLui:
    case OpcAuipc:
      u.fu = Fu::Alu;
      u.op = opcode == OpcLui ? AluLui : AluAuipc;
      u.dst = AregRef::integer(rd);
      u.imm = Uimm::high(insn >> 12);
      return true;

    case OpcJal:
      u.fu = Fu::Jal;
      u.op = (rd == 1 || rd == 5) ? JumpLink : 0;
      u.dst = AregRef::integer(rd);
      u.imm = Uimm::halfwords(imm_j(insn));
      return true;

    case OpcJalr: {
      if (f3 != 0) return false;
      bool link = rd == 1 || rd == 5;
      bool ret = (rs1 == 1 || rs1 == 5) && rs1 != rd;
      u.fu = Fu::Jalr;
      u.op = static_cast<uint8_t>((link ? JumpLink : 0) | (ret ? JumpReturn : 0));
      u.dst = AregRef::integer(rd);
      u.src[0] = AregRef::integer(rs1);
      u.imm = Uimm::low(imm_i(insn));
      return true;
    }

    case OpcBranch:
      if (f3 == 2 || f3 == 3) return false;
      u.fu = Fu::Br;
      u.op = static_cast<uint8_t>(f3);
      u.src[0] = AregRef::integer(rs1);
      u.src[1] = AregRef::integer(rs2);
      u.imm = Uimm::halfwords(imm_b(insn));
      return true;

    case OpcLoad:
      if (f3 == 7) return false;
      u.fu = Fu::Load;
      u.op = static_cast<uint8_t>(f3);
      u.dst = AregRef::integer(rd);
      u.src[0] = AregRef::integer(rs1);
      u.imm = Uimm::low(imm_i(insn));
      return true;

    case OpcLoadFp:
      if (f3 != 2 && f3 != 3) return false;
      u.fu = Fu::Load;
      u.op = static_cast<uint8_t>(MemFp | f3);
      u.dst = AregRef::floating(rd);
      u.src[0] = AregRef::integer(rs1);
      u.imm = Uimm::low(imm_i(insn));
      return true;

    case OpcStore:
    case OpcStoreFp: {
      bool fp = opcode == OpcStoreFp;
      if (fp ? (f3 != 2 && f3 != 3) : f3 > 3) return false;
      u.fu = Fu::Store;
      u.op = static_cast<uint8_t>((fp ? MemFp : 0) | f3);
      u.src[0] = AregRef::integer(rs1);
      u.src[1] = fp ? AregRef::floating(rs2) : AregRef::integer(rs2);
      u.imm = Uimm::low(imm_s(insn));
      return true;
    }

    case OpcOpImm:
    case OpcOpImm32: {
      bool word = opcode == OpcOpImm32;
      uint32_t shamt = word ? bits_of(insn, 24, 20) : bits_of(insn, 25, 20);
      uint32_t shift_top = word ? f7 : bits_of(insn, 31, 26) << 1;
      bool alternate = false;
      if (f3 == 1) {
        if (shift_top != 0) return false;
      } else if (f3 == 5) {
        if (shift_top != 0 && shift_top != 0x20) return false;
        alternate = shift_top == 0x20;
      } else if (word && f3 != 0) {
        return false;
      }
      u.fu = Fu::Alu;
      u.op = static_cast<uint8_t>(alu_function(f3, alternate) | AluImm | (word ? AluWord : 0));
      u.dst = AregRef::integer(rd);
      u.src[0] = AregRef::integer(rs1);
      u.imm = Uimm::low((f3 == 1 || f3 == 5) ? static_cast<int64_t>(shamt) : imm_i(insn));
      return true;
    }

    case OpcOp:
    case OpcOp32: {
      bool word = opcode == OpcOp32;
      u.dst = AregRef::integer(rd);
      u.src[0] = AregRef::integer(rs1);
      u.src[1] = AregRef::integer(rs2);
      if (f7 == 0x01) {
        if (word && f3 != 0 && f3 < 4) return false;
        u.fu = f3 < 4 ? Fu::Mul : Fu::Div;
        u.op = static_cast<uint8_t>((f3 & 3) | (word ? MulWord : 0));
        return true;
      }
      if (f7 != 0 && f7 != 0x20) return false;
      bool alternate = f7 == 0x20;
      if (alternate && f3 != 0 && f3 != 5) return false;
      if (word && f3 != 0 && f3 != 1 && f3 != 5) return false;
      u.fu = Fu::Alu;
      u.op = static_cast<uint8_t>(alu_function(f3, alternate) | (word ? AluWord : 0));
      return true;
    }

    case OpcMiscMem:
      if (f3 > 1) return false;
      u.fu = Fu::Sys;
      u.op = f3 == 0 ? SysFence : SysFenceI;
      u.imm = Uimm::low(bits_of(insn, 31, 20));
      return true;

    case OpcSystem:
      return decode_system(insn, u);

    case OpcAmo: {
      if (f3 != 2 && f3 != 3) return false;
      uint32_t f5 = bits_of(insn, 31, 27);
      switch (f5) {
        case AmoAdd: case AmoSwap: case AmoLr: case AmoSc: case AmoXor: case AmoOr:
        case AmoAnd: case AmoMin: case AmoMax: case AmoMinu: case AmoMaxu: break;
        default: return false;
      }
      if (f5 == AmoLr && rs2 != 0) return false;
      u.fu = Fu::Amo;
      u.op = static_cast<uint8_t>((f5 << AmoFuncShift) | (bits_of(insn, 26, 26) ? AmoAq : 0) |
                                  (bits_of(insn, 25, 25) ? AmoRl : 0) | (f3 == 3 ? AmoDouble : 0));
      u.dst = AregRef::integer(rd);
      u.src[0] = AregRef::integer(rs1);
      if (f5 != AmoLr) u.src[1] = AregRef::integer(rs2);
      return true;
    }

    case OpcMadd:
    case OpcMsub:
    case OpcNmsub:
    case OpcNmadd: {
      uint32_t fmt = bits_of(insn, 26, 25);
      if (fmt > 1) return false;
      u.fu = Fu::Fpu;
      u.op = static_cast<uint8_t>((fmt == 1 ? FpDouble : 0) | (FpMadd + ((opcode >> 2) & 3)));
      u.dst = AregRef::floating(rd);
      u.src[0] = AregRef::floating(rs1);
      u.src[1] = AregRef::floating(rs2);
      u.src[2] = AregRef::floating(bits_of(insn, 31, 27));
      u.imm = Uimm::low(f3);
      return true;
    }

    case OpcOpFp:
      return decode_fp(insn, u);

    default:
      return false;
  }
}

}  // namespace

// ---------------------------------------------------------------------------
// Compressed expansion
// ---------------------------------------------------------------------------

uint32_t expand_compressed(uint16_t c) {
  uint32_t x = c;
  uint32_t quadrant = x & 3;
  uint32_t f3 = bits_of(x, 15, 13);
  uint32_t rd = bits_of(x, 11, 7);
  uint32_t rs2 = bits_of(x, 6, 2);
  uint32_t rd_short = 8 + bits_of(x, 4, 2);
  uint32_t rs1_short = 8 + bits_of(x, 9, 7);
  int64_t imm6 = sign_extend((bits_of(x, 12, 12) << 5) | bits_of(x, 6, 2), 6);
  uint32_t shamt = (bits_of(x, 12, 12) << 5) | bits_of(x, 6, 2);
  uint32_t offset_d = (bits_of(x, 12, 10) << 3) | (bits_of(x, 6, 5) << 6);
  uint32_t offset_w = (bits_of(x, 12, 10) << 3) | (bits_of(x, 6, 6) << 2) | (bits_of(x, 5, 5) << 6);

  if (quadrant == 0) {
    switch (f3) {
      case 0: {
        uint32_t nzuimm = (bits_of(x, 12, 11) << 4) | (bits_of(x, 10, 7) << 6) | (bits_of(x, 6, 6) << 2) |
                          (bits_of(x, 5, 5) << 3);
        if (nzuimm == 0) return 0;
        return enc_i(OpcOpImm, rd_short, 0, 2, nzuimm);
      }
      case 1: return enc_i(OpcLoadFp, rd_short, 3, rs1_short, offset_d);
      case 2: return enc_i(OpcLoad, rd_short, 2, rs1_short, offset_w);
      case 3: return enc_i(OpcLoad, rd_short, 3, rs1_short, offset_d);
      case 5: return enc_s(OpcStoreFp, 3, rs1_short, rd_short, offset_d);
      case 6: return enc_s(OpcStore, 2, rs1_short, rd_short, offset_w);
      case 7: return enc_s(OpcStore, 3, rs1_short, rd_short, offset_d);
      default: return 0;
    }
  }

  if (quadrant == 1) {
    switch (f3) {
      case 0: return enc_i(OpcOpImm, rd, 0, rd, imm6);
      case 1:
        if (rd == 0) return 0;
        return enc_i(OpcOpImm32, rd, 0, rd, imm6);
      case 2: return enc_i(OpcOpImm, rd, 0, 0, imm6);
      case 3:
        if (rd == 2) {
          int64_t nzimm = sign_extend((bits_of(x, 12, 12) << 9) | (bits_of(x, 6, 6) << 4) |
                                          (bits_of(x, 5, 5) << 6) | (bits_of(x, 4, 3) << 7) |
                                          (bits_of(x, 2, 2) << 5),
                                      10);
          if (nzimm == 0) return 0;
          return enc_i(OpcOpImm, 2, 0, 2, nzimm);
        }
        if (imm6 == 0) return 0;
        return ((static_cast<uint32_t>(imm6) & 0xfffff) << 12) | (rd << 7) | OpcLui;
      case 4: {
        uint32_t f2 = bits_of(x, 11, 10);
        if (f2 == 0) return enc_i(OpcOpImm, rs1_short, 5, rs1_short, shamt);
        if (f2 == 1) return enc_i(OpcOpImm, rs1_short, 5, rs1_short, shamt | 0x400);
        if (f2 == 2) return enc_i(OpcOpImm, rs1_short, 7, rs1_short, imm6);
        uint32_t f2_low = bits_of(x, 6, 5);
        if (bits_of(x, 12, 12) == 0) {
          static const uint32_t f3_of[4] = {0, 4, 6, 7};
          return enc_r(OpcOp, rs1_short, f3_of[f2_low], rs1_short, rd_short, f2_low == 0 ? 0x20 : 0);
        }
        if (f2_low == 0) return enc_r(OpcOp32, rs1_short, 0, rs1_short, rd_short, 0x20);
        if (f2_low == 1) return enc_r(OpcOp32, rs1_short, 0, rs1_short, rd_short, 0);
        return 0;
      }
      case 5: {
        int64_t offset = sign_extend((bits_of(x, 12, 12) << 11) | (bits_of(x, 11, 11) << 4) |
                                         (bits_of(x, 10, 9) << 8) | (bits_of(x, 8, 8) << 10) |
                                         (bits_of(x, 7, 7) << 6) | (bits_of(x, 6, 6) << 7) |
                                         (bits_of(x, 5, 3) << 1) | (bits_of(x, 2, 2) << 5),
                                     12);
        return enc_j(0, offset);
      }
      default: {
        int64_t offset = sign_extend((bits_of(x, 12, 12) << 8) | (bits_of(x, 11, 10) << 3) |
                                         (bits_of(x, 6, 5) << 6) | (bits_of(x, 4, 3) << 1) |
                                         (bits_of(x, 2, 2) << 5),
                                     9);
        return enc_b(f3 == 6 ? 0 : 1, rs1_short, 0, offset);
      }
    }
  }

  if (quadrant == 2) {
    switch (f3) {
      case 0: return enc_i(OpcOpImm, rd, 1, rd, shamt);
      case 1: {
        uint32_t offset = (bits_of(x, 12, 12) << 5) | (bits_of(x, 6, 5) << 3) | (bits_of(x, 4, 2) << 6);
        return enc_i(OpcLoadFp, rd, 3, 2, offset);
      }
      case 2: {
        if (rd == 0) return 0;
        uint32_t offset = (bits_of(x, 12, 12) << 5) | (bits_of(x, 6, 4) << 2) | (bits_of(x, 3, 2) << 6);
        return enc_i(OpcLoad, rd, 2, 2, offset);
      }
      case 3: {
        if (rd == 0) return 0;
        uint32_t offset = (bits_of(x, 12, 12) << 5) | (bits_of(x, 6, 5) << 3) | (bits_of(x, 4, 2) << 6);
        return enc_i(OpcLoad, rd, 3, 2, offset);
      }
      case 4:
        if (bits_of(x, 12, 12) == 0) {
          if (rs2 == 0) {
            if (rd == 0) return 0;
            return enc_i(OpcJalr, 0, 0, rd, 0);
          }
          return enc_r(OpcOp, rd, 0, 0, rs2, 0);
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;
          return enc_i(OpcJalr, 1, 0, rd, 0);
        }
        return enc_r(OpcOp, rd, 0, rd, rs2, 0);
      case 5: {
        uint32_t offset = (bits_of(x, 12, 10) << 3) | (bits_of(x, 9, 7) << 6);
        return enc_s(OpcStoreFp, 3, 2, rs2, offset);
      }
      case 6: {
        uint32_t offset = (bits_of(x, 12, 9) << 2) | (bits_of(x, 8, 7) << 6);
        return enc_s(OpcStore, 2, 2, rs2, offset);
      }
      default: {
        uint32_t offset = (bits_of(x, 12, 10) << 3) | (bits_of(x, 9, 7) << 6);
        return enc_s(OpcStore, 3, 2, rs2, offset);
      }
    }
  }
  return 0;
}

// ---------------------------------------------------------------------------
// Entry point
// ---------------------------------------------------------------------------

Decoded decode(uint64_t pc, uint32_t bits) {
  Decoded d;
  d.uop.pc = pc & ((1ull << PcWidth) - 1);
  bool compressed = is_compressed(bits);
  d.length = compressed ? 2 : 4;
  d.raw = compressed ? (bits & 0xffff) : bits;
  d.uop.rvc = compressed;
  d.expanded = compressed ? expand_compressed(static_cast<uint16_t>(bits)) : bits;

  bool ok = d.expanded != 0 && decode32(d.expanded, d.uop);
  if (!ok) {
    Uop illegal;
    illegal.pc = d.uop.pc;
    illegal.rvc = compressed;
    illegal.fu = Fu::Alu;
    illegal.op = AluIllegal;
    d.uop = illegal;
    d.illegal = true;
  }
  return d;
}

}  // namespace dsc
