// =============================================================================
// test_exec.cpp : execution units on hand-worked operand values
// =============================================================================

#include <cstdint>
#include <cstdio>

#include "rv_decode.h"
#include "rv_exec.h"

namespace {

constexpr uint64_t Pc = 0x80000100ull;

int passed = 0;
int failed = 0;

void check(bool condition, const char *what) {
  if (!condition) std::printf("FAIL %s\n", what);
  (condition ? passed : failed)++;
}

dsc::ExecResult run(uint32_t bits, uint64_t a, uint64_t b = 0, uint64_t c = 0, bool predicted = false,
                    unsigned frm = 0) {
  dsc::Decoded d = dsc::decode(Pc, bits);
  d.uop.pred_taken = predicted;
  return dsc::execute(d.uop, dsc::ExecInput{{a, b, c}, frm, d.raw});
}

}  // namespace

int main() {
  // branches: direction, target and mispredict against the prediction
  dsc::ExecResult r = run(0x80b570e3, 5, 3, 0, false);  // bgeu a0,a1,.-2048
  check(r.taken && r.target == Pc - 2048 && r.next_pc == Pc - 2048 && r.mispredict, "bgeu taken, predicted not");
  r = run(0x80b570e3, 3, 5, 0, false);
  check(!r.taken && r.next_pc == Pc + 4 && !r.mispredict, "bgeu not taken, predicted not");
  r = run(0x0000d201, 0, 0, 0, true);  // c.beqz a2,.-256
  check(r.taken && r.target == Pc - 256 && !r.mispredict && !r.writes, "c.beqz taken, predicted taken");
  r = run(0x0000d201, 7, 0, 0, true);
  check(!r.taken && r.next_pc == Pc + 2 && r.mispredict, "c.beqz fall-through is two bytes on");

  // jumps: link value and target
  r = run(0x008000ef, 0);  // jal ra,.+8
  check(r.writes && r.value == Pc + 4 && r.target == Pc + 8, "jal link and target");
  r = run(0x00009502, 0x80001235);  // c.jalr a0
  check(r.writes && r.value == Pc + 2 && r.target == 0x80001234ull, "c.jalr clears bit 0, links pc+2");
  r = run(0x0000affd, 0);  // c.j .+2046
  check(r.target == Pc + 2046 && !r.writes, "c.j to x0 writes nothing");

  // integer corner values
  r = run(0x02c5c533, 0x8000000000000000ull, ~0ull);  // div a0,a1,a2
  check(r.value == 0x8000000000000000ull, "div overflow");
  r = run(0x02c5f53b, 7, 0);  // remuw a0,a1,a2
  check(r.value == 7, "remuw by zero");
  r = run(0x02c59533, ~0ull, ~0ull);  // mulh
  check(r.value == 0, "mulh -1 * -1");
  r = run(0x41f5551b, 0x80000000ull);  // sraiw a0,a0,31
  check(r.value == ~0ull, "sraiw sign");
  r = run(0x00000297, 0);  // auipc t0,0
  check(r.value == Pc, "auipc");
  r = run(0x00007585, 0);  // c.lui a1,0xfffe1
  check(r.value == 0xfffffffffffe1000ull, "c.lui negative");

  // memory: address, size and store data
  r = run(0x0000e42e, 0x80002000ull, 0x1122334455667788ull);  // c.sdsp a1,8(sp)
  check(r.address == 0x80002008ull && r.size == 8 && r.store_data == 0x1122334455667788ull, "c.sdsp");
  r = run(0x00a52227, 0x80002000ull, 0xffffffff3f800000ull);  // fsw fa0,4(a0)
  check(r.address == 0x80002004ull && r.size == 4 && r.store_data == 0x3f800000ull, "fsw low word");
  r = run(0x00a52227, 0x80002002ull, 0);
  check(r.exception && r.cause == dsc::CauseStoreMisaligned && r.tval == 0x80002006ull, "fsw misaligned");
  dsc::Decoded lbu = dsc::decode(Pc, 0x0005c503);
  check(dsc::load_value(lbu.uop, 0xf0) == 0xf0, "lbu zero-extends");
  dsc::Decoded flw = dsc::decode(Pc, 0x00452507);  // flw fa0,4(a0)
  check(dsc::load_value(flw.uop, 0x3f800000u) == 0xffffffff3f800000ull, "flw NaN-boxes");

  // AMO
  dsc::Decoded amoadd = dsc::decode(Pc, 0x04b6252f);  // amoadd.w.aq a0,a1,(a2)
  check(dsc::amo_store_value(amoadd.uop, 0xffffffff, 2) == 1, "amoadd.w wraps in 32 bits");
  check(dsc::amo_result(amoadd.uop, 0x80000000u) == 0xffffffff80000000ull, "amoadd.w result sign-extends");
  r = run(0x04b6252f, 0x80002000ull, 5, 0);
  check(r.address == 0x80002000ull && r.size == 4 && r.store_data == 5 && !r.exception, "amoadd address");

  // CSR: rs1 x0 or zimm 0 does not write
  dsc::Decoded csrrs_zero = dsc::decode(Pc, 0x30002573);  // csrrs a0,mstatus,zero
  check(!dsc::csr_update(csrrs_zero.uop, 5, 0).write, "csrrs with x0 reads only");
  dsc::Decoded csrrsi = dsc::decode(Pc, 0x30046073);  // csrrsi zero,mstatus,8
  dsc::CsrUpdate update = dsc::csr_update(csrrsi.uop, 0x1, 0);
  check(update.write && update.value == 0x9 && dsc::csr_address(csrrsi.uop) == 0x300, "csrrsi");

  // FP through the units: NaN boxing and dynamic rounding
  r = run(0x00b50553, 0x000000003f800000ull, 0xffffffff3f800000ull);  // fadd.s fa0,fa0,fa1,rne
  check(r.value == 0xffffffff7fc00000ull && r.fflags == 0, "unboxed single reads as canonical NaN");
  r = run(0x1ac5f553, 0x3ff0000000000000ull, 0x4008000000000000ull, 0, false, 1);  // fdiv.d dyn, frm rtz
  check(r.value == 0x3fd5555555555555ull && r.fflags == 0x01, "fdiv.d under frm rtz");
  r = run(0x1ac5f553, 0x3ff0000000000000ull, 0x4008000000000000ull, 0, false, 3);
  check(r.value == 0x3fd5555555555556ull, "fdiv.d under frm rup");
  r = run(0xe0050553, 0x12345678fedcba98ull);  // fmv.x.w a0,fa0
  check(r.value == 0xfffffffffedcba98ull, "fmv.x.w ignores boxing");

  // ecall and ebreak
  r = run(0x00000073, 0);
  check(r.exception && r.cause == dsc::CauseEcallM && r.tval == 0, "ecall");
  r = run(0x00009002, 0);
  check(r.exception && r.cause == dsc::CauseBreakpoint && r.tval == Pc, "c.ebreak");

  std::printf("exec: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
