// Setup, box test, triangle test, exact ratio compare and culling refresh
#include "jrt_kernels.h"

#include <cstring>

#include "jrt_softfloat.h"

namespace jrt {

namespace {

uint32_t load32(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) |
         (uint32_t(bytes[2]) << 16) | (uint32_t(bytes[3]) << 24);
}

uint32_t magnitude(uint32_t a) { return a & 0x7FFFFFFFu; }

constexpr uint32_t kTwo = 0x40000000u;

// 2^(field-127) as FP32, exact for every field from 0 to 254
uint32_t power_of_two(int field) {
  if (field >= 255) return kPosInf;
  if (field >= 1) return uint32_t(field) << 23;
  int shift = 22 + field;
  if (shift < 0) return 0;
  return uint32_t(1) << shift;
}

// Small integers convert exactly
uint32_t from_byte(uint8_t q) {
  if (q == 0) return 0;
  int lead = 7;
  while (((q >> lead) & 1) == 0) lead--;
  uint32_t mant = (uint32_t(q) << (23 - lead)) & 0x7FFFFFu;
  return (uint32_t(127 + lead) << 23) | mant;
}

// NaN-neutral max and min that order -0 below +0, as IEEE 754-2019 maximum
// and minimum do, so the sign of a zero entry does not depend on axis order
bool ordered_below(uint32_t a, uint32_t b) {
  if (fp_is_zero(a) && fp_is_zero(b)) return fp_sign(a) && !fp_sign(b);
  return fp_lt(a, b);
}

uint32_t neutral_max(uint32_t a, uint32_t b) {
  if (fp_is_nan(a)) a = kNegInf;
  if (fp_is_nan(b)) b = kNegInf;
  return ordered_below(a, b) ? b : a;
}

uint32_t neutral_min(uint32_t a, uint32_t b) {
  if (fp_is_nan(a)) a = kPosInf;
  if (fp_is_nan(b)) b = kPosInf;
  return ordered_below(b, a) ? b : a;
}

struct Point2 {
  uint32_t x, y;
};

bool edge_owned(const Point2 &from, const Point2 &to) {
  if (fp_lt(from.y, to.y)) return true;
  return fp_eq(from.y, to.y) && fp_lt(to.x, from.x);
}

}  // namespace

uint32_t round_entry_rd19(uint32_t entry) {
  if (fp_is_nan(entry)) return entry;
  uint32_t low = entry & 0xFu;
  uint32_t kept = entry & ~0xFu;
  if (low != 0 && fp_sign(entry)) kept += 0x10u;
  return kept;
}

SetupRecord setup(const uint32_t org[3], const uint32_t dir[3]) {
  SetupRecord r;

  // Subnormal flush
  for (int i = 0; i < 3; i++) {
    r.org[i] = org[i];
    r.dir[i] = fp_is_subnormal(dir[i]) ? (dir[i] & 0x80000000u) : dir[i];
  }

  // Dominant axis and winding
  int kz = 0;
  for (int i = 1; i < 3; i++) {
    if (magnitude(r.dir[i]) > magnitude(r.dir[kz])) kz = i;
  }
  int kx = (kz + 1) % 3;
  int ky = (kx + 1) % 3;
  if (fp_sign(r.dir[kz])) {
    int swap = kx;
    kx = ky;
    ky = swap;
  }
  r.kx = kx;
  r.ky = ky;
  r.kz = kz;

  // Reciprocals and shear
  for (int i = 0; i < 3; i++) r.inv[i] = div_rne(kOne, r.dir[i]);
  r.sz = r.inv[kz];
  r.sx = mul_rne(r.dir[kx], r.sz);
  r.sy = mul_rne(r.dir[ky], r.sz);
  return r;
}

