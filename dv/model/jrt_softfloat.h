// FP32 operations on bit patterns with a selectable rounding mode
#ifndef JRT_SOFTFLOAT_H
#define JRT_SOFTFLOAT_H

#include <cstdint>

namespace jrt {

// Encoding matches JRT_RM_* in jrt_defs.vh
enum RoundingMode : int { RNE = 0, RD = 1, RU = 2 };

constexpr uint32_t kQuietNan = 0x7FC00000u;
constexpr uint32_t kPosInf = 0x7F800000u;
constexpr uint32_t kNegInf = 0xFF800000u;
constexpr uint32_t kOne = 0x3F800000u;

uint32_t fp_add(uint32_t a, uint32_t b, RoundingMode rm);
uint32_t fp_sub(uint32_t a, uint32_t b, RoundingMode rm);
uint32_t fp_mul(uint32_t a, uint32_t b, RoundingMode rm);
uint32_t fp_div(uint32_t a, uint32_t b, RoundingMode rm);

inline uint32_t add_rne(uint32_t a, uint32_t b) { return fp_add(a, b, RNE); }
inline uint32_t add_rd(uint32_t a, uint32_t b) { return fp_add(a, b, RD); }
inline uint32_t add_ru(uint32_t a, uint32_t b) { return fp_add(a, b, RU); }
inline uint32_t sub_rne(uint32_t a, uint32_t b) { return fp_sub(a, b, RNE); }
inline uint32_t sub_rd(uint32_t a, uint32_t b) { return fp_sub(a, b, RD); }
inline uint32_t sub_ru(uint32_t a, uint32_t b) { return fp_sub(a, b, RU); }
inline uint32_t mul_rne(uint32_t a, uint32_t b) { return fp_mul(a, b, RNE); }
inline uint32_t mul_rd(uint32_t a, uint32_t b) { return fp_mul(a, b, RD); }
inline uint32_t mul_ru(uint32_t a, uint32_t b) { return fp_mul(a, b, RU); }
inline uint32_t div_rne(uint32_t a, uint32_t b) { return fp_div(a, b, RNE); }

// Classification and compare (+0 and -0 compare equal, NaN is unordered)
inline bool fp_is_nan(uint32_t a) { return (a & 0x7FFFFFFFu) > kPosInf; }
inline bool fp_is_inf(uint32_t a) { return (a & 0x7FFFFFFFu) == kPosInf; }
inline bool fp_is_finite(uint32_t a) { return (a & 0x7F800000u) != kPosInf; }
inline bool fp_is_zero(uint32_t a) { return (a & 0x7FFFFFFFu) == 0; }
inline bool fp_is_subnormal(uint32_t a) {
  return (a & 0x7F800000u) == 0 && (a & 0x007FFFFFu) != 0;
}
inline bool fp_sign(uint32_t a) { return (a >> 31) != 0; }
bool fp_lt(uint32_t a, uint32_t b);
bool fp_le(uint32_t a, uint32_t b);
inline bool fp_gt(uint32_t a, uint32_t b) { return fp_lt(b, a); }
inline bool fp_ge(uint32_t a, uint32_t b) { return fp_le(b, a); }
bool fp_eq(uint32_t a, uint32_t b);

// Conversions for test code only; the arithmetic above never uses the host FPU
uint32_t fp_bits(float value);
float fp_value(uint32_t bits);

// Observer called after every fp_div, used to log divides for an outside check
using DivObserver = void (*)(void *context, uint32_t a, uint32_t b,
                             uint32_t quotient, RoundingMode rm);
void set_div_observer(DivObserver observer, void *context);

}  // namespace jrt

#endif
