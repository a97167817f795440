// =============================================================================
// test_decode.cpp : decoder against hand-checked encodings
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstring>

#include "rv_decode.h"
#include "rv_exec.h"

namespace {

using dsc::Fu;

// registers as "x10", "f3" or "-"
struct Case {
  uint32_t bits;
  Fu fu;
  uint8_t op;
  const char *dst;
  const char *src0;
  const char *src1;
  const char *src2;
  bool upper;
  int64_t imm;
  const char *text;
};

// clang-format off
const Case cases[] = {
  {0x0000157d, Fu::Alu,   0x20, "x10", "x10", "-",   "-",   false,     -1, "c.addi a0,-1"},
  {0x00004515, Fu::Alu,   0x20, "x10", "x0",  "-",   "-",   false,      5, "c.li a0,5"},
  {0x12345537, Fu::Alu,   0x0a, "x10", "-",   "-",   "-",   true,  0x12345, "lui a0,0x12345"},
  {0x00000297, Fu::Alu,   0x0b, "x5",  "-",   "-",   "-",   true,       0, "auipc t0,0"},
  {0x008000ef, Fu::Jal,   0x01, "x1",  "-",   "-",   "-",   false,      8, "jal ra,.+8"},
  {0xffdff06f, Fu::Jal,   0x00, "x0",  "-",   "-",   "-",   false,     -4, "jal zero,.-4"},
  {0x00008067, Fu::Jalr,  0x02, "x0",  "x1",  "-",   "-",   false,      0, "jalr zero,0(ra)"},
  {0x00008082, Fu::Jalr,  0x02, "x0",  "x1",  "-",   "-",   false,      0, "c.jr ra"},
  {0x00009502, Fu::Jalr,  0x01, "x1",  "x10", "-",   "-",   false,      0, "c.jalr a0"},
  {0x00b50863, Fu::Br,    0x00, "-",   "x10", "x11", "-",   false,     16, "beq a0,a1,.+16"},
  {0x80b570e3, Fu::Br,    0x07, "-",   "x10", "x11", "-",   false,  -2048, "bgeu a0,a1,.-2048"},
  {0x000065a2, Fu::Load,  0x03, "x11", "x2",  "-",   "-",   false,      8, "c.ldsp a1,8(sp)"},
  {0x0005c503, Fu::Load,  0x04, "x10", "x11", "-",   "-",   false,      0, "lbu a0,0(a1)"},
  {0x00002908, Fu::Load,  0x0b, "f10", "x10", "-",   "-",   false,     16, "c.fld fa0,16(a0)"},
  {0x0000e42e, Fu::Store, 0x03, "-",   "x2",  "x11", "-",   false,      8, "c.sdsp a1,8(sp)"},
  {0x00a52227, Fu::Store, 0x0a, "-",   "x10", "f10", "-",   false,      4, "fsw fa0,4(a0)"},
  {0x0000957d, Fu::Alu,   0x27, "x10", "x10", "-",   "-",   false,     63, "c.srai a0,63"},
  {0x41f5551b, Fu::Alu,   0x37, "x10", "x10", "-",   "-",   false,     31, "sraiw a0,a0,31"},
  {0x00009d0d, Fu::Alu,   0x11, "x10", "x10", "x11", "-",   false,      0, "c.subw a0,a1"},
  {0x02c59533, Fu::Mul,   0x01, "x10", "x11", "x12", "-",   false,      0, "mulh a0,a1,a2"},
  {0x02c5f53b, Fu::Div,   0x13, "x10", "x11", "x12", "-",   false,      0, "remuw a0,a1,a2"},
  {0x340312f3, Fu::Csr,   0x01, "x5",  "x6",  "-",   "-",   false,  0x340, "csrrw t0,mscratch,t1"},
  {0x30046073, Fu::Csr,   0x06, "x0",  "-",   "-",   "-",   false, 0x8300, "csrrsi zero,mstatus,8"},
  {0x0ff0000f, Fu::Sys,   0x00, "-",   "-",   "-",   "-",   false,   0xff, "fence iorw,iorw"},
  {0x0000100f, Fu::Sys,   0x01, "-",   "-",   "-",   "-",   false,      0, "fence.i"},
  {0x00000073, Fu::Sys,   0x03, "-",   "-",   "-",   "-",   false,      0, "ecall"},
  {0x00100073, Fu::Sys,   0x04, "-",   "-",   "-",   "-",   false,      0, "ebreak"},
  {0x00009002, Fu::Sys,   0x04, "-",   "-",   "-",   "-",   false,      0, "c.ebreak"},
  {0x30200073, Fu::Sys,   0x05, "-",   "-",   "-",   "-",   false,      0, "mret"},
  {0x10500073, Fu::Sys,   0x06, "-",   "-",   "-",   "-",   false,      0, "wfi"},
  {0x12000073, Fu::Sys,   0x02, "-",   "x0",  "x0",  "-",   false,      0, "sfence.vma zero,zero"},
  {0x04b6252f, Fu::Amo,   0x04, "x10", "x12", "x11", "-",   false,      0, "amoadd.w.aq a0,a1,(a2)"},
  {0x1005b52f, Fu::Amo,   0x11, "x10", "x11", "-",   "-",   false,      0, "lr.d a0,(a1)"},
  {0x18c5b52f, Fu::Amo,   0x19, "x10", "x11", "x12", "-",   false,      0, "sc.d a0,a2,(a1)"},
  {0xc0051553, Fu::Fpu,   0x0e, "x10", "f10", "-",   "-",   false,      1, "fcvt.w.s a0,fa0,rtz"},
  {0x42058553, Fu::Fpu,   0x96, "f10", "f11", "-",   "-",   false,      0, "fcvt.d.s fa0,fa1"},
  {0xe0050553, Fu::Fpu,   0x0c, "x10", "f10", "-",   "-",   false,      0, "fmv.x.w a0,fa0"},
  {0xf2050553, Fu::Fpu,   0x8d, "f10", "x10", "-",   "-",   false,      0, "fmv.d.x fa0,a0"},
  {0xa0b52553, Fu::Fpu,   0x08, "x10", "f10", "f11", "-",   false,      2, "feq.s a0,fa0,fa1"},
  {0x5a05f553, Fu::Fdiv,  0x81, "f10", "f11", "-",   "-",   false,      7, "fsqrt.d fa0,fa1"},
  {0x18c5f553, Fu::Fdiv,  0x00, "f10", "f11", "f12", "-",   false,      7, "fdiv.s fa0,fa1,fa2"},
  {0x6ac58543, Fu::Fpu,   0x98, "f10", "f11", "f12", "f13", false,      0, "fmadd.d fa0,fa1,fa2,fa3,rne"},
  {0x68c5b54f, Fu::Fpu,   0x1b, "f10", "f11", "f12", "f13", false,      3, "fnmadd.s fa0,fa1,fa2,fa3,rup"},
  {0x00007139, Fu::Alu,   0x20, "x2",  "x2",  "-",   "-",   false,    -64, "c.addi16sp sp,-64"},
  {0x00001008, Fu::Alu,   0x20, "x10", "x2",  "-",   "-",   false,     32, "c.addi4spn a0,sp,32"},
  {0x000065c9, Fu::Alu,   0x0a, "x11", "-",   "-",   "-",   true,    0x12, "c.lui a1,0x12"},
  {0x00007585, Fu::Alu,   0x0a, "x11", "-",   "-",   "-",   true,     -31, "c.lui a1,0xfffe1"},
  {0x00008585, Fu::Alu,   0x27, "x11", "x11", "-",   "-",   false,      1, "c.srai a1,1"},
  {0x0000e406, Fu::Store, 0x03, "-",   "x2",  "x1",  "-",   false,      8, "c.sdsp ra,8(sp)"},
  {0x00002888, Fu::Load,  0x0b, "f10", "x9",  "-",   "-",   false,     16, "c.fld fa0,16(s1)"},
  {0x7ffff06f, Fu::Jal,   0x00, "x0",  "-",   "-",   "-",   false, 1048574, "jal zero,.+1048574"},
  {0x800000ef, Fu::Jal,   0x01, "x1",  "-",   "-",   "-",   false, -1048576, "jal ra,.-1048576"},
  {0x80b51063, Fu::Br,    0x01, "-",   "x10", "x11", "-",   false,  -4096, "bne a0,a1,.-4096"},
  {0x0000affd, Fu::Jal,   0x00, "x0",  "-",   "-",   "-",   false,   2046, "c.j .+2046"},
  {0x0000d201, Fu::Br,    0x00, "-",   "x12", "x0",  "-",   false,   -256, "c.beqz a2,.-256"},
  {0x0000862a, Fu::Alu,   0x00, "x12", "x0",  "x10", "-",   false,      0, "c.mv a2,a0"},
  {0x0000962e, Fu::Alu,   0x00, "x12", "x12", "x11", "-",   false,      0, "c.add a2,a1"},
  {0xd035c553, Fu::Fpu,   0x15, "f10", "x11", "-",   "-",   false,      4, "fcvt.s.lu fa0,a1,rmm"},
  {0x22b59553, Fu::Fpu,   0x86, "f10", "f11", "f11", "-",   false,      1, "fsgnjn.d fa0,fa1,fa1"},
};

// reserved or illegal encodings
const uint32_t illegal_cases[] = {
  0x00000000,  // c.unimp
  0x00000004,  // c.addi4spn with a zero immediate
  0x00004002,  // c.lwsp x0
  0x00008002,  // c.jr x0
  0x00002001,  // c.addiw x0
  0x00006581,  // c.lui with a zero immediate
  0x00009c41,  // c.subw group, reserved funct
  0xffffffff,  // longer than 32 bits
  0x04b50553,  // fadd with format 2
  0x0200103b,  // OP-32 with M funct3 1
  0x0000702f,  // AMO funct3 7
  0x00007003,  // load funct3 7
  0x00004073,  // SYSTEM funct3 4
};
// clang-format on

bool same_ref(const dsc::AregRef &ref, const char *text) {
  if (std::strcmp(text, "-") == 0) return !ref.valid;
  bool fp = text[0] == 'f';
  unsigned num = static_cast<unsigned>(std::atoi(text + 1));
  return ref.valid && ref.fp == fp && ref.num == num;
}

}  // namespace