BoxResult box_test(const uint8_t node[64], const SetupRecord &ray,
                   uint32_t tmin, uint32_t tcull) {
  uint32_t origin[3];
  int exponent[3];
  uint32_t scale[3];
  for (int a = 0; a < 3; a++) {
    origin[a] = load32(node + 4 * a);
    exponent[a] = node[12 + a];
    scale[a] = power_of_two(exponent[a]);
  }

  // Offsets to the node origin and the widening
  uint32_t dl[3], dh[3];
  int widest = 0;
  for (int a = 0; a < 3; a++) {
    dl[a] = sub_rd(origin[a], ray.org[a]);
    dh[a] = sub_ru(origin[a], ray.org[a]);
    int field = int((dh[a] >> 23) & 0xFF);
    if (field == 0) field = 1;
    int m = field + 2;
    if (exponent[a] + 9 > m) m = exponent[a] + 9;
    if (m > widest) widest = m;
  }
  int k = widest - 16;
  if (k < 1) k = 1;
  if (k > 254) k = 254;
  uint32_t delta = power_of_two(k);

  // Per-axis constants
  uint32_t an[3], af[3], bn[3], bf[3];
  bool infinite[3], negative[3];
  for (int a = 0; a < 3; a++) {
    uint32_t wl = sub_rd(dl[a], delta);
    uint32_t wh = add_ru(dh[a], delta);
    infinite[a] = fp_is_inf(ray.inv[a]);
    negative[a] = !infinite[a] && fp_sign(ray.inv[a]);
    if (!infinite[a]) {
      uint32_t p = negative[a] ? wh : wl;
      uint32_t q = negative[a] ? wl : wh;
      an[a] = mul_rd(p, ray.inv[a]);
      af[a] = mul_ru(q, ray.inv[a]);
      if (exponent[a] == 255) {
        // 2^128 is no FP32 value, so scale in two exact-or-saturating steps
        bn[a] = mul_rd(mul_rd(ray.inv[a], power_of_two(254)), kTwo);
        bf[a] = mul_ru(mul_ru(ray.inv[a], power_of_two(254)), kTwo);
      } else {
        bn[a] = mul_rd(scale[a], ray.inv[a]);
        bf[a] = mul_ru(scale[a], ray.inv[a]);
      }
    } else {
      an[a] = wl;
      af[a] = wh;
      bn[a] = scale[a];
      bf[a] = scale[a];
    }
  }

  BoxResult result;
  for (int c = 0; c < 4; c++) {
    const uint8_t *bounds = node + 16 + 6 * c;
    uint8_t meta = node[40 + c];
    uint32_t near[3], far[3];
    bool axis_failed = false;
    for (int a = 0; a < 3; a++) {
      uint8_t qn = negative[a] ? bounds[3 + a] : bounds[a];
      uint8_t qf = negative[a] ? bounds[a] : bounds[3 + a];
      if (infinite[a] && exponent[a] == 255) {
        // Bound times 2^128 as doubled bound times 2^127, both exact until rounding
        uint32_t doubled_near = mul_rne(from_byte(qn), kTwo);
        uint32_t doubled_far = mul_rne(from_byte(qf), kTwo);
        near[a] = add_rd(an[a], mul_rd(doubled_near, power_of_two(254)));
        far[a] = add_ru(af[a], mul_ru(doubled_far, power_of_two(254)));
      } else {
        near[a] = add_rd(an[a], mul_rd(from_byte(qn), bn[a]));
        far[a] = add_ru(af[a], mul_ru(from_byte(qf), bf[a]));
      }
      if (infinite[a]) {
        if (!(fp_le(near[a], 0) && fp_ge(far[a], 0))) axis_failed = true;
        near[a] = kNegInf;
        far[a] = kPosInf;
      }
    }
    uint32_t entry = neutral_max(neutral_max(near[0], near[1]), near[2]);
    uint32_t exit = neutral_min(neutral_min(far[0], far[1]), far[2]);

    NodeChildResult &child = result.child[c];
    child.entry = entry;
    child.exit = exit;
    child.pass = (meta & 3) != 0 && !axis_failed && fp_le(entry, exit) &&
                 fp_ge(exit, tmin) && fp_le(entry, tcull);
    result.entry_rd19[c] = round_entry_rd19(entry);
  }

  // Order passing children by entry, ties by child index
  result.passing = 0;
  for (int c = 0; c < 4; c++) {
    result.order[c] = -1;
  }
  for (int c = 0; c < 4; c++) {
    if (!result.child[c].pass) continue;
    int position = result.passing;
    while (position > 0 &&
           fp_lt(result.child[c].entry,
                 result.child[result.order[position - 1]].entry)) {
      result.order[position] = result.order[position - 1];
      position--;
    }
    result.order[position] = c;
    result.passing++;
  }
  return result;
}

