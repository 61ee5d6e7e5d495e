// Culling bound of T / det, written from the specification in exact integer arithmetic
#pragma once

#include <cstdint>

namespace cull {

constexpr uint32_t kPosInf = 0x7F800000u;

// |x| = mantissa * 2^(exponent - 23) with the mantissa in [2^23, 2^24), x finite and nonzero
inline void normalize(uint32_t bits, uint64_t& mantissa, int& exponent) {
  uint32_t field = (bits >> 23) & 0xFF;
  mantissa = bits & 0x7FFFFF;
  exponent = int(field) - 127;
  if (field != 0) {
    mantissa |= 0x800000;
    return;
  }
  exponent = -126;
  while (mantissa < 0x800000) {
    mantissa <<= 1;
    exponent--;
  }
}

// value * 2^scale rounded toward plus infinity to FP32, value > 0
inline uint32_t round_up(uint64_t value, int scale) {
  int length = 64 - __builtin_clzll(value);
  int top = length - 1 + scale;
  if (top > 127) return kPosInf;
  int unit = top >= -126 ? top - 23 : -149;
  uint64_t mantissa;
  if (scale >= unit) {
    mantissa = value << (scale - unit);
  } else if (unit - scale >= 64) {
    mantissa = 1;
  } else {
    int shift = unit - scale;
    uint64_t lost = value & ((uint64_t(1) << shift) - 1);
    mantissa = (value >> shift) + (lost != 0);
  }
  if (mantissa == (uint64_t(1) << 24)) {
    mantissa >>= 1;
    unit++;
  }
  if (mantissa < 0x800000) return uint32_t(mantissa);
  int biased = unit + 150;
  if (biased > 254) return kPosInf;
  return (uint32_t(biased) << 23) | uint32_t(mantissa - 0x800000);
}

inline uint32_t table_entry(int index) {
  uint32_t divisor = 256 + index;
  return ((1u << 20) + divisor - 1) / divisor;
}

inline uint32_t bound(uint32_t t, uint32_t det) {
  uint32_t t_mag = t & 0x7FFFFFFFu;
  uint32_t det_mag = det & 0x7FFFFFFFu;
  if (t_mag > kPosInf || det_mag > kPosInf) return kPosInf;
  if (det_mag == 0) return kPosInf;
  if (t_mag == kPosInf) return kPosInf;
  if (det_mag == kPosInf) return 0;
  if (t_mag == 0) return 0;
  if ((t ^ det) >> 31) return 0;

  uint64_t mt, md;
  int et, ed;
  normalize(t_mag, mt, et);
  normalize(det_mag, md, ed);
  int index = int(md >> 15) - 256;
  uint64_t a = (mt + 4095) >> 12;
  uint64_t p = a * table_entry(index);
  return round_up(p, et - ed - 23);
}

}  // namespace cull
