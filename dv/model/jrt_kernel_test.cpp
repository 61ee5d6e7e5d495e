// Directed checks of the arithmetic kernels
#include <cstdio>
#include <cstring>
#include <initializer_list>

#include "jrt_kernels.h"
#include "jrt_softfloat.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char *name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s\n", name);
  }
}

void store32(uint8_t *bytes, uint32_t value) {
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(value >> (8 * i));
}

void make_triangle(uint8_t tri[64], const float v[9], uint32_t prim, bool opaque) {
  std::memset(tri, 0, 64);
  for (int i = 0; i < 9; i++) store32(tri + 4 * i, jrt::fp_bits(v[i]));
  store32(tri + 36, prim);
  tri[40] = opaque ? 1 : 0;
}

jrt::SetupRecord make_ray(float ox, float oy, float oz, float dx, float dy, float dz) {
  uint32_t org[3] = {jrt::fp_bits(ox), jrt::fp_bits(oy), jrt::fp_bits(oz)};
  uint32_t dir[3] = {jrt::fp_bits(dx), jrt::fp_bits(dy), jrt::fp_bits(dz)};
  return jrt::setup(org, dir);
}

// One child box [lo, hi] on every axis at scale 2^-6, origin at zero
void make_node(uint8_t node[64], int child, uint8_t lo, uint8_t hi, int type) {
  std::memset(node, 0, 64);
  for (int a = 0; a < 3; a++) node[12 + a] = 121;
  for (int a = 0; a < 3; a++) {
    node[16 + 6 * child + a] = lo;
    node[16 + 6 * child + 3 + a] = hi;
  }
  node[40 + child] = uint8_t(type);
}

double ratio(const jrt::TriResult &r) {
  return double(jrt::fp_value(r.t_num)) / double(jrt::fp_value(r.det));
}

}  // namespace

