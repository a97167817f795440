// =============================================================================
// rv_float.cpp : exact-then-round binary32 and binary64 arithmetic
// =============================================================================

#include "rv_float.h"

namespace dsc::fp {

namespace {

using u128 = unsigned __int128;

enum class Kind { Zero, Finite, Inf, Qnan, Snan };

// value = sig * 2^exp for finite operands
struct Unpacked {
  Kind kind;
  bool sign;
  int exp;
  uint64_t sig;
};

// value in (sig * 2^exp, (sig + 1) * 2^exp) when sticky, else exactly sig * 2^exp
struct Exact {
  bool sign;
  int exp;
  u128 sig;
  bool sticky;
};

uint64_t mask_bits(int n) { return n >= 64 ? ~0ull : ((1ull << n) - 1); }

int bit_length(u128 x) {
  int n = 0;
  uint64_t high = static_cast<uint64_t>(x >> 64);
  if (high != 0) return 64 + (64 - __builtin_clzll(high));
  uint64_t low = static_cast<uint64_t>(x);
  if (low != 0) n = 64 - __builtin_clzll(low);
  return n;
}

u128 shift_right_jam(u128 x, int n, bool &sticky) {
  if (n <= 0) return x;
  if (n >= 128) {
    sticky |= x != 0;
    return 0;
  }
  sticky |= (x & ((static_cast<u128>(1) << n) - 1)) != 0;
  return x >> n;
}

Unpacked unpack(const Format &f, uint64_t a) {
  int fraction_bits = f.precision - 1;
  bool sign = ((a >> (f.total_bits() - 1)) & 1) != 0;
  uint64_t fraction = a & mask_bits(fraction_bits);
  int biased = static_cast<int>((a >> fraction_bits) & mask_bits(f.exponent_bits));
  int max_biased = (1 << f.exponent_bits) - 1;
  if (biased == max_biased) {
    if (fraction == 0) return {Kind::Inf, sign, 0, 0};
    bool quiet = ((fraction >> (fraction_bits - 1)) & 1) != 0;
    return {quiet ? Kind::Qnan : Kind::Snan, sign, 0, 0};
  }
  if (biased == 0) {
    if (fraction == 0) return {Kind::Zero, sign, 0, 0};
    return {Kind::Finite, sign, 1 - f.bias() - fraction_bits, fraction};
  }
  return {Kind::Finite, sign, biased - f.bias() - fraction_bits, fraction | (1ull << fraction_bits)};
}

uint64_t pack(const Format &f, bool sign, uint64_t biased, uint64_t fraction) {
  return (static_cast<uint64_t>(sign) << (f.total_bits() - 1)) | (biased << (f.precision - 1)) | fraction;
}

uint64_t infinity(const Format &f, bool sign) { return pack(f, sign, mask_bits(f.exponent_bits), 0); }
uint64_t zero(const Format &f, bool sign) { return pack(f, sign, 0, 0); }

uint64_t largest(const Format &f, bool sign) {
  return pack(f, sign, mask_bits(f.exponent_bits) - 1, mask_bits(f.precision - 1));
}

bool is_nan_kind(Kind k) { return k == Kind::Qnan || k == Kind::Snan; }

bool round_increment(unsigned rm, bool sign, bool odd, bool round_bit, bool sticky) {
  switch (rm) {
    case Rne: return round_bit && (sticky || odd);
    case Rtz: return false;
    case Rdn: return sign && (round_bit || sticky);
    case Rup: return !sign && (round_bit || sticky);
    case Rmm: return round_bit;
    default: return false;
  }
}

// Rounds the exact value to an integer multiple of 2^lsb
u128 round_at(const Exact &x, int lsb, unsigned rm, bool &inexact) {
  int shift = lsb - x.exp;
  u128 mant;
  bool round_bit = false;
  bool sticky = x.sticky;
  if (shift <= 0) {
    mant = x.sig << -shift;
  } else {
    bool below = false;
    mant = shift_right_jam(x.sig, shift - 1, below);
    round_bit = (mant & 1) != 0;
    mant >>= 1;
    sticky |= below;
  }
  inexact = round_bit || sticky;
  if (round_increment(rm, x.sign, (mant & 1) != 0, round_bit, sticky)) mant += 1;
  return mant;
}

uint64_t round_pack(const Format &f, const Exact &x, unsigned rm, unsigned &flags) {
  int p = f.precision;
  int min_exp = 1 - f.bias();
  int min_lsb = min_exp - (p - 1);
  int max_exp = f.bias();

  int unbounded_lsb = x.exp + bit_length(x.sig) - p;
  bool denormal = unbounded_lsb < min_lsb;
  int lsb = denormal ? min_lsb : unbounded_lsb;

  bool inexact = false;
  u128 mant = round_at(x, lsb, rm, inexact);
  if (mant >> p) {
    mant >>= 1;
    lsb += 1;
  }

  // overflow
  if (lsb + p - 1 > max_exp) {
    flags |= FlagOf | FlagNx;
    bool to_infinity = rm == Rne || rm == Rmm || (rm == Rdn && x.sign) || (rm == Rup && !x.sign);
    return to_infinity ? infinity(f, x.sign) : largest(f, x.sign);
  }

  // tininess after rounding, with an unbounded exponent
  if (denormal && inexact) {
    bool unused = false;
    u128 unbounded = round_at(x, unbounded_lsb, rm, unused);
    bool carried = (unbounded >> p) != 0;
    bool tiny = !(carried && unbounded_lsb + p == min_exp);
    if (tiny) flags |= FlagUf;
  }
  if (inexact) flags |= FlagNx;

  uint64_t m = static_cast<uint64_t>(mant);
  uint64_t hidden = 1ull << (p - 1);
  if (m < hidden) return pack(f, x.sign, 0, m);
  return pack(f, x.sign, static_cast<uint64_t>(lsb + p - 1 + f.bias()), m & (hidden - 1));
}

uint64_t nan_result(const Format &f, const Unpacked &a, const Unpacked &b, unsigned &flags) {
  if (a.kind == Kind::Snan || b.kind == Kind::Snan) flags |= FlagNv;
  return canonical_nan(f);
}

Exact exact_sum(bool sa, int ea, u128 ma, bool sb, int eb, u128 mb) {
  int top_a = ea + bit_length(ma);
  int top_b = eb + bit_length(mb);
  if (top_b > top_a) {
    bool ts = sa;
    sa = sb;
    sb = ts;
    int te = ea;
    ea = eb;
    eb = te;
    u128 tm = ma;
    ma = mb;
    mb = tm;
  }

  // larger operand's top bit at 125, the other aligned below it
  int normalize = 126 - bit_length(ma);
  ma <<= normalize;
  ea -= normalize;
  bool sticky = false;
  int distance = ea - eb;
  if (distance <= 0) {
    mb <<= -distance;
  } else {
    mb = shift_right_jam(mb, distance, sticky);
  }

  if (sa == sb) return {sa, ea, ma + mb, sticky};
  if (ma >= mb) {
    u128 diff = ma - mb;
    if (sticky) diff -= 1;
    return {sa, ea, diff, sticky};
  }
  return {sb, ea, mb - ma, sticky};
}

uint64_t finish_sum(const Format &f, const Exact &sum, unsigned rm, unsigned &flags) {
  if (sum.sig == 0 && !sum.sticky) return zero(f, rm == Rdn);
  return round_pack(f, sum, rm, flags);
}

uint64_t add_signed(const Format &f, uint64_t a, uint64_t b, bool negate_b, unsigned rm,
                    unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  ub.sign ^= negate_b;
  if (is_nan_kind(ua.kind) || is_nan_kind(ub.kind)) return nan_result(f, ua, ub, flags);
  if (ua.kind == Kind::Inf) {
    if (ub.kind == Kind::Inf && ua.sign != ub.sign) {
      flags |= FlagNv;
      return canonical_nan(f);
    }
    return infinity(f, ua.sign);
  }
  if (ub.kind == Kind::Inf) return infinity(f, ub.sign);
  if (ua.kind == Kind::Zero && ub.kind == Kind::Zero) {
    return zero(f, ua.sign == ub.sign ? ua.sign : rm == Rdn);
  }
  if (ua.kind == Kind::Zero) return round_pack(f, {ub.sign, ub.exp, ub.sig, false}, rm, flags);
  if (ub.kind == Kind::Zero) return round_pack(f, {ua.sign, ua.exp, ua.sig, false}, rm, flags);
  return finish_sum(f, exact_sum(ua.sign, ua.exp, ua.sig, ub.sign, ub.exp, ub.sig), rm, flags);
}

u128 integer_sqrt(u128 value, u128 &remainder) {
  u128 result = 0;
  u128 bit = static_cast<u128>(1) << 126;
  while (bit > value) bit >>= 2;
  while (bit != 0) {
    if (value >= result + bit) {
      value -= result + bit;
      result = (result >> 1) + bit;
    } else {
      result >>= 1;
    }
    bit >>= 2;
  }
  remainder = value;
  return result;
}

// ordered compare of two non-NaN encodings
bool ordered_less(const Format &f, uint64_t a, uint64_t b, bool or_equal) {
  uint64_t sign_bit = 1ull << (f.total_bits() - 1);
  uint64_t magnitude_a = a & ~sign_bit;
  uint64_t magnitude_b = b & ~sign_bit;
  bool sign_a = (a & sign_bit) != 0;
  bool sign_b = (b & sign_bit) != 0;
  if (magnitude_a == 0 && magnitude_b == 0) return or_equal;
  if (sign_a != sign_b) return sign_a;
  if (a == b) return or_equal;
  return sign_a ? magnitude_a > magnitude_b : magnitude_a < magnitude_b;
}

}  // namespace

// ---------------------------------------------------------------------------
// Special values
// ---------------------------------------------------------------------------

uint64_t canonical_nan(const Format &f) {
  return f.precision == Single.precision ? CanonicalNanSingle : CanonicalNanDouble;
}

bool is_nan(const Format &f, uint64_t a) { return is_nan_kind(unpack(f, a).kind); }

bool is_signaling(const Format &f, uint64_t a) { return unpack(f, a).kind == Kind::Snan; }

// ---------------------------------------------------------------------------
// Arithmetic
// ---------------------------------------------------------------------------

uint64_t add(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  return add_signed(f, a, b, false, rm, flags);
}

uint64_t sub(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  return add_signed(f, a, b, true, rm, flags);
}

uint64_t mul(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  if (is_nan_kind(ua.kind) || is_nan_kind(ub.kind)) return nan_result(f, ua, ub, flags);
  bool sign = ua.sign != ub.sign;
  if (ua.kind == Kind::Inf || ub.kind == Kind::Inf) {
    if (ua.kind == Kind::Zero || ub.kind == Kind::Zero) {
      flags |= FlagNv;
      return canonical_nan(f);
    }
    return infinity(f, sign);
  }
  if (ua.kind == Kind::Zero || ub.kind == Kind::Zero) return zero(f, sign);
  return round_pack(f, {sign, ua.exp + ub.exp, static_cast<u128>(ua.sig) * ub.sig, false}, rm, flags);
}

uint64_t div(const Format &f, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  if (is_nan_kind(ua.kind) || is_nan_kind(ub.kind)) return nan_result(f, ua, ub, flags);
  bool sign = ua.sign != ub.sign;
  if (ua.kind == Kind::Inf) {
    if (ub.kind == Kind::Inf) {
      flags |= FlagNv;
      return canonical_nan(f);
    }
    return infinity(f, sign);
  }
  if (ub.kind == Kind::Inf) return zero(f, sign);
  if (ub.kind == Kind::Zero) {
    if (ua.kind == Kind::Zero) {
      flags |= FlagNv;
      return canonical_nan(f);
    }
    flags |= FlagDz;
    return infinity(f, sign);
  }
  if (ua.kind == Kind::Zero) return zero(f, sign);

  int normalize = 127 - bit_length(ua.sig);
  u128 dividend = static_cast<u128>(ua.sig) << normalize;
  u128 quotient = dividend / ub.sig;
  bool sticky = (dividend % ub.sig) != 0;
  return round_pack(f, {sign, ua.exp - normalize - ub.exp, quotient, sticky}, rm, flags);
}

uint64_t sqrt(const Format &f, uint64_t a, unsigned rm, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  if (is_nan_kind(ua.kind)) return nan_result(f, ua, ua, flags);
  if (ua.kind == Kind::Zero) return a;
  if (ua.sign) {
    flags |= FlagNv;
    return canonical_nan(f);
  }
  if (ua.kind == Kind::Inf) return a;

  int normalize = 124 - bit_length(ua.sig);
  if (((ua.exp - normalize) & 1) != 0) normalize += 1;
  u128 remainder = 0;
  u128 root = integer_sqrt(static_cast<u128>(ua.sig) << normalize, remainder);
  return round_pack(f, {false, (ua.exp - normalize) / 2, root, remainder != 0}, rm, flags);
}

uint64_t fused(const Format &f, uint64_t a, uint64_t b, uint64_t c, bool negate_product,
               bool negate_addend, unsigned rm, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  Unpacked uc = unpack(f, c);
  bool infinite_times_zero = (ua.kind == Kind::Inf && ub.kind == Kind::Zero) ||
                             (ua.kind == Kind::Zero && ub.kind == Kind::Inf);
  if (is_nan_kind(ua.kind) || is_nan_kind(ub.kind) || is_nan_kind(uc.kind)) {
    if (ua.kind == Kind::Snan || ub.kind == Kind::Snan || uc.kind == Kind::Snan) flags |= FlagNv;
    if (infinite_times_zero && !is_nan_kind(ua.kind) && !is_nan_kind(ub.kind)) flags |= FlagNv;
    return canonical_nan(f);
  }
  if (infinite_times_zero) {
    flags |= FlagNv;
    return canonical_nan(f);
  }

  bool product_sign = (ua.sign != ub.sign) != negate_product;
  bool addend_sign = uc.sign != negate_addend;
  if (ua.kind == Kind::Inf || ub.kind == Kind::Inf) {
    if (uc.kind == Kind::Inf && addend_sign != product_sign) {
      flags |= FlagNv;
      return canonical_nan(f);
    }
    return infinity(f, product_sign);
  }
  if (uc.kind == Kind::Inf) return infinity(f, addend_sign);

  bool product_zero = ua.kind == Kind::Zero || ub.kind == Kind::Zero;
  if (product_zero) {
    if (uc.kind == Kind::Zero) return zero(f, product_sign == addend_sign ? product_sign : rm == Rdn);
    return round_pack(f, {addend_sign, uc.exp, uc.sig, false}, rm, flags);
  }
  u128 product = static_cast<u128>(ua.sig) * ub.sig;
  int product_exp = ua.exp + ub.exp;
  if (uc.kind == Kind::Zero) return round_pack(f, {product_sign, product_exp, product, false}, rm, flags);
  return finish_sum(f, exact_sum(product_sign, product_exp, product, addend_sign, uc.exp, uc.sig), rm, flags);
}

// ---------------------------------------------------------------------------
// Min, max, compare, classify
// ---------------------------------------------------------------------------

uint64_t min(const Format &f, uint64_t a, uint64_t b, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  if (ua.kind == Kind::Snan || ub.kind == Kind::Snan) flags |= FlagNv;
  if (is_nan_kind(ua.kind) && is_nan_kind(ub.kind)) return canonical_nan(f);
  if (is_nan_kind(ua.kind)) return b;
  if (is_nan_kind(ub.kind)) return a;
  return ordered_less(f, a, b, false) || (ua.kind == Kind::Zero && ub.kind == Kind::Zero && ua.sign) ? a : b;
}

uint64_t max(const Format &f, uint64_t a, uint64_t b, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  if (ua.kind == Kind::Snan || ub.kind == Kind::Snan) flags |= FlagNv;
  if (is_nan_kind(ua.kind) && is_nan_kind(ub.kind)) return canonical_nan(f);
  if (is_nan_kind(ua.kind)) return b;
  if (is_nan_kind(ub.kind)) return a;
  return ordered_less(f, b, a, false) || (ua.kind == Kind::Zero && ub.kind == Kind::Zero && !ua.sign) ? a : b;
}

bool equal(const Format &f, uint64_t a, uint64_t b, unsigned &flags) {
  Unpacked ua = unpack(f, a);
  Unpacked ub = unpack(f, b);
  if (ua.kind == Kind::Snan || ub.kind == Kind::Snan) flags |= FlagNv;
  if (is_nan_kind(ua.kind) || is_nan_kind(ub.kind)) return false;
  if (ua.kind == Kind::Zero && ub.kind == Kind::Zero) return true;
  return a == b;
}

bool less(const Format &f, uint64_t a, uint64_t b, unsigned &flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= FlagNv;
    return false;
  }
  return ordered_less(f, a, b, false);
}

