// =============================================================================
// test_uop_layout.cpp : C++ uop packing against the package layout
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vdsc_uop_probe.h"
#include "dsc_uop.h"
#include "verilated.h"

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const char *what, uint64_t seen, uint64_t expected) {
  checks++;
  if (condition) return;
  if (failures++ < 10) {
    std::printf("  %s: seen %llx expected %llx\n", what, static_cast<unsigned long long>(seen),
                static_cast<unsigned long long>(expected));
  }
}

uint64_t random_state = 0x243f6a8885a308d3ull;

uint64_t next_random() {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

dsc::AregRef random_ref() {
  uint64_t r = next_random();
  return dsc::AregRef{(r & 1) != 0, (r & 2) != 0, static_cast<uint8_t>((r >> 2) & 31)};
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto probe = std::make_unique<Vdsc_uop_probe>(context.get());

  // widths and codes
  probe->eval();
  expect(probe->uop_width == dsc::UopWidth, "uop_t width", probe->uop_width, dsc::UopWidth);
  expect(probe->imm_width == dsc::UimmWidth, "uimm_t width", probe->imm_width, dsc::UimmWidth);
  for (unsigned code = 0; code <= static_cast<unsigned>(dsc::Fu::Amo); code++) {
    uint64_t seen = (probe->fu_codes >> (4 * code)) & 0xf;
    expect(seen == code, "fu_e code", seen, code);
  }
  const uint8_t sys_ops[8] = {dsc::SysFence, dsc::SysFenceI, dsc::SysSfenceVma, dsc::SysEcall,
                              dsc::SysEbreak, dsc::SysMret, dsc::SysWfi, dsc::SysSret};
  for (unsigned i = 0; i < 8; i++) {
    uint64_t seen = (probe->sys_codes >> (8 * i)) & 0xff;
    expect(seen == sys_ops[i], "FuSys operation", seen, sys_ops[i]);
  }

  // random uops, field by field
  for (int n = 0; n < 20000; n++) {
    dsc::Uop u;
    u.pc = next_random() & ((1ull << dsc::PcWidth) - 1);
    u.rvc = next_random() & 1;
    u.fu = static_cast<dsc::Fu>(next_random() % 13);
    u.op = static_cast<uint8_t>(next_random());
    for (auto &s : u.src) s = random_ref();
    u.dst = random_ref();
    u.imm = dsc::Uimm{(next_random() & 1) != 0, static_cast<uint32_t>(next_random() & 0xfffff)};
    u.pred_taken = next_random() & 1;

    auto words = dsc::uop_words(u);
    for (int i = 0; i < dsc::UopWords; i++) probe->uop[i] = words[i];
    probe->eval();

    expect(probe->pc == u.pc, "pc", probe->pc, u.pc);
    expect(probe->rvc == u.rvc, "rvc", probe->rvc, u.rvc);
    expect(probe->fu == static_cast<unsigned>(u.fu), "fu", probe->fu, static_cast<unsigned>(u.fu));
    expect(probe->op == u.op, "op", probe->op, u.op);
    expect(probe->src0 == dsc::pack_areg_ref(u.src[0]), "src[0]", probe->src0, dsc::pack_areg_ref(u.src[0]));
    expect(probe->src1 == dsc::pack_areg_ref(u.src[1]), "src[1]", probe->src1, dsc::pack_areg_ref(u.src[1]));
    expect(probe->src2 == dsc::pack_areg_ref(u.src[2]), "src[2]", probe->src2, dsc::pack_areg_ref(u.src[2]));
    expect(probe->dst == dsc::pack_areg_ref(u.dst), "dst", probe->dst, dsc::pack_areg_ref(u.dst));
    expect(probe->imm_upper == u.imm.upper, "imm.upper", probe->imm_upper, u.imm.upper);
    expect(probe->imm_value == u.imm.value, "imm.value", probe->imm_value, u.imm.value);
    expect(probe->pred_taken == u.pred_taken, "pred_taken", probe->pred_taken, u.pred_taken);

    dsc::Uop back = dsc::uop_from_words(words.data());
    checks++;
    if (!(back == u)) failures++;
  }

  probe->final();
  std::printf("uop_layout: %d checks, %d passed, %d failed\n", checks, checks - failures, failures);
  std::printf("uop_layout: %d passed, %d failed\n", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
  return failures == 0 ? 0 : 1;
}