int main() {
  using namespace jrt;

  // Setup
  SetupRecord ray = make_ray(0.5f, -0.25f, -1.0f, 0.0f, 0.0f, 1.0f);
  check(ray.kz == 2 && ray.kx == 0 && ray.ky == 1, "setup axes +z");
  check(ray.inv[0] == kPosInf && ray.inv[2] == kOne, "setup reciprocals");
  SetupRecord down = make_ray(0, 0, 0, 0.5f, -2.0f, 1.0f);
  check(down.kz == 1 && down.kx == 0 && down.ky == 2, "setup winding swap");
  SetupRecord flushed = make_ray(0, 0, 0, fp_value(0x80000001u), 1.0f, 0.0f);
  check(flushed.dir[0] == 0x80000000u && flushed.inv[0] == kNegInf, "setup flush");

  // Triangle hit, miss and facing
  uint8_t tri[64];
  const float quad_a[9] = {-1, -1, 0, 1, -1, 0, 1, 1, 0};
  const float quad_b[9] = {-1, -1, 0, 1, 1, 0, -1, 1, 0};
  make_triangle(tri, quad_a, 7, true);
  TriResult hit = tri_test(tri, ray, 0, 0);
  check(hit.candidate && ratio(hit) == 1.0, "triangle hit t=1");
  check(!hit.front, "ray along the normal is back-facing");
  TriResult culled = tri_test(tri, ray, 8, 0);
  check(culled.skipped && !culled.candidate, "cull back");
  TriResult kept = tri_test(tri, ray, 8, 4);
  check(kept.candidate, "instance disables culling");
  TriResult flipped = tri_test(tri, ray, 16, 8);
  check(flipped.skipped, "flip facing then cull front");
  SetupRecord away = make_ray(2.0f, 0.25f, -1.0f, 0.0f, 0.0f, 1.0f);
  check(tri_test(tri, away, 0, 0).missed, "triangle miss");
  check(tri_test(tri, ray, 1 | 32, 0).skipped, "force opaque then cull opaque");

  // Shared diagonal of a quad is hit exactly once, both directions
  uint8_t tri_b[64];
  make_triangle(tri_b, quad_b, 8, true);
  const float points[4][2] = {{0, 0}, {0.5f, 0.5f}, {-0.25f, -0.25f}, {0.75f, 0.75f}};
  for (const auto &p : points) {
    for (float dz : {1.0f, -1.0f}) {
      SetupRecord diagonal = make_ray(p[0], p[1], -dz, 0, 0, dz);
      int hits = tri_test(tri, diagonal, 0, 0).candidate + tri_test(tri_b, diagonal, 0, 0).candidate;
      if (hits != 1) printf("  point %g %g dz %g: %d hits\n", p[0], p[1], dz, hits);
      check(hits == 1, "shared edge hit once");
    }
  }

  // Box test: child 0 covers [0, 1] on every axis
  uint8_t node[64];
  make_node(node, 0, 0, 64, 1);
  SetupRecord inside = make_ray(0.25f, 0.25f, -1.0f, 0.0f, 0.0f, 1.0f);
  BoxResult box = box_test(node, inside, 0, kPosInf);
  check(box.passing == 1 && box.order[0] == 0, "box pass axis-parallel");
  check(fp_le(box.child[0].entry, fp_bits(1.0f)), "box entry conservative");
  SetupRecord outside = make_ray(1.5f, 0.25f, -1.0f, 0.0f, 0.0f, 1.0f);
  check(box_test(node, outside, 0, kPosInf).passing == 0, "box fail axis-parallel");
  SetupRecord slanted = make_ray(-1.0f, 0.5f, 0.5f, 1.0f, 0.01f, 0.02f);
  BoxResult slant = box_test(node, slanted, 0, kPosInf);
  check(slant.passing == 1 && fp_le(slant.child[0].entry, fp_bits(1.0f)) &&
            fp_ge(slant.child[0].exit, fp_bits(2.0f)),
        "box pass slanted");
  check(box_test(node, slanted, 0, fp_bits(0.5f)).passing == 0, "box culled by distance");
  check(box_test(node, slanted, fp_bits(2.5f), kPosInf).passing == 0, "box behind tmin");
  SetupRecord on_face = make_ray(0.0f, 0.5f, 0.5f, 0.0f, 1.0f, 0.0f);
  check(box_test(node, on_face, 0, kPosInf).passing == 1, "origin on box face");

  // Scale field 255 is taken as an exact 2^128: a huge child box still passes
  uint8_t huge[64];
  make_node(huge, 0, 0, 1, 1);
  for (int a = 0; a < 3; a++) huge[12 + a] = 255;
  BoxResult wide = box_test(huge, slanted, 0, kPosInf);
  check(wide.passing == 1 && wide.child[0].exit == kPosInf, "scale field 255");
  BoxResult wide_axis = box_test(huge, inside, 0, kPosInf);
  check(wide_axis.passing == 1, "scale field 255 with an infinite reciprocal");

  // Both zeros give +0 in max, whatever the axis order
  uint8_t flat[64];
  make_node(flat, 0, 0, 64, 1);
  SetupRecord corner = make_ray(0.0f, 0.0f, 0.0f, 1.0f, 1.0f, 1.0f);
  BoxResult at_corner = box_test(flat, corner, 0, kPosInf);
  check(at_corner.passing == 1 && fp_le(at_corner.child[0].entry, 0), "origin on a box corner");

  // Stack rounding
  check(round_entry_rd19(0x3F800001u) == 0x3F800000u, "rd19 positive");
  check(round_entry_rd19(0xBF800001u) == 0xBF800010u, "rd19 negative");
  check(round_entry_rd19(0xFF7FFFFFu) == kNegInf, "rd19 overflow");

  // Ratio compare and culling refresh
  check(compare_ratio(fp_bits(1.0f), fp_bits(2.0f), fp_bits(-3.0f), fp_bits(-6.0f)) == 0, "ratio equal");
  check(compare_ratio(fp_bits(1.0f), fp_bits(3.0f), fp_bits(0.333333f), kOne) == 1, "ratio third");
  check(compare_ratio(fp_bits(5.0f), kOne, kPosInf, kOne) == -1, "ratio against +inf");
  check(recip_entry(0) == 4096 && recip_entry(1) == 4081 && recip_entry(128) == 2731 &&
            recip_entry(255) == 2053,
        "reciprocal table");
  check(cull_bound(fp_bits(1.0f), fp_bits(3.0f)) == 0x3EAAB000u, "cull bound of a third");
  check(cull_bound(fp_bits(-1.0f), fp_bits(-3.0f)) == 0x3EAAB000u, "cull bound of negative operands");
  check(cull_bound(fp_bits(1.0f), kOne) == kOne, "cull bound exact at one");
  check(cull_bound(0x7F7FFFFFu, fp_bits(0.5f)) == kPosInf, "cull bound overflow");
  check(cull_bound(0x00000001u, fp_bits(4.0f)) == 0x00000001u, "cull bound underflow");
  check(cull_bound(0x00000001u, 0x00000001u) == kOne, "cull bound of subnormals");
  check(cull_bound(kQuietNan, kOne) == kPosInf && cull_bound(kOne, 0x80000000u) == kPosInf &&
            cull_bound(kNegInf, kOne) == kPosInf && cull_bound(kOne, kPosInf) == 0 &&
            cull_bound(0x80000000u, kOne) == 0 && cull_bound(kOne, fp_bits(-2.0f)) == 0,
        "cull bound special rows");
  check(cull_bound(kPosInf, 0) == kPosInf && cull_bound(0, kNegInf) == 0, "cull bound row order");
  check(cull_refresh(kPosInf, fp_bits(1.0f), fp_bits(3.0f)) == 0x3EAAB000u, "cull refresh");
  check(cull_refresh(fp_bits(0.25f), fp_bits(1.0f), fp_bits(3.0f)) == fp_bits(0.25f), "cull keeps smaller");

  printf("kernels: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
