// =============================================================================
// test_ports.cpp : port struct packing against the interface layout
// =============================================================================

#include <cstdio>
#include <cstring>
#include <random>

#include "engine_ports.h"

namespace {

using namespace dsc;

int passed = 0;
int failed = 0;

void expect(bool condition, const char *what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what);
  }
}

// ---------------------------------------------------------------------------
// Single fields at the documented bit positions
// ---------------------------------------------------------------------------

void fixed_positions() {
  uint32_t w[16];

  std::memset(w, 0, sizeof(w));
  Issue s;
  s.thread = 1;
  pack_issue(w, 0, s);
  expect(get_field(w, 195, 1) == 1, "issue thread at bit 195");

  std::memset(w, 0, sizeof(w));
  s = Issue{};
  s.rob_id = 0xa5;
  s.age = 0x1ff;
  s.fetch_id = 0x3c;
  s.load_bit_valid = true;
  s.load_bit = 9;
  s.poison = 0x8001;
  pack_issue(w, 0, s);
  expect(get_field(w, 187, 8) == 0xa5, "issue rob_id at 194:187");
  expect(get_field(w, 178, 9) == 0x1ff, "issue age at 186:178");
  expect(get_field(w, 68, 8) == 0x3c, "issue fetch_id at 75:68");
  expect(get_field(w, 4, 1) == 1 && get_field(w, 0, 4) == 9, "issue load bit at 4:0");
  expect(get_field(w, 5, 16) == 0x8001, "issue poison at 20:5");

  std::memset(w, 0, sizeof(w));
  Resolution r;
  r.rob_id = 0x81;
  r.mispredict = true;
  r.target = 0x4000000001ull;
  pack_resolution(w, 0, r);
  expect(get_field(w, 73, 8) == 0x81, "resolution rob_id at 80:73");
  expect(get_field(w, 40, 1) == 1, "resolution mispredict at 40");
  expect(get_field(w, 0, 39) == 0x4000000001ull, "resolution target at 38:0");

  std::memset(w, 0, sizeof(w));
  CommitLane c;
  c.rob_id = 0x7f;
  c.dst = AregRef::floating(3);
  c.tag = Ptag{true, 0xbe};
  c.store = true;
  pack_commit(w, 0, c);
  expect(get_field(w, 57, 8) == 0x7f, "commit rob_id at 64:57");
  expect(get_field(w, 11, 7) == 0x63, "commit dst at 17:11");
  expect(get_field(w, 2, 9) == 0x1be, "commit tag at 10:2");
  expect(get_field(w, 1, 1) == 1, "commit store at 1");

  std::memset(w, 0, sizeof(w));
  LateWake l{1, Ptag{true, 5}, 0x10};
  pack_late(w, LateWakeBits, l);
  expect(get_field(w, LateWakeBits + 18, 1) == 1, "late thread of lane 1");
  expect(get_field(w, LateWakeBits + 9, 9) == 0x105, "late tag of lane 1");
}

// ---------------------------------------------------------------------------
// Round trips at odd lane offsets
// ---------------------------------------------------------------------------

void round_trips() {
  std::mt19937_64 random(5);
  for (int n = 0; n < 2000; n++) {
    uint32_t w[64];
    std::memset(w, 0xff, sizeof(w));
    int lane = static_cast<int>(random() % 8);

    Issue s;
    s.thread = random() & 1;
    s.rob_id = random() & 0xff;
    s.age = random() & AgeMask;
    s.uop.pc = random() & ((1ull << PcWidth) - 1);
    s.uop.fu = static_cast<Fu>(random() % 13);
    s.uop.op = random() & 0xff;
    s.uop.dst = AregRef{true, (random() & 1) != 0, static_cast<uint8_t>(random() & 31)};
    s.uop.imm = Uimm{(random() & 1) != 0, static_cast<uint32_t>(random() & 0xfffff)};
    s.fetch_id = random() & 0xff;
    s.src_tag[1] = PtagRef{true, Ptag{(random() & 1) != 0, static_cast<unsigned>(random() & 0xff)}};
    s.dst_tag = PtagRef{true, Ptag{false, static_cast<unsigned>(random() & 0xff)}};
    s.ckpt = CkptRef{true, static_cast<unsigned>(random() & 15), static_cast<unsigned>(random() & 3)};
    s.poison = random() & 0xffff;
    pack_issue(w, IssueBits * lane, s);
    Issue back = unpack_issue(w, IssueBits * lane);
    bool same = back.thread == s.thread && back.rob_id == s.rob_id && back.age == s.age && back.uop == s.uop &&
                back.fetch_id == s.fetch_id && back.src_tag[1].tag == s.src_tag[1].tag &&
                back.dst_tag.tag == s.dst_tag.tag && back.ckpt.bits() == s.ckpt.bits() && back.poison == s.poison;
    expect(same, "issue round trip");

    Completion c;
    c.thread = random() & 1;
    c.rob_id = random() & 0xff;
    c.poison = random() & 0xffff;
    c.exception = true;
    c.cause = random() & 63;
    c.tval = random();
    pack_completion(w, CompletionBits * lane, c);
    Completion cb = unpack_completion(w, CompletionBits * lane);
    expect(cb.rob_id == c.rob_id && cb.tval == c.tval && cb.cause == c.cause && cb.poison == c.poison,
           "completion round trip");

    TrapReport t{1, random() & ((1ull << PcWidth) - 1), static_cast<unsigned>(random() & 63), random()};
    pack_trap(w, 0, t);
    TrapReport tb = unpack_trap(w, 0);
    expect(tb.pc == t.pc && tb.cause == t.cause && tb.tval == t.tval && tb.thread == 1, "trap round trip");
  }
}

}  // namespace

int main() {
  fixed_positions();
  round_trips();
  std::printf("ports: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
