// =============================================================================
// rv_float.h : IEEE 754 binary32 and binary64 arithmetic, RISC-V rules
// =============================================================================

#ifndef RV_FLOAT_H
#define RV_FLOAT_H

#include <cstdint>

namespace dsc::fp {

// ---------------------------------------------------------------------------
// Rounding modes and accrued exception flags
// ---------------------------------------------------------------------------

enum Rounding : unsigned { Rne = 0, Rtz = 1, Rdn = 2, Rup = 3, Rmm = 4 };

constexpr unsigned FlagNx = 0x01;
constexpr unsigned FlagUf = 0x02;
constexpr unsigned FlagOf = 0x04;
constexpr unsigned FlagDz = 0x08;
constexpr unsigned FlagNv = 0x10;

struct Format {
  int precision;
  int exponent_bits;
  int total_bits() const { return precision + exponent_bits; }
  int bias() const { return (1 << (exponent_bits - 1)) - 1; }
};

constexpr Format Single{24, 8};
constexpr Format Double{53, 11};

constexpr uint64_t CanonicalNanSingle = 0x7fc00000u;
constexpr uint64_t CanonicalNanDouble = 0x7ff8000000000000ull;
constexpr uint64_t BoxMask = 0xffffffff00000000ull;

uint64_t canonical_nan(const Format &f);
bool is_nan(const Format &f, uint64_t a);
bool is_signaling(const Format &f, uint64_t a);

// ---------------------------------------------------------------------------
// Operations on raw encodings; flags are ORed into the last argument
// ---------------------------------------------------------------------------

uint64_t add(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t sub(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t mul(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t div(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t sqrt(const Format &f, uint64_t a, unsigned rm, unsigned &flags);
uint64_t fused(const Format &f, uint64_t a, uint64_t b, uint64_t c, bool negate_product,
               bool negate_addend, unsigned rm, unsigned &flags);

uint64_t min(const Format &f, uint64_t a, uint64_t b, unsigned &flags);
uint64_t max(const Format &f, uint64_t a, uint64_t b, unsigned &flags);
bool equal(const Format &f, uint64_t a, uint64_t b, unsigned &flags);
bool less(const Format &f, uint64_t a, uint64_t b, unsigned &flags);
bool less_equal(const Format &f, uint64_t a, uint64_t b, unsigned &flags);
unsigned classify(const Format &f, uint64_t a);

// Integer results of 32-bit conversions are sign-extended to 64 bits
uint64_t to_integer(const Format &f, uint64_t a, bool is_signed, bool is_64, unsigned rm,
                    unsigned &flags);
uint64_t from_integer(const Format &f, uint64_t value, bool is_signed, bool is_64, unsigned rm,
                      unsigned &flags);
uint64_t convert(const Format &to, const Format &from, uint64_t a, unsigned rm, unsigned &flags);

}  // namespace dsc::fp

#endif