bool less_equal(const Format &f, uint64_t a, uint64_t b, unsigned &flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= FlagNv;
    return false;
  }
  return ordered_less(f, a, b, true);
}

unsigned classify(const Format &f, uint64_t a) {
  Unpacked ua = unpack(f, a);
  switch (ua.kind) {
    case Kind::Inf: return ua.sign ? 1u << 0 : 1u << 7;
    case Kind::Zero: return ua.sign ? 1u << 3 : 1u << 4;
    case Kind::Snan: return 1u << 8;
    case Kind::Qnan: return 1u << 9;
    case Kind::Finite: break;
  }
  bool subnormal = ua.sig < (1ull << (f.precision - 1));
  if (subnormal) return ua.sign ? 1u << 2 : 1u << 5;
  return ua.sign ? 1u << 1 : 1u << 6;
}

// ---------------------------------------------------------------------------
// Conversions
// ---------------------------------------------------------------------------

uint64_t to_integer(const Format &f, uint64_t a, bool is_signed, bool is_64, unsigned rm,
                    unsigned &flags) {
  Unpacked ua = unpack(f, a);
  uint64_t signed_max = is_64 ? 0x7fffffffffffffffull : 0x7fffffffull;
  uint64_t signed_min = is_64 ? 0x8000000000000000ull : 0xffffffff80000000ull;
  uint64_t unsigned_max = ~0ull;
  uint64_t positive_limit = is_signed ? signed_max : (is_64 ? ~0ull : 0xffffffffull);

  auto invalid = [&](bool negative) -> uint64_t {
    flags |= FlagNv;
    if (is_signed) return negative ? signed_min : signed_max;
    return negative ? uint64_t{0} : unsigned_max;
  };

  if (is_nan_kind(ua.kind)) return invalid(false);
  if (ua.kind == Kind::Inf) return invalid(ua.sign);
  if (ua.kind == Kind::Zero) return 0;

  bool inexact = false;
  u128 magnitude;
  if (ua.exp >= 0) {
    if (ua.exp > 64) return invalid(ua.sign);
    magnitude = static_cast<u128>(ua.sig) << ua.exp;
  } else {
    magnitude = round_at({ua.sign, ua.exp, ua.sig, false}, 0, rm, inexact);
  }

  uint64_t result;
  if (ua.sign) {
    u128 limit = is_signed ? (static_cast<u128>(signed_max) + 1) : 0;
    if (magnitude > limit) return invalid(true);
    result = static_cast<uint64_t>(-static_cast<uint64_t>(magnitude));
  } else {
    if (magnitude > positive_limit) return invalid(false);
    result = static_cast<uint64_t>(magnitude);
  }
  if (inexact) flags |= FlagNx;
  if (!is_64) result = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(result)));
  return result;
}

uint64_t from_integer(const Format &f, uint64_t value, bool is_signed, bool is_64, unsigned rm,
                      unsigned &flags) {
  if (!is_64) {
    value = is_signed ? static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(value)))
                      : (value & 0xffffffffull);
  }
  bool sign = is_signed && static_cast<int64_t>(value) < 0;
  uint64_t magnitude = sign ? static_cast<uint64_t>(-value) : value;
  if (magnitude == 0) return zero(f, false);
  return round_pack(f, {sign, 0, magnitude, false}, rm, flags);
}

uint64_t convert(const Format &to, const Format &from, uint64_t a, unsigned rm, unsigned &flags) {
  Unpacked ua = unpack(from, a);
  if (is_nan_kind(ua.kind)) return nan_result(to, ua, ua, flags);
  if (ua.kind == Kind::Inf) return infinity(to, ua.sign);
  if (ua.kind == Kind::Zero) return zero(to, ua.sign);
  return round_pack(to, {ua.sign, ua.exp, ua.sig, false}, rm, flags);
}

}  // namespace dsc::fp