TriResult tri_test(const uint8_t tri[64], const SetupRecord &ray,
                   uint32_t ray_flags, uint32_t inst_flags) {
  TriResult r;
  std::memset(&r, 0, sizeof r);

  // Translate
  uint32_t rel[3][3];
  for (int v = 0; v < 3; v++) {
    for (int i = 0; i < 3; i++) {
      rel[v][i] = sub_rne(load32(tri + 12 * v + 4 * i), ray.org[i]);
    }
  }

  // Shear
  Point2 sheared[3];
  for (int v = 0; v < 3; v++) {
    sheared[v].x = sub_rne(rel[v][ray.kx], mul_rne(ray.sx, rel[v][ray.kz]));
    sheared[v].y = sub_rne(rel[v][ray.ky], mul_rne(ray.sy, rel[v][ray.kz]));
  }
  const Point2 &a = sheared[0];
  const Point2 &b = sheared[1];
  const Point2 &c = sheared[2];

  // Edge functions
  uint32_t u = sub_rne(mul_rne(c.x, b.y), mul_rne(c.y, b.x));
  uint32_t v = sub_rne(mul_rne(a.x, c.y), mul_rne(a.y, c.x));
  uint32_t w = sub_rne(mul_rne(b.x, a.y), mul_rne(b.y, a.x));
  r.u_num = u;
  r.v_num = v;

  // Tie-break and sign agreement
  uint32_t functions[3] = {u, v, w};
  bool owned[3] = {edge_owned(b, c), edge_owned(c, a), edge_owned(a, b)};
  bool any_positive = false;
  bool any_negative = false;
  bool missed = false;
  for (int e = 0; e < 3; e++) {
    uint32_t f = functions[e];
    if (fp_is_zero(f)) {
      if (!owned[e]) missed = true;
    } else if (fp_is_nan(f)) {
      missed = true;
    } else if (fp_sign(f)) {
      any_negative = true;
    } else {
      any_positive = true;
    }
  }
  if (any_positive && any_negative) missed = true;

  // Determinant and scaled distance
  uint32_t det = add_rne(add_rne(u, v), w);
  r.det = det;
  if (fp_is_zero(det)) missed = true;
  uint32_t az = mul_rne(ray.sz, rel[0][ray.kz]);
  uint32_t bz = mul_rne(ray.sz, rel[1][ray.kz]);
  uint32_t cz = mul_rne(ray.sz, rel[2][ray.kz]);
  uint32_t t = add_rne(add_rne(mul_rne(u, az), mul_rne(v, bz)), mul_rne(w, cz));
  r.t_num = t;
  uint32_t all[5] = {u, v, w, det, t};
  for (uint32_t value : all) {
    if (!fp_is_finite(value)) missed = true;
  }

  // Facing and opacity
  bool front = fp_gt(det, 0);
  if (inst_flags & 8u) front = !front;
  bool opaque;
  if (ray_flags & 1u) {
    opaque = true;
  } else if (ray_flags & 2u) {
    opaque = false;
  } else if (inst_flags & 1u) {
    opaque = true;
  } else if (inst_flags & 2u) {
    opaque = false;
  } else {
    opaque = (tri[40] & 1u) != 0;
  }
  r.front = front;
  r.opaque = opaque;

  // Culling
  bool skipped = false;
  if (!(inst_flags & 4u)) {
    if ((ray_flags & 8u) && !front) skipped = true;
    if ((ray_flags & 16u) && front) skipped = true;
  }
  if ((ray_flags & 32u) && opaque) skipped = true;
  if ((ray_flags & 64u) && !opaque) skipped = true;

  r.missed = missed;
  r.skipped = !missed && skipped;
  r.candidate = !missed && !skipped;
  return r;
}

namespace {

struct Ratio {
  int sign;       // -1, 0 or +1
  bool infinite;
  uint64_t sig;   // magnitude of T over det as sig_t * 2^exp_t / (sig_d * 2^exp_d)
  int exp;
  uint64_t den;
  int den_exp;
};

Ratio make_ratio(uint32_t t, uint32_t det) {
  Ratio r;
  r.infinite = false;
  r.sig = 0;
  r.exp = 0;
  r.den = 1;
  r.den_exp = 0;
  bool negative = fp_sign(t) != fp_sign(det);
  if (fp_is_zero(t)) {
    r.sign = 0;
    return r;
  }
  r.sign = negative ? -1 : 1;
  if (fp_is_inf(t) || fp_is_zero(det)) {
    r.infinite = true;
    return r;
  }
  if (fp_is_inf(det)) {
    r.sign = 0;
    return r;
  }
  uint32_t field_t = (t >> 23) & 0xFF;
  uint32_t field_d = (det >> 23) & 0xFF;
  r.sig = field_t ? ((t & 0x7FFFFF) | 0x800000) : (t & 0x7FFFFF);
  r.exp = field_t ? int(field_t) - 150 : -149;
  r.den = field_d ? ((det & 0x7FFFFF) | 0x800000) : (det & 0x7FFFFF);
  r.den_exp = field_d ? int(field_d) - 150 : -149;
  return r;
}

int bit_length(unsigned __int128 x) {
  int n = 0;
  while (x != 0) {
    x >>= 1;
    n++;
  }
  return n;
}

// Compare magnitudes of two finite nonzero ratios
int compare_magnitude(const Ratio &p, const Ratio &q) {
  unsigned __int128 left = (unsigned __int128)p.sig * q.den;
  unsigned __int128 right = (unsigned __int128)q.sig * p.den;
  int left_exp = p.exp + q.den_exp;
  int right_exp = q.exp + p.den_exp;
  int left_top = left_exp + bit_length(left);
  int right_top = right_exp + bit_length(right);
  if (left_top != right_top) return left_top < right_top ? -1 : 1;

  // Same leading position, so the exponents differ by less than 48
  if (left_exp > right_exp) {
    left <<= (left_exp - right_exp);
  } else {
    right <<= (right_exp - left_exp);
  }
  if (left == right) return 0;
  return left < right ? -1 : 1;
}

}  // namespace

