// =============================================================================
// test_float.cpp : soft-float results and flags against the host FPU
// =============================================================================

#include <cfenv>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "rv_float.h"

namespace {

namespace fp = dsc::fp;

constexpr int Samples = 200000;

// host directed modes in RISC-V order; RMM has no host mode
const int HostModes[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};

uint64_t state = 0x853c49e6748fea9bull;

uint64_t next_random() {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

unsigned host_flags() {
  int raised = std::fetestexcept(FE_ALL_EXCEPT);
  unsigned flags = 0;
  if (raised & FE_INEXACT) flags |= fp::FlagNx;
  if (raised & FE_UNDERFLOW) flags |= fp::FlagUf;
  if (raised & FE_OVERFLOW) flags |= fp::FlagOf;
  if (raised & FE_DIVBYZERO) flags |= fp::FlagDz;
  if (raised & FE_INVALID) flags |= fp::FlagNv;
  return flags;
}

// operands biased toward the corners: zeros, subnormals, extremes, near-ties
uint64_t random_double() {
  uint64_t r = next_random();
  switch (r & 15) {
    case 0: return (r & 0x8000000000000000ull) | (next_random() & 0x000fffffffffffffull);
    case 1: return (r & 0x8000000000000000ull) | 0x7ff0000000000000ull | (r & 8 ? 0 : (next_random() & 0xfffffffffffffull) | 1);
    case 2: return (r & 0x8000000000000000ull) | ((0x7fdull + (r >> 60)) << 52) | (next_random() & 0xfffffffffffffull);
    case 3: return (r & 0x8000000000000000ull) | ((0x001ull + ((r >> 58) & 63)) << 52) | (next_random() & 0xfffffffffffffull);
    case 4: return r & 0x8000000000000000ull;
    case 5: return (r & 0x8000000000000000ull) | ((0x3ffull + ((r >> 59) & 7)) << 52) | (next_random() & 0xf0000000000ffull);
    default: return (r & 0x8000000000000000ull) | ((0x3c0ull + ((r >> 52) & 0x7f)) << 52) | (next_random() & 0xfffffffffffffull);
  }
}

uint32_t random_single() {
  uint64_t r = next_random();
  uint32_t sign = static_cast<uint32_t>(r >> 32) & 0x80000000u;
  uint32_t fraction = static_cast<uint32_t>(next_random()) & 0x7fffffu;
  switch (r & 15) {
    case 0: return sign | fraction;
    case 1: return sign | 0x7f800000u | (r & 8 ? 0 : fraction | 1);
    case 2: return sign | ((0xfdu + static_cast<uint32_t>((r >> 62) & 1)) << 23) | fraction;
    case 3: return sign | ((0x01u + static_cast<uint32_t>((r >> 58) & 31)) << 23) | fraction;
    case 4: return sign;
    case 5: return sign | ((0x7fu + static_cast<uint32_t>((r >> 60) & 7)) << 23) | (fraction & 0x7c000fu);
    default: return sign | ((0x60u + static_cast<uint32_t>((r >> 52) & 0x3f)) << 23) | fraction;
  }
}

double as_double(uint64_t bits) {
  double d;
  std::memcpy(&d, &bits, 8);
  return d;
}

uint64_t double_bits(double d) {
  uint64_t bits;
  std::memcpy(&bits, &d, 8);
  return bits;
}

float as_single(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

uint32_t single_bits(float f) {
  uint32_t bits;
  std::memcpy(&bits, &f, 4);
  return bits;
}

struct Tally {
  const char *name;
  long checked = 0;
  long failed = 0;
};

// NaN results compare as the canonical NaN, which the host does not produce
void compare(Tally &t, const fp::Format &f, uint64_t a, uint64_t b, uint64_t c, unsigned rm, uint64_t model,
             unsigned model_flags, uint64_t host, unsigned host_flag_bits, bool integer_result = false) {
  t.checked++;
  bool host_nan = !integer_result && fp::is_nan(f, host);
  bool same = host_nan ? model == fp::canonical_nan(f) : model == host;
  if (same && model_flags == host_flag_bits) return;
  if (t.failed++ < 5) {
    std::printf("  %s rm %u a %016llx b %016llx c %016llx: model %016llx/%02x host %016llx/%02x\n", t.name, rm,
                static_cast<unsigned long long>(a), static_cast<unsigned long long>(b),
                static_cast<unsigned long long>(c), static_cast<unsigned long long>(model), model_flags,
                static_cast<unsigned long long>(host), host_flag_bits);
  }
}

template <typename HostOp, typename ModelOp>
void run_double(Tally &t, int arity, HostOp host_op, ModelOp model_op) {
  for (int i = 0; i < Samples; i++) {
    unsigned rm = static_cast<unsigned>(i & 3);
    uint64_t a = random_double();
    uint64_t b = arity > 1 ? random_double() : 0;
    uint64_t c = arity > 2 ? random_double() : 0;
    std::fesetround(HostModes[rm]);
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile double va = as_double(a);
    volatile double vb = as_double(b);
    volatile double vc = as_double(c);
    double result = host_op(va, vb, vc);
    unsigned hf = host_flags();
    std::fesetround(FE_TONEAREST);
    unsigned mf = 0;
    uint64_t model = model_op(a, b, c, rm, mf);
    compare(t, fp::Double, a, b, c, rm, model, mf, double_bits(result), hf);
  }
}

template <typename HostOp, typename ModelOp>
void run_single(Tally &t, int arity, HostOp host_op, ModelOp model_op) {
  for (int i = 0; i < Samples; i++) {
    unsigned rm = static_cast<unsigned>(i & 3);
    uint32_t a = random_single();
    uint32_t b = arity > 1 ? random_single() : 0;
    uint32_t c = arity > 2 ? random_single() : 0;
    std::fesetround(HostModes[rm]);
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile float va = as_single(a);
    volatile float vb = as_single(b);
    volatile float vc = as_single(c);
    float result = host_op(va, vb, vc);
    unsigned hf = host_flags();
    std::fesetround(FE_TONEAREST);
    unsigned mf = 0;
    uint64_t model = model_op(a, b, c, rm, mf);
    compare(t, fp::Single, a, b, c, rm, model, mf, single_bits(result), hf);
  }
}

// Round to nearest, ties away: only exact ties differ from RNE
int check_rmm(Tally &t) {
  struct Case {
    uint64_t a, b, expected;
  };
  const Case cases[] = {
      {0x3ff0000000000000ull, 0x3ca0000000000000ull, 0x3ff0000000000001ull},
      {0xbff0000000000000ull, 0xbca0000000000000ull, 0xbff0000000000001ull},
      {0x3ff0000000000001ull, 0x3ca0000000000000ull, 0x3ff0000000000002ull},
      {0x3ff0000000000000ull, 0x3c90000000000000ull, 0x3ff0000000000000ull},
  };
  for (const Case &c : cases) {
    unsigned flags = 0;
    uint64_t r = fp::add(fp::Double, c.a, c.b, fp::Rmm, flags);
    t.checked++;
    if (r != c.expected || flags != fp::FlagNx) {
      t.failed++;
      std::printf("  rmm add %016llx + %016llx = %016llx/%02x\n", static_cast<unsigned long long>(c.a),
                  static_cast<unsigned long long>(c.b), static_cast<unsigned long long>(r), flags);
    }
  }
  return 0;
}

}  // namespace

int main() {
  using fp::Double;
  using fp::Single;
  Tally tallies[] = {{"add.d"}, {"sub.d"}, {"mul.d"}, {"div.d"}, {"sqrt.d"}, {"fma.d"},
                     {"add.s"}, {"mul.s"}, {"div.s"}, {"sqrt.s"}, {"fma.s"}, {"cvt.s.d"},
                     {"cvt.d.s"}, {"cvt.l.d"}, {"cvt.d.l"}, {"cvt.s.w"}, {"rmm"}};
  int k = 0;

  run_double(tallies[k++], 2, [](double a, double b, double) { return a + b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::add(Double, a, b, rm, f); });
  run_double(tallies[k++], 2, [](double a, double b, double) { return a - b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::sub(Double, a, b, rm, f); });
  run_double(tallies[k++], 2, [](double a, double b, double) { return a * b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::mul(Double, a, b, rm, f); });
  run_double(tallies[k++], 2, [](double a, double b, double) { return a / b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::div(Double, a, b, rm, f); });
  run_double(tallies[k++], 1, [](double a, double, double) { return std::sqrt(a); },
             [](uint64_t a, uint64_t, uint64_t, unsigned rm, unsigned &f) { return fp::sqrt(Double, a, rm, f); });
  run_double(tallies[k++], 3, [](double a, double b, double c) { return std::fma(a, b, c); },
             [](uint64_t a, uint64_t b, uint64_t c, unsigned rm, unsigned &f) {
               return fp::fused(Double, a, b, c, false, false, rm, f);
             });
  run_single(tallies[k++], 2, [](float a, float b, float) { return a + b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::add(Single, a, b, rm, f); });
  run_single(tallies[k++], 2, [](float a, float b, float) { return a * b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::mul(Single, a, b, rm, f); });
  run_single(tallies[k++], 2, [](float a, float b, float) { return a / b; },
             [](uint64_t a, uint64_t b, uint64_t, unsigned rm, unsigned &f) { return fp::div(Single, a, b, rm, f); });
  run_single(tallies[k++], 1, [](float a, float, float) { return std::sqrt(a); },
             [](uint64_t a, uint64_t, uint64_t, unsigned rm, unsigned &f) { return fp::sqrt(Single, a, rm, f); });
  run_single(tallies[k++], 3, [](float a, float b, float c) { return std::fmaf(a, b, c); },
             [](uint64_t a, uint64_t b, uint64_t c, unsigned rm, unsigned &f) {
               return fp::fused(Single, a, b, c, false, false, rm, f);
             });

  // narrowing and widening
  {
    Tally &t = tallies[k++];
    for (int i = 0; i < Samples; i++) {
      unsigned rm = static_cast<unsigned>(i & 3);
      uint64_t a = random_double();
      std::fesetround(HostModes[rm]);
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile double vd = as_double(a);
      volatile float narrowed = static_cast<float>(vd);
      unsigned hf = host_flags();
      std::fesetround(FE_TONEAREST);
      unsigned mf = 0;
      uint64_t model = fp::convert(Single, Double, a, rm, mf);
      compare(t, Single, a, 0, 0, rm, model, mf, single_bits(narrowed), hf);
    }
  }
  {
    Tally &t = tallies[k++];
    for (int i = 0; i < Samples; i++) {
      uint32_t a = random_single();
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile float vf = as_single(a);
      volatile double widened = static_cast<double>(vf);
      unsigned hf = host_flags();
      unsigned mf = 0;
      uint64_t model = fp::convert(Double, Single, a, fp::Rne, mf);
      compare(t, Double, a, 0, 0, fp::Rne, model, mf, double_bits(widened), hf);
    }
  }

  // double to 64-bit integer inside the range, and back
  {
    Tally &t = tallies[k++];
    for (int i = 0; i < Samples; i++) {
      unsigned rm = static_cast<unsigned>(i & 3);
      uint64_t a = random_double();
      double d = as_double(a);
      if (std::isnan(d) || std::fabs(d) >= 9.2e18) continue;
      std::fesetround(HostModes[rm]);
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile double vd = d;
      long long host = std::llrint(vd);
      unsigned hf = host_flags();
      std::fesetround(FE_TONEAREST);
      unsigned mf = 0;
      uint64_t model = fp::to_integer(Double, a, true, true, rm, mf);
      compare(t, Double, a, 0, 0, rm, model, mf, static_cast<uint64_t>(host), hf, true);
    }
  }
  {
    Tally &t = tallies[k++];
    for (int i = 0; i < Samples; i++) {
      unsigned rm = static_cast<unsigned>(i & 3);
      uint64_t v = next_random() >> (next_random() & 63);
      if (i & 4) v = static_cast<uint64_t>(-static_cast<int64_t>(v));
      std::fesetround(HostModes[rm]);
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile int64_t vi = static_cast<int64_t>(v);
      double host = static_cast<double>(vi);
      unsigned hf = host_flags();
      std::fesetround(FE_TONEAREST);
      unsigned mf = 0;
      uint64_t model = fp::from_integer(Double, v, true, true, rm, mf);
      compare(t, Double, v, 0, 0, rm, model, mf, double_bits(host), hf);
    }
  }
  {
    Tally &t = tallies[k++];
    for (int i = 0; i < Samples; i++) {
      unsigned rm = static_cast<unsigned>(i & 3);
      uint32_t v = static_cast<uint32_t>(next_random() >> (next_random() & 31));
      std::fesetround(HostModes[rm]);
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile int32_t vi = static_cast<int32_t>(v);
      float host = static_cast<float>(vi);
      unsigned hf = host_flags();
      std::fesetround(FE_TONEAREST);
      unsigned mf = 0;
      uint64_t model = fp::from_integer(Single, v, true, false, rm, mf);
      compare(t, Single, v, 0, 0, rm, model, mf, single_bits(host), hf);
    }
  }
  check_rmm(tallies[k++]);

  int passed = 0;
  int failed = 0;
  for (int i = 0; i < k; i++) {
    std::printf("%-4s %-8s %8ld checked %6ld mismatched\n", tallies[i].failed ? "FAIL" : "PASS", tallies[i].name,
                tallies[i].checked, tallies[i].failed);
    (tallies[i].failed ? failed : passed)++;
  }
  std::printf("float: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
