// FP32 add, sub, mul and div in integer arithmetic
#include "jrt_softfloat.h"

#include <cstring>

namespace jrt {

namespace {

thread_local DivObserver div_observer = nullptr;
thread_local void *div_observer_context = nullptr;

struct Unpacked {
  bool sign;
  int exp;        // value = sig * 2^exp
  uint32_t sig;   // 24-bit significand, zero for a zero
};

Unpacked unpack(uint32_t a) {
  Unpacked u;
  u.sign = fp_sign(a);
  uint32_t field = (a >> 23) & 0xFF;
  uint32_t mant = a & 0x7FFFFF;
  if (field == 0) {
    u.exp = -149;
    u.sig = mant;
  } else {
    u.exp = (int)field - 150;
    u.sig = mant | 0x800000;
  }
  return u;
}

// Normalize a subnormal significand so that bit 23 is set
void normalize(Unpacked &u) {
  while (u.sig != 0 && (u.sig & 0x800000) == 0) {
    u.sig <<= 1;
    u.exp -= 1;
  }
}

uint32_t overflow_result(bool sign, RoundingMode rm) {
  if (rm == RNE) return sign ? kNegInf : kPosInf;
  if (rm == RD) return sign ? kNegInf : 0x7F7FFFFFu;
  return sign ? 0xFF7FFFFFu : kPosInf;
}

// Round sig * 2^exp to FP32. sig is nonzero and its bit 0 already holds the
// sticky of anything below it, so at least two bits below the kept ones
// must be exact for the rounding to be correct.
uint32_t round_pack(bool sign, int exp, uint64_t sig, RoundingMode rm) {
  while ((sig >> 63) == 0) {
    sig <<= 1;
    exp -= 1;
  }

  // Unbiased exponent of the leading bit and the biased field
  int biased = exp + 63 + 127;
  int shift = 40;
  if (biased < 1) shift += 1 - biased;

  uint64_t kept;
  bool half_or_more;
  bool above_half;
  bool inexact;
  if (shift >= 65) {
    kept = 0;
    half_or_more = false;
    above_half = false;
    inexact = true;
  } else if (shift == 64) {
    kept = 0;
    half_or_more = true;
    above_half = (sig << 1) != 0;
    inexact = true;
  } else {
    kept = sig >> shift;
    uint64_t rest = sig & ((uint64_t(1) << shift) - 1);
    uint64_t half = uint64_t(1) << (shift - 1);
    half_or_more = rest >= half;
    above_half = rest > half;
    inexact = rest != 0;
  }

  bool increment = false;
  if (rm == RNE) {
    increment = above_half || (half_or_more && (kept & 1));
  } else if (rm == RD) {
    increment = sign && inexact;
  } else {
    increment = !sign && inexact;
  }
  kept += increment ? 1 : 0;

  // A carry out of the significand moves into the exponent field by itself
  uint64_t bits;
  if (biased < 1) {
    bits = kept;
  } else {
    bits = (uint64_t(biased - 1) << 23) + kept;
  }
  if (bits >= 0x7F800000u) return overflow_result(sign, rm);
  return (sign ? 0x80000000u : 0u) | uint32_t(bits);
}

uint32_t signed_zero(bool sign) { return sign ? 0x80000000u : 0u; }

}  // namespace

uint32_t fp_add(uint32_t a, uint32_t b, RoundingMode rm) {
  if (fp_is_nan(a) || fp_is_nan(b)) return kQuietNan;
  if (fp_is_inf(a) && fp_is_inf(b)) {
    return fp_sign(a) == fp_sign(b) ? a : kQuietNan;
  }
  if (fp_is_inf(a)) return a;
  if (fp_is_inf(b)) return b;

  bool a_zero = fp_is_zero(a);
  bool b_zero = fp_is_zero(b);
  if (a_zero && b_zero) {
    if (fp_sign(a) == fp_sign(b)) return a;
    return signed_zero(rm == RD);
  }
  if (a_zero) return b;
  if (b_zero) return a;

  Unpacked x = unpack(a);
  Unpacked y = unpack(b);
  if (x.exp < y.exp || (x.exp == y.exp && x.sig < y.sig)) {
    Unpacked swap = x;
    x = y;
    y = swap;
  }

  // Align to 38 bits below the larger operand's last bit
  int base = x.exp - 38;
  uint64_t big = uint64_t(x.sig) << 38;
  int distance = y.exp - base;
  uint64_t small;
  if (distance >= 0) {
    small = uint64_t(y.sig) << distance;
  } else if (distance > -40) {
    int right = -distance;
    small = uint64_t(y.sig) >> right;
    if ((uint64_t(y.sig) & ((uint64_t(1) << right) - 1)) != 0) small |= 1;
  } else {
    small = 1;
  }

  if (x.sign == y.sign) {
    return round_pack(x.sign, base, big + small, rm);
  }
  uint64_t difference = big - small;
  if (difference == 0) return signed_zero(rm == RD);
  return round_pack(x.sign, base, difference, rm);
}

uint32_t fp_sub(uint32_t a, uint32_t b, RoundingMode rm) {
  // Negating b is exact, and a NaN b gives the canonical NaN anyway
  return fp_add(a, b ^ 0x80000000u, rm);
}

uint32_t fp_mul(uint32_t a, uint32_t b, RoundingMode rm) {
  if (fp_is_nan(a) || fp_is_nan(b)) return kQuietNan;
  bool sign = fp_sign(a) != fp_sign(b);
  if (fp_is_inf(a) || fp_is_inf(b)) {
    if (fp_is_zero(a) || fp_is_zero(b)) return kQuietNan;
    return sign ? kNegInf : kPosInf;
  }
  if (fp_is_zero(a) || fp_is_zero(b)) return signed_zero(sign);

  Unpacked x = unpack(a);
  Unpacked y = unpack(b);
  uint64_t product = uint64_t(x.sig) * uint64_t(y.sig);
  return round_pack(sign, x.exp + y.exp, product, rm);
}

uint32_t fp_div(uint32_t a, uint32_t b, RoundingMode rm) {
  uint32_t result;
  bool sign = fp_sign(a) != fp_sign(b);
  if (fp_is_nan(a) || fp_is_nan(b)) {
    result = kQuietNan;
  } else if (fp_is_inf(a)) {
    result = fp_is_inf(b) ? kQuietNan : (sign ? kNegInf : kPosInf);
  } else if (fp_is_inf(b)) {
    result = signed_zero(sign);
  } else if (fp_is_zero(b)) {
    result = fp_is_zero(a) ? kQuietNan : (sign ? kNegInf : kPosInf);
  } else if (fp_is_zero(a)) {
    result = signed_zero(sign);
  } else {
    Unpacked x = unpack(a);
    Unpacked y = unpack(b);
    normalize(x);
    normalize(y);
    uint64_t dividend = uint64_t(x.sig) << 40;
    uint64_t quotient = dividend / y.sig;
    if (dividend % y.sig != 0) quotient |= 1;
    result = round_pack(sign, x.exp - 40 - y.exp, quotient, rm);
  }
  if (div_observer != nullptr) {
    div_observer(div_observer_context, a, b, result, rm);
  }
  return result;
}

bool fp_lt(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return false;
  if (fp_is_zero(a) && fp_is_zero(b)) return false;
  bool sa = fp_sign(a);
  bool sb = fp_sign(b);
  if (sa != sb) return sa;
  if (!sa) return a < b;
  return a > b;
}

bool fp_le(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return false;
  return !fp_lt(b, a);
}

bool fp_eq(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return false;
  if (fp_is_zero(a) && fp_is_zero(b)) return true;
  return a == b;
}

uint32_t fp_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float fp_value(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

void set_div_observer(DivObserver observer, void *context) {
  div_observer = observer;
  div_observer_context = context;
}

}  // namespace jrt
