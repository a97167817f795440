// =============================================================================
// fp.c : single and double kernels under every rounding mode
// =============================================================================

#include "test.h"

#define RM_RNE 0
#define RM_RTZ 1
#define RM_RDN 2
#define RM_RUP 3
#define RM_RMM 4

#define FLAG_NX 0x01
#define FLAG_UF 0x02
#define FLAG_OF 0x04
#define FLAG_DZ 0x08
#define FLAG_NV 0x10

#define VECTOR_LENGTH 64

static float vector_a[VECTOR_LENGTH];
static float vector_b[VECTOR_LENGTH];
static double matrix[8][8];
static double column[8];
static volatile uint64_t sink;

static inline void set_rounding(unsigned rm) { __asm__ volatile("fsrm %0" : : "r"(rm)); }

static inline unsigned read_flags(void) {
  unsigned flags;
  __asm__ volatile("frflags %0" : "=r"(flags));
  return flags;
}

static inline void clear_flags(void) { __asm__ volatile("fsflags zero"); }

static inline uint32_t float_bits(float x) {
  uint32_t bits;
  __asm__ volatile("fmv.x.w %0, %1" : "=r"(bits) : "f"(x));
  return bits;
}

static inline uint64_t double_bits(double x) {
  uint64_t bits;
  __asm__ volatile("fmv.x.d %0, %1" : "=r"(bits) : "f"(x));
  return bits;
}

static inline float float_from_bits(uint32_t bits) {
  float x;
  __asm__ volatile("fmv.w.x %0, %1" : "=f"(x) : "r"(bits));
  return x;
}

static inline double double_from_bits(uint64_t bits) {
  double x;
  __asm__ volatile("fmv.d.x %0, %1" : "=f"(x) : "r"(bits));
  return x;
}

static inline float divide_float(float a, float b) {
  float q;
  __asm__ volatile("fdiv.s %0, %1, %2" : "=f"(q) : "f"(a), "f"(b));
  return q;
}

static inline double divide_double(double a, double b) {
  double q;
  __asm__ volatile("fdiv.d %0, %1, %2" : "=f"(q) : "f"(a), "f"(b));
  return q;
}

static inline float add_float(float a, float b) {
  float s;
  __asm__ volatile("fadd.s %0, %1, %2" : "=f"(s) : "f"(a), "f"(b));
  return s;
}

static inline double multiply_double(double a, double b) {
  double p;
  __asm__ volatile("fmul.d %0, %1, %2" : "=f"(p) : "f"(a), "f"(b));
  return p;
}

static inline float multiply_float(float a, float b) {
  float p;
  __asm__ volatile("fmul.s %0, %1, %2" : "=f"(p) : "f"(a), "f"(b));
  return p;
}