int compare_ratio(uint32_t t1, uint32_t det1, uint32_t t2, uint32_t det2) {
  Ratio p = make_ratio(t1, det1);
  Ratio q = make_ratio(t2, det2);
  if (p.sign != q.sign) return p.sign < q.sign ? -1 : 1;
  if (p.sign == 0) return 0;
  int magnitude_order;
  if (p.infinite || q.infinite) {
    magnitude_order = p.infinite == q.infinite ? 0 : (p.infinite ? 1 : -1);
  } else {
    magnitude_order = compare_magnitude(p, q);
  }
  return p.sign > 0 ? magnitude_order : -magnitude_order;
}

uint32_t recip_entry(unsigned index) {
  return uint32_t(((1u << 20) + (256 + index) - 1) / (256 + index));
}

namespace {

// Significand in [2^23, 2^24) and unbiased exponent of a finite nonzero value
void split_normalized(uint32_t a, uint32_t &mant, int &exp) {
  uint32_t field = (a >> 23) & 0xFF;
  mant = a & 0x7FFFFFu;
  if (field != 0) {
    mant |= 0x800000u;
    exp = int(field) - 127;
    return;
  }
  exp = -126;
  while (mant < 0x800000u) {
    mant <<= 1;
    exp--;
  }
}

}  // namespace

uint32_t cull_bound(uint32_t t_num, uint32_t det) {
  if (fp_is_nan(t_num) || fp_is_nan(det)) return kPosInf;
  if (fp_is_zero(det)) return kPosInf;
  if (fp_is_inf(t_num)) return kPosInf;
  if (fp_is_inf(det)) return 0;
  if (fp_is_zero(t_num)) return 0;
  if (fp_sign(t_num) != fp_sign(det)) return 0;

  uint32_t mt, md;
  int et, ed;
  split_normalized(t_num, mt, et);
  split_normalized(det, md, ed);
  unsigned index = (md >> 15) - 256;
  uint64_t a = (mt + 0xFFFu) >> 12;
  uint64_t product = a * recip_entry(index);

  // B = product * 2^scale, with product in (2^22, 2^24]
  int scale = et - ed - 23;
  int lead = product >> 24 ? 24 : (product >> 23 ? 23 : 22);
  int exp = lead + scale;
  if (exp > 127) return kPosInf;
  if (exp >= -126) {
    uint32_t sig = uint32_t(product << (23 - lead));
    return (uint32_t(exp + 127) << 23) | (sig & 0x7FFFFFu);
  }

  // Subnormal: count units of 2^-149, rounding up
  int shift = -(scale + 149);
  if (shift <= 0) return uint32_t(product << -shift);
  if (shift >= 40) return 1;
  return uint32_t((product + (uint64_t(1) << shift) - 1) >> shift);
}

uint32_t cull_refresh(uint32_t old_cull, uint32_t t_num, uint32_t det) {
  uint32_t bound = cull_bound(t_num, det);
  return fp_lt(bound, old_cull) ? bound : old_cull;
}

bool instance_transform(const uint8_t inst[64], const uint32_t org[3],
                        const uint32_t dir[3], uint32_t org_out[3],
                        uint32_t dir_out[3]) {
  for (int r = 0; r < 3; r++) {
    const uint8_t *row = inst + 16 * r;
    uint32_t m0 = load32(row);
    uint32_t m1 = load32(row + 4);
    uint32_t m2 = load32(row + 8);
    uint32_t m3 = load32(row + 12);
    org_out[r] = add_rne(add_rne(add_rne(mul_rne(m0, org[0]), mul_rne(m1, org[1])),
                                 mul_rne(m2, org[2])),
                         m3);
    dir_out[r] = add_rne(add_rne(mul_rne(m0, dir[0]), mul_rne(m1, dir[1])),
                         mul_rne(m2, dir[2]));
  }

  // 2^-100 has the biased exponent 27
  uint32_t largest = 0;
  for (int i = 0; i < 3; i++) {
    if (!fp_is_finite(org_out[i]) || !fp_is_finite(dir_out[i])) return false;
    if (magnitude(dir_out[i]) > largest) largest = magnitude(dir_out[i]);
  }
  return largest >= (27u << 23);
}

}  // namespace jrt
