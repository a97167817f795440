// =============================================================================
// dsc_uop.cpp : packing of the uop format
// =============================================================================

#include "dsc_uop.h"

#include <cstdio>

namespace dsc {

namespace {

u128 field(u128 bits, int lsb, int width) {
  return (bits >> lsb) & ((static_cast<u128>(1) << width) - 1);
}

void put(u128 &bits, int lsb, int width, u128 value) {
  u128 mask = ((static_cast<u128>(1) << width) - 1) << lsb;
  bits = (bits & ~mask) | ((value << lsb) & mask);
}

}  // namespace

const char *fu_name(Fu fu) {
  static const char *const names[] = {"alu", "mul", "div",  "br",  "jal", "jalr", "load",
                                      "store", "fpu", "fdiv", "csr", "sys", "amo"};
  unsigned index = static_cast<unsigned>(fu);
  return index < sizeof(names) / sizeof(names[0]) ? names[index] : "?";
}

int64_t Uimm::sext() const {
  int64_t v = static_cast<int64_t>(value & 0xfffffu);
  return (v ^ 0x80000) - 0x80000;
}

int64_t Uimm::operand() const {
  return upper ? static_cast<int64_t>(static_cast<uint64_t>(sext()) << 12) : sext();
}

uint32_t pack_areg_ref(const AregRef &ref) {
  return (static_cast<uint32_t>(ref.valid) << 6) | (static_cast<uint32_t>(ref.fp) << 5) |
         (ref.num & 0x1fu);
}

AregRef unpack_areg_ref(uint32_t bits) {
  return AregRef{((bits >> 6) & 1) != 0, ((bits >> 5) & 1) != 0, static_cast<uint8_t>(bits & 0x1f)};
}

uint32_t pack_uimm(const Uimm &imm) {
  return (static_cast<uint32_t>(imm.upper) << ImmValueWidth) | (imm.value & 0xfffffu);
}

Uimm unpack_uimm(uint32_t bits) {
  return Uimm{((bits >> ImmValueWidth) & 1) != 0, bits & 0xfffffu};
}

u128 pack_uop(const Uop &uop) {
  u128 bits = 0;
  put(bits, UopPcLsb, PcWidth, uop.pc);
  put(bits, UopRvcLsb, 1, uop.rvc);
  put(bits, UopFuLsb, FuWidth, static_cast<unsigned>(uop.fu));
  put(bits, UopOpLsb, OpWidth, uop.op);
  for (int i = 0; i < NumSrcs; i++) {
    put(bits, UopSrcLsb + i * AregRefWidth, AregRefWidth, pack_areg_ref(uop.src[i]));
  }
  put(bits, UopDstLsb, AregRefWidth, pack_areg_ref(uop.dst));
  put(bits, UopImmLsb, UimmWidth, pack_uimm(uop.imm));
  put(bits, UopPredTakenLsb, 1, uop.pred_taken);
  return bits;
}

Uop unpack_uop(u128 bits) {
  Uop uop;
  uop.pc = static_cast<uint64_t>(field(bits, UopPcLsb, PcWidth));
  uop.rvc = field(bits, UopRvcLsb, 1) != 0;
  uop.fu = static_cast<Fu>(static_cast<unsigned>(field(bits, UopFuLsb, FuWidth)));
  uop.op = static_cast<uint8_t>(field(bits, UopOpLsb, OpWidth));
  for (int i = 0; i < NumSrcs; i++) {
    uop.src[i] = unpack_areg_ref(static_cast<uint32_t>(field(bits, UopSrcLsb + i * AregRefWidth, AregRefWidth)));
  }
  uop.dst = unpack_areg_ref(static_cast<uint32_t>(field(bits, UopDstLsb, AregRefWidth)));
  uop.imm = unpack_uimm(static_cast<uint32_t>(field(bits, UopImmLsb, UimmWidth)));
  uop.pred_taken = field(bits, UopPredTakenLsb, 1) != 0;
  return uop;
}

std::array<uint32_t, UopWords> uop_words(const Uop &uop) {
  u128 bits = pack_uop(uop);
  std::array<uint32_t, UopWords> words{};
  for (int i = 0; i < UopWords; i++) words[i] = static_cast<uint32_t>(bits >> (32 * i));
  return words;
}

Uop uop_from_words(const uint32_t *words) {
  u128 bits = 0;
  for (int i = UopWords - 1; i >= 0; i--) bits = (bits << 32) | words[i];
  return unpack_uop(field(bits, 0, UopWidth));
}

std::string describe(const Uop &uop) {
  auto reg = [](const AregRef &r) {
    if (!r.valid) return std::string("-");
    return std::string(r.fp ? "f" : "x") + std::to_string(r.num);
  };
  char text[160];
  std::snprintf(text, sizeof(text), "pc=%010llx %s%s op=%02x d=%s s=%s,%s,%s imm=%s%05x%s",
                static_cast<unsigned long long>(uop.pc), fu_name(uop.fu), uop.rvc ? ".c" : "", uop.op,
                reg(uop.dst).c_str(), reg(uop.src[0]).c_str(), reg(uop.src[1]).c_str(),
                reg(uop.src[2]).c_str(), uop.imm.upper ? "u:" : "", uop.imm.value,
                uop.pred_taken ? " T" : "");
  return text;
}

}  // namespace dsc