static inline double sqrt_double(double a) {
  double r;
  __asm__ volatile("fsqrt.d %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static inline float sqrt_float(float a) {
  float r;
  __asm__ volatile("fsqrt.s %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static inline double fused_double(double a, double b, double c) {
  double r;
  __asm__ volatile("fmadd.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static inline float fused_negative_float(float a, float b, float c) {
  float r;
  __asm__ volatile("fnmsub.s %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

// kernels, rounding from frm
static uint64_t run_kernels(void) {
  uint64_t digest = 0;

  float dot = 0.0f;
  for (int i = 0; i < VECTOR_LENGTH; i++) dot += vector_a[i] * vector_b[i];
  digest = digest * 31 + float_bits(dot);

  for (int r = 0; r < 8; r++) {
    double sum = 0.0;
    for (int c = 0; c < 8; c++) sum += matrix[r][c] * column[c];
    digest = digest * 31 + double_bits(sum);
  }

  // Newton square root against fsqrt
  double estimate = 1.0;
  for (int i = 0; i < 8; i++) estimate = 0.5 * (estimate + 7.0 / estimate);
  digest = digest * 31 + double_bits(estimate - sqrt_double(7.0));

  // polynomial in single
  float x = 0.37f;
  float poly = 0.0f;
  static const float coefficients[6] = {1.0f, -0.5f, 0.25f, -0.125f, 0.0625f, -0.03125f};
  for (int i = 0; i < 6; i++) poly = poly * x + coefficients[i];
  digest = digest * 31 + float_bits(poly);

  // conversions
  for (int i = 0; i < 8; i++) {
    double d = (double)vector_a[i] * 1.0e6;
    int64_t l = (int64_t)d;
    int32_t w = (int32_t)(float)d;
    uint32_t wu = (uint32_t)(d < 0 ? -d : d);
    float back = (float)l;
    digest = digest * 31 + (uint64_t)l + (uint64_t)w + wu + float_bits(back);
    digest = digest * 31 + double_bits((double)(float)(d / 3.0));
  }

  digest = digest * 31 + double_bits(fused_double(matrix[1][2], column[3], -matrix[4][5]));
  digest = digest * 31 + float_bits(fused_negative_float(vector_a[3], vector_b[5], vector_a[7]));
  digest = digest * 31 + read_flags();
  return digest;
}

// rounding of one quotient in every mode, static and dynamic
static void check_rounding(void) {
  set_rounding(RM_RTZ);
  float third_down = divide_float(1.0f, 3.0f);
  set_rounding(RM_RUP);
  float third_up = divide_float(1.0f, 3.0f);
  CHECK(float_bits(third_up) == float_bits(third_down) + 1, 10);

  set_rounding(RM_RDN);
  float negative_down = divide_float(-1.0f, 3.0f);
  CHECK(float_bits(negative_down) == (float_bits(third_up) | 0x80000000u), 11);

  // a tie: 1 + 2^-24 in single
  float tiny = float_from_bits(0x33800000u);
  set_rounding(RM_RNE);
  CHECK(float_bits(add_float(1.0f, tiny)) == 0x3f800000u, 12);
  set_rounding(RM_RMM);
  CHECK(float_bits(add_float(1.0f, tiny)) == 0x3f800001u, 13);

  // static rounding modes in the encoding
  double a = 2.0;
  double b = 3.0;
  double q_rtz;
  double q_rup;
  __asm__ volatile("fdiv.d %0, %1, %2, rtz" : "=f"(q_rtz) : "f"(a), "f"(b));
  __asm__ volatile("fdiv.d %0, %1, %2, rup" : "=f"(q_rup) : "f"(a), "f"(b));
  CHECK(double_bits(q_rup) == double_bits(q_rtz) + 1, 14);

  int64_t converted;
  __asm__ volatile("fcvt.l.d %0, %1, rmm" : "=r"(converted) : "f"(2.5));
  CHECK(converted == 3, 15);
  __asm__ volatile("fcvt.l.d %0, %1, rne" : "=r"(converted) : "f"(2.5));
  CHECK(converted == 2, 16);
  __asm__ volatile("fcvt.l.d %0, %1, rdn" : "=r"(converted) : "f"(-2.5));
  CHECK(converted == -3, 17);
  set_rounding(RM_RNE);
}

// accrued exceptions and special values
static void check_flags(void) {
  clear_flags();
  divide_double(1.0, 3.0);
  CHECK(read_flags() == FLAG_NX, 20);

  clear_flags();
  divide_double(1.0, 0.0);
  CHECK(read_flags() == FLAG_DZ, 21);

  clear_flags();
  double root = sqrt_double(-1.0);
  CHECK(read_flags() == FLAG_NV, 22);
  CHECK(double_bits(root) == 0x7ff8000000000000ull, 23);

  clear_flags();
  multiply_double(double_from_bits(0x7fefffffffffffffull), 2.0);
  CHECK(read_flags() == (FLAG_OF | FLAG_NX), 24);

  clear_flags();
  float small = multiply_float(1.0e-30f, 1.0e-30f);
  CHECK(read_flags() == (FLAG_UF | FLAG_NX), 25);
  CHECK(float_bits(small) == 0, 26);

  // exact subnormal result raises nothing
  clear_flags();
  float exact = multiply_float(float_from_bits(0x00800000u), 0.5f);
  CHECK(read_flags() == 0, 27);
  CHECK(float_bits(exact) == 0x00400000u, 28);

  clear_flags();
  int32_t w;
  __asm__ volatile("fcvt.w.s %0, %1, rtz" : "=r"(w) : "f"(float_from_bits(0x7fc00000u)));
  CHECK(w == 0x7fffffff, 29);
  CHECK(read_flags() == FLAG_NV, 30);

  // signalling NaN in a quiet compare
  clear_flags();
  int equal;
  __asm__ volatile("feq.d %0, %1, %2" : "=r"(equal) : "f"(double_from_bits(0x7ff4000000000000ull)), "f"(1.0));
  CHECK(equal == 0 && read_flags() == FLAG_NV, 31);

  clear_flags();
  int less;
  __asm__ volatile("flt.s %0, %1, %2" : "=r"(less) : "f"(float_from_bits(0x7fc00000u)), "f"(1.0f));
  CHECK(less == 0 && read_flags() == FLAG_NV, 32);

  // NaN boxing: a single operand without its upper ones reads as the canonical NaN
  double unboxed = double_from_bits(0x000000003f800000ull);
  float sum;
  __asm__ volatile("fadd.s %0, %1, %1" : "=f"(sum) : "f"(unboxed));
  CHECK(float_bits(sum) == 0x7fc00000u, 33);
  uint64_t boxed = double_bits((double)0);
  __asm__ volatile("fmv.x.d %0, %1" : "=r"(boxed) : "f"(sum));
  CHECK(boxed == 0xffffffff7fc00000ull, 34);

  // min and max with NaN and signed zeros
  float minimum;
  __asm__ volatile("fmin.s %0, %1, %2" : "=f"(minimum) : "f"(float_from_bits(0x7fc00000u)), "f"(2.0f));
  CHECK(float_bits(minimum) == 0x40000000u, 35);
  __asm__ volatile("fmin.s %0, %1, %2" : "=f"(minimum) : "f"(0.0f), "f"(-0.0f));
  CHECK(float_bits(minimum) == 0x80000000u, 36);

  unsigned long class_bits;
  __asm__ volatile("fclass.d %0, %1" : "=r"(class_bits) : "f"(double_from_bits(0x8000000000000001ull)));
  CHECK(class_bits == 0x004, 37);

  // narrowing with overflow, and fused multiply-add with one rounding
  clear_flags();
  float narrowed = (float)double_from_bits(0x47f0000000000000ull);
  CHECK(float_bits(narrowed) == 0x7f800000u, 38);
  CHECK(read_flags() == (FLAG_OF | FLAG_NX), 39);
  double e = double_from_bits(0x3ff0000000000001ull);
  double fused = fused_double(e, e, -1.0);
  CHECK(double_bits(fused) == 0x3cc0000000000000ull, 40);
  clear_flags();
}

int main(void) {
  uint64_t state = 0x123456789abcdefull;
  for (int i = 0; i < VECTOR_LENGTH; i++) {
    vector_a[i] = (float)((int64_t)(next_random(&state) >> 40) - (1 << 23)) / 4096.0f;
    vector_b[i] = (float)((int64_t)(next_random(&state) >> 44)) / 65536.0f;
  }
  for (int r = 0; r < 8; r++) {
    column[r] = (double)(int64_t)(next_random(&state) >> 20) / 1.0e9;
    for (int c = 0; c < 8; c++) matrix[r][c] = (double)(int64_t)next_random(&state) / 3.0e18;
  }

  for (unsigned rm = RM_RNE; rm <= RM_RMM; rm++) {
    set_rounding(rm);
    clear_flags();
    sink = run_kernels();
  }
  set_rounding(RM_RNE);

  check_rounding();
  check_flags();
  return 0;
}