int main() {
  constexpr uint64_t Pc = 0x80000100ull;
  int passed = 0;
  int failed = 0;

  for (const Case &c : cases) {
    dsc::Decoded d = dsc::decode(Pc, c.bits);
    const dsc::Uop &u = d.uop;
    bool compressed = (c.bits & 3) != 3;
    bool transfer = u.fu == Fu::Br || u.fu == Fu::Jal;
    int64_t imm = transfer ? u.imm.branch_offset() : u.imm.sext();
    bool ok = !d.illegal && u.fu == c.fu && u.op == c.op && same_ref(u.dst, c.dst) &&
              same_ref(u.src[0], c.src0) && same_ref(u.src[1], c.src1) && same_ref(u.src[2], c.src2) &&
              u.imm.upper == c.upper && imm == c.imm && u.rvc == compressed && u.pc == Pc &&
              d.length == (compressed ? 2u : 4u);
    if (!ok) std::printf("FAIL %-30s %s\n", c.text, dsc::describe(u).c_str());
    (ok ? passed : failed)++;
  }

  for (uint32_t bits : illegal_cases) {
    dsc::Decoded d = dsc::decode(Pc, bits);
    bool ok = d.illegal && d.uop.fu == Fu::Alu && d.uop.op == dsc::AluIllegal && !d.uop.dst.valid;
    dsc::ExecResult r = dsc::execute(d.uop, dsc::ExecInput{{}, 0, d.raw});
    ok = ok && r.exception && r.cause == dsc::CauseIllegal && r.tval == d.raw;
    if (!ok) std::printf("FAIL illegal %08x decoded as %s\n", bits, dsc::describe(d.uop).c_str());
    (ok ? passed : failed)++;
  }

  // reserved rounding modes trap at execution, statically or through frm
  {
    dsc::Decoded static_rm = dsc::decode(Pc, 0x00b55553);
    dsc::Decoded dynamic_rm = dsc::decode(Pc, 0x00b57553);
    dsc::ExecResult a = dsc::execute(static_rm.uop, dsc::ExecInput{{}, 0, static_rm.raw});
    dsc::ExecResult b = dsc::execute(dynamic_rm.uop, dsc::ExecInput{{}, 5, dynamic_rm.raw});
    dsc::ExecResult c = dsc::execute(dynamic_rm.uop, dsc::ExecInput{{}, 1, dynamic_rm.raw});
    bool ok = !static_rm.illegal && a.exception && a.cause == dsc::CauseIllegal && b.exception && !c.exception;
    if (!ok) std::printf("FAIL reserved rounding mode\n");
    (ok ? passed : failed)++;
  }

  // every compressed encoding that expands decodes as its expansion, with rvc set
  {
    int mismatches = 0;
    for (uint32_t bits = 0; bits < 0x10000; bits++) {
      if ((bits & 3) == 3) continue;
      uint32_t expanded = dsc::expand_compressed(static_cast<uint16_t>(bits));
      if (expanded == 0) continue;
      dsc::Decoded c = dsc::decode(Pc, bits);
      dsc::Decoded e = dsc::decode(Pc, expanded);
      dsc::Uop expected = e.uop;
      expected.rvc = true;
      if (c.illegal != e.illegal || !(c.uop == expected) || (expanded & 3) != 3) mismatches++;
    }
    if (mismatches) std::printf("FAIL %d compressed encodings differ from their expansion\n", mismatches);
    (mismatches == 0 ? passed : failed)++;
  }

  std::printf("decode: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
