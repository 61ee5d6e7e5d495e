// Testbench for jrt_box_pipe: exact conservativeness, directed corners and
// bit-exact agreement with the reference model's box test
#include <gmpxx.h>

#include <algorithm>
#include <cfenv>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_box_pipe.h"
#include "jrt_kernels.h"
#include "verilated.h"

// Declared weak so that a missing model is reported as a failure at run time
// instead of breaking the build
namespace jrt {
SetupRecord setup(const uint32_t org[3], const uint32_t dir[3]) __attribute__((weak));
BoxResult box_test(const uint8_t node[64], const SetupRecord &ray, uint32_t tmin,
                   uint32_t tcull) __attribute__((weak));
}  // namespace jrt

namespace {

constexpr int kLatency = 13;
constexpr uint32_t kPosInf = 0x7F800000u;
constexpr uint32_t kNegInf = 0xFF800000u;
constexpr uint32_t kMaxFloat = 0x7F7FFFFFu;

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

bool is_subnormal(uint32_t bits) {
  return (bits & 0x7F800000u) == 0 && (bits & 0x007FFFFFu) != 0;
}

// Setup as the specification states it, on the host FPU in its default mode
uint32_t flush(uint32_t bits) { return is_subnormal(bits) ? (bits & 0x80000000u) : bits; }

uint32_t reciprocal(uint32_t dir) {
  volatile float one = 1.0f;
  volatile float value = float_of(flush(dir));
  return bits_of(one / value);
}

// Node record
struct Node {
  uint8_t bytes[64];

  Node() { std::memset(bytes, 0, sizeof(bytes)); }
  void put32(int at, uint32_t value) {
    for (int i = 0; i < 4; i++) bytes[at + i] = uint8_t(value >> (8 * i));
  }
  uint32_t get32(int at) const {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++) value |= uint32_t(bytes[at + i]) << (8 * i);
    return value;
  }
  void set_origin(int axis, uint32_t bits) { put32(4 * axis, bits); }
  uint32_t origin(int axis) const { return get32(4 * axis); }
  void set_exp(int axis, int e) { bytes[12 + axis] = uint8_t(e); }
  int exp(int axis) const { return bytes[12 + axis]; }
  void set_bounds(int child, int axis, int low, int high) {
    bytes[16 + 6 * child + axis] = uint8_t(low);
    bytes[16 + 6 * child + 3 + axis] = uint8_t(high);
  }
  int low(int child, int axis) const { return bytes[16 + 6 * child + axis]; }
  int high(int child, int axis) const { return bytes[16 + 6 * child + 3 + axis]; }
  void set_meta(int child, int meta) { bytes[40 + child] = uint8_t(meta); }
  int meta(int child) const { return bytes[40 + child]; }
  int type(int child) const { return meta(child) & 3; }
  void set_offset(int child, uint32_t offset) { put32(48 + 4 * child, offset); }
  uint32_t offset(int child) const { return get32(48 + 4 * child); }
};

struct Case {
  uint64_t seed;
  std::string kind;
  Node node;
  uint32_t org[3];
  uint32_t dir[3];
  uint32_t inv[3];
  uint32_t tmin;
  uint32_t tcull;
  bool object;
  uint16_t tag;
};

struct Output {
  bool malformed;
  uint16_t tag;
  int count;
  int valid_bits;
  uint32_t code[4];
  uint32_t offset[4];
  uint32_t dist[4];
};

// Exact test: does the exact ray o + t d, t in [tmin, tcull], meet the
// closed box origin + q * 2^(e-127)?
mpq_class exact_value(uint32_t bits) { return mpq_class(double(float_of(bits))); }

mpq_class exact_scale(int e) {
  mpq_class scale(1);
  if (e >= 127) {
    mpz_mul_2exp(scale.get_num_mpz_t(), scale.get_num_mpz_t(), e - 127);
  } else {
    mpz_mul_2exp(scale.get_den_mpz_t(), scale.get_den_mpz_t(), 127 - e);
  }
  scale.canonicalize();
  return scale;
}

bool exact_enters(const Case &c, int child, const mpq_class &widen = mpq_class(0)) {
  mpq_class t_low = exact_value(c.tmin);
  bool high_open = (c.tcull == kPosInf);
  mpq_class t_high = high_open ? mpq_class(0) : exact_value(c.tcull);

  for (int axis = 0; axis < 3; axis++) {
    mpq_class base = exact_value(c.node.origin(axis));
    mpq_class scale = exact_scale(c.node.exp(axis));
    mpq_class low = base + scale * c.node.low(child, axis) - widen;
    mpq_class high = base + scale * c.node.high(child, axis) + widen;
    if (low > high) return false;
    mpq_class o = exact_value(c.org[axis]);
    uint32_t d_bits = flush(c.dir[axis]);
    if ((d_bits & 0x7FFFFFFFu) == 0) {
      if (o < low || o > high) return false;
      continue;
    }
    mpq_class d = exact_value(d_bits);
    mpq_class t_enter = (low - o) / d;
    mpq_class t_leave = (high - o) / d;
    if (d < 0) std::swap(t_enter, t_leave);
    if (t_enter > t_low) t_low = t_enter;
    if (high_open || t_leave < t_high) {
      t_high = t_leave;
      high_open = false;
    }
  }
  return high_open || t_low <= t_high;
}

// The specification's widening delta, with Dh rounded up on the host FPU
mpq_class spec_delta(const Case &c) {
  int widest = 0;
  std::fesetround(FE_UPWARD);
  for (int axis = 0; axis < 3; axis++) {
    volatile float node_origin = float_of(c.node.origin(axis));
    volatile float ray_origin = float_of(c.org[axis]);
    float offset = node_origin - ray_origin;
    int field = int((bits_of(offset) >> 23) & 0xFF);
    if (field == 0) field = 1;
    int reach = std::max(field + 2, c.node.exp(axis) + 9);
    widest = std::max(widest, reach);
  }
  std::fesetround(FE_TONEAREST);
  int k = std::min(std::max(widest - 16, 1), 254);
  return exact_scale(k);
}

// Independent expectations from the record format
uint32_t expected_code(int meta) {
  int type = meta & 3;
  if (type == 2) return uint32_t(((meta >> 2) & 7) + 1);
  if (type == 3) return 9;
  return 0;
}

bool expected_malformed(const Case &c) {
  for (int child = 0; child < 4; child++) {
    if (c.node.meta(child) & 0xE0) return true;
    if (c.object && c.node.type(child) == 3) return true;
  }
  return false;
}

std::string hex_node(const Node &node) {
  std::string text;
  char buffer[4];
  for (int i = 0; i < 64; i++) {
    std::snprintf(buffer, sizeof(buffer), "%02x", node.bytes[i]);
    text += buffer;
  }
  return text;
}

std::string describe(const Case &c) {
  char buffer[512];
  std::snprintf(buffer, sizeof(buffer),
                "seed %" PRIu64 " kind %s\n  node %s\n  org %08x %08x %08x dir %08x %08x "
                "%08x inv %08x %08x %08x tmin %08x tcull %08x object %d",
                c.seed, c.kind.c_str(), hex_node(c.node).c_str(), c.org[0], c.org[1], c.org[2],
                c.dir[0], c.dir[1], c.dir[2], c.inv[0], c.inv[1], c.inv[2], c.tmin, c.tcull,
                int(c.object));
  return buffer;
}

std::string describe(const Output &o) {
  std::string text;
  char buffer[96];
  std::snprintf(buffer, sizeof(buffer), "valid %x malformed %d", o.valid_bits, int(o.malformed));
  text += buffer;
  for (int lane = 0; lane < o.count; lane++) {
    std::snprintf(buffer, sizeof(buffer), " | child %u code %u dist %08x", o.offset[lane] & 3,
                  o.code[lane], o.dist[lane] << 4);
    text += buffer;
  }
  return text;
}

// Statistics over the run
struct Tally {
  long cases = 0;
  long failed = 0;
  long exact_pass = 0;
  long extra_pass = 0;
  long ordinary_exact_pass = 0;
  long ordinary_extra_pass = 0;
  long widened_drop = 0;
  std::string widened_example;
  long model_cases = 0;
  bool model_missing_reported = false;
};

bool model_available() { return jrt::box_test != nullptr && jrt::setup != nullptr; }

// Checks one result; returns the reasons for failure, empty when it passes
std::string check(const Case &c, const Output &o, Tally &tally) {
  std::string why;

  // Lane shape, tag and malformed flag
  if (o.valid_bits != (1 << o.count) - 1) why += "lanes not contiguous; ";
  if (o.tag != c.tag) why += "tag differs; ";
  if (o.malformed != expected_malformed(c)) why += "malformed flag differs; ";

  bool rtl_pass[4] = {false, false, false, false};
  for (int lane = 0; lane < o.count; lane++) {
    int child = int(o.offset[lane] & 3);
    if (o.offset[lane] != c.node.offset(child) || rtl_pass[child]) {
      why += "lane offset is not a distinct child; ";
      continue;
    }
    rtl_pass[child] = true;
    if (o.code[lane] != expected_code(c.node.meta(child))) why += "code differs; ";
    if (c.node.type(child) == 0) why += "empty child passed; ";
  }

  // An origin on a face widened by delta gives that child an entry of zero
  if (c.kind == "origin-on-widened-face") {
    bool zero = false;
    for (int lane = 0; lane < o.count; lane++) zero = zero || (o.dist[lane] & 0x7FFFFFFu) == 0;
    if (!zero) why += "no lane has an entry of zero; ";
  }

  // Conservativeness against the exact ray
  for (int child = 0; child < 4; child++) {
    if (c.node.type(child) == 0) continue;
    bool exact = exact_enters(c, child);
    bool ordinary = c.kind == "random" || c.kind == "random-coherent";
    tally.exact_pass += exact;
    if (ordinary) tally.ordinary_exact_pass += exact;
    if (ordinary && !exact && rtl_pass[child]) tally.ordinary_extra_pass++;
    if (exact && !rtl_pass[child]) {
      why += "child " + std::to_string(child) + " entered by the exact ray but culled; ";
    }
    if (!exact && rtl_pass[child]) tally.extra_pass++;
    if (!exact && !rtl_pass[child] && exact_enters(c, child, spec_delta(c))) {
      tally.widened_drop++;
      if (tally.widened_example.empty()) {
        tally.widened_example = describe(c) + "\n  child " + std::to_string(child);
      }
    }
  }

  // Bit-exact agreement with the reference model
  if (model_available()) {
    tally.model_cases++;
    jrt::SetupRecord record = jrt::setup(c.org, c.dir);
    for (int axis = 0; axis < 3; axis++) {
      if (record.inv[axis] != c.inv[axis]) why += "model setup gives another inv; ";
    }
    jrt::BoxResult model = jrt::box_test(c.node.bytes, record, c.tmin, c.tcull);
    char buffer[160];
    if (model.passing != o.count) {
      std::snprintf(buffer, sizeof(buffer), "model passes %d children, RTL %d; ", model.passing,
                    o.count);
      why += buffer;
    }
    for (int lane = 0; lane < 4 && lane < model.passing && lane < o.count; lane++) {
      int child = model.order[lane];
      if (child < 0 || child > 3) {
        why += "model order out of range; ";
        break;
      }
      if (c.node.offset(child) != o.offset[lane]) {
        std::snprintf(buffer, sizeof(buffer), "lane %d: model child %d, RTL child %u; ", lane,
                      child, o.offset[lane] & 3);
        why += buffer;
      } else if ((model.entry_rd19[child] >> 4) != o.dist[lane]) {
        std::snprintf(buffer, sizeof(buffer),
                      "lane %d: model entry %08x (unrounded %08x), RTL %08x; ", lane,
                      model.entry_rd19[child], model.child[child].entry, o.dist[lane] << 4);
        why += buffer;
      }
    }
  }
  return why;
}

// Random sources
struct Random {
  std::mt19937_64 engine;
  explicit Random(uint64_t seed) : engine(seed) {}
  uint64_t bits() { return engine(); }
  int range(int low, int high) { return low + int(bits() % uint64_t(high - low + 1)); }
  bool chance(int percent) { return range(0, 99) < percent; }
  // Uniform in [0, 1) with 24 bits
  double unit() { return double(bits() >> 40) / double(1 << 24); }
  // Signed value of magnitude about 2^scale
  float around(int scale) {
    double value = std::ldexp(unit() * 2.0 - 1.0, scale);
    return float(value);
  }
};

// Node with random children around a centre and a scale exponent
bool random_node(Random &random, Node &node, int scale_exp) {
  bool extreme = false;
  for (int axis = 0; axis < 3; axis++) {
    int e = scale_exp - 8 + random.range(-2, 2) + 127;
    if (e < 0) e = 0;
    if (e > 255) e = 255;
    node.set_exp(axis, e);
    float origin = random.around(scale_exp + random.range(-1, 1));
    node.set_origin(axis, bits_of(origin));
    // Scale fields and origins at the ends of the range now and then
    if (random.chance(2)) {
      const int extremes[] = {0, 1, 254, 255};
      node.set_exp(axis, extremes[random.range(0, 3)]);
      extreme = true;
    }
    if (random.chance(1)) {
      node.set_origin(axis, kMaxFloat | (random.chance(50) ? 0x80000000u : 0));
      extreme = true;
    }
  }
  for (int child = 0; child < 4; child++) {
    for (int axis = 0; axis < 3; axis++) {
      int a = random.range(0, 255);
      int b = random.range(0, 255);
      if (random.chance(10)) b = a;
      if (a > b && !random.chance(3)) std::swap(a, b);
      node.set_bounds(child, axis, a, b);
    }
    int type = random.chance(10) ? 0 : random.range(1, 3);
    int meta = type | (random.range(0, 7) << 2);
    if (random.chance(2)) meta |= random.range(1, 7) << 5;
    node.set_meta(child, meta);
    node.set_offset(child, (uint32_t(random.bits()) & ~3u) | uint32_t(child));
  }
  return extreme;
}

// Exact position of a box corner when it is a binary32 value, else rounded
float box_point(const Node &node, int child, int axis, double fraction) {
  double base = double(float_of(node.origin(axis)));
  double scale = std::ldexp(1.0, node.exp(axis) - 127);
  double low = node.low(child, axis);
  double high = node.high(child, axis);
  return float(base + scale * (low + (high - low) * fraction));
}

void finish_ray(Case &c) {
  for (int axis = 0; axis < 3; axis++) c.inv[axis] = reciprocal(c.dir[axis]);
}

// Ray aimed at a random point of a child box, or at a face, edge or corner
void random_ray(Random &random, Case &c, int scale_exp, const float *coherent) {
  const Node &node = c.node;
  int child = random.range(0, 3);
  float target[3];
  for (int axis = 0; axis < 3; axis++) {
    double fraction = random.unit();
    int pick = random.range(0, 9);
    if (pick == 0) fraction = 0.0;
    if (pick == 1) fraction = 1.0;
    target[axis] = box_point(node, child, axis, fraction);
  }
  bool inside = random.chance(15);
  for (int axis = 0; axis < 3; axis++) {
    float dir;
    if (coherent != nullptr) {
      dir = coherent[axis] * (1.0f + random.around(-8));
    } else {
      dir = random.around(0);
    }
    if (random.chance(4)) dir = 0.0f;
    if (random.chance(1)) dir = -0.0f;
    if (random.chance(1)) dir = std::ldexp(random.around(0), -126);
    c.dir[axis] = bits_of(dir);
  }
  if ((c.dir[0] & 0x7FFFFFFF) == 0 && (c.dir[1] & 0x7FFFFFFF) == 0 &&
      (c.dir[2] & 0x7FFFFFFF) == 0) {
    c.dir[random.range(0, 2)] = bits_of(1.0f);
  }
  // Direction scaled with the scene now and then, to move inv far from 1
  if (random.chance(20)) {
    int shift = random.range(-60, 60);
    for (int axis = 0; axis < 3; axis++) {
      c.dir[axis] = bits_of(float(std::ldexp(double(float_of(c.dir[axis])), shift)));
    }
  }
  double distance = inside ? 0.0 : std::ldexp(0.5 + random.unit(), scale_exp + random.range(-2, 3));
  for (int axis = 0; axis < 3; axis++) {
    double d = double(float_of(c.dir[axis]));
    double length = std::fabs(double(float_of(c.dir[0]))) + std::fabs(double(float_of(c.dir[1]))) +
                    std::fabs(double(float_of(c.dir[2])));
    c.org[axis] = bits_of(float(double(target[axis]) - d / length * distance));
    if (inside && random.chance(50)) {
      c.org[axis] = bits_of(float(double(target[axis]) + std::ldexp(random.unit() - 0.5, scale_exp - 6)));
    }
  }
  if (random.chance(5)) {
    for (int axis = 0; axis < 3; axis++) c.org[axis] = bits_of(random.around(scale_exp + 2));
  }
  // Intake admits finite origins only, so an aim point past the range is
  // pulled back to the largest value
  for (int axis = 0; axis < 3; axis++) {
    if ((c.org[axis] & 0x7F800000u) == 0x7F800000u) {
      c.org[axis] = (c.org[axis] & 0x80000000u) | kMaxFloat;
    }
  }
  finish_ray(c);

  // Limits
  c.tmin = 0;
  if (random.chance(20)) c.tmin = bits_of(std::fabs(random.around(scale_exp - 1)));
  c.tcull = kPosInf;
  if (random.chance(40)) c.tcull = bits_of(std::fabs(random.around(scale_exp + random.range(-4, 4))));
  if (random.chance(5)) c.tcull = c.tmin;
  c.object = random.chance(20);
}

// Directed cases
struct Directed {
  std::vector<Case> cases;
  uint64_t next_seed = 1;

  Case &add(const char *kind) {
    cases.emplace_back();
    Case &c = cases.back();
    c.seed = next_seed++;
    c.kind = kind;
    c.tmin = 0;
    c.tcull = kPosInf;
    c.object = false;
    c.tag = 0;
    for (int axis = 0; axis < 3; axis++) {
      c.org[axis] = 0;
      c.dir[axis] = 0;
    }
    return c;
  }
};

// A unit node: origin 0, scale 2^-4, four children of distinct boxes
Node unit_node() {
  Node node;
  for (int axis = 0; axis < 3; axis++) {
    node.set_origin(axis, bits_of(0.0f));
    node.set_exp(axis, 127 - 4);
  }
  for (int child = 0; child < 4; child++) {
    for (int axis = 0; axis < 3; axis++) node.set_bounds(child, axis, 16 + 32 * child, 48 + 32 * child);
    node.set_meta(child, 1);
    node.set_offset(child, 0x1000u * uint32_t(child + 1) | uint32_t(child));
  }
  return node;
}

void set_ray(Case &c, float ox, float oy, float oz, float dx, float dy, float dz) {
  c.org[0] = bits_of(ox);
  c.org[1] = bits_of(oy);
  c.org[2] = bits_of(oz);
  c.dir[0] = bits_of(dx);
  c.dir[1] = bits_of(dy);
  c.dir[2] = bits_of(dz);
  finish_ray(c);
}

std::vector<Case> directed_cases() {
  Directed list;
  // Child c of the unit node spans [1 + 2c, 3 + 2c] on every axis

  // Axis-parallel rays, origin inside, on and outside the zero-direction slabs
  const float offsets[] = {2.0f, 1.0f, 3.0f, 0.999999f, 3.000001f, 0.5f, 8.0f};
  for (int axis = 0; axis < 3; axis++) {
    for (float sign : {1.0f, -1.0f}) {
      for (float position : offsets) {
        Case &c = list.add("axis-parallel");
        c.node = unit_node();
        float o[3] = {position, position, position};
        float d[3] = {0.0f, 0.0f, 0.0f};
        d[axis] = sign;
        o[axis] = sign > 0 ? -4.0f : 16.0f;
        set_ray(c, o[0], o[1], o[2], d[0], d[1], d[2]);
      }
    }
  }
  // Two zero components of opposite zero signs
  for (float zero : {0.0f, -0.0f}) {
    Case &c = list.add("axis-parallel-signed-zero");
    c.node = unit_node();
    set_ray(c, 1.0f, 3.0f, -2.0f, zero, -zero, 1.0f);
  }

  // Origins on faces, edges and corners, for several directions and tmin 0
  for (int child = 0; child < 4; child++) {
    float low = 1.0f + 2.0f * child;
    float high = 3.0f + 2.0f * child;
    float middle = 2.0f + 2.0f * child;
    const float points[][3] = {
        {low, middle, middle},  {high, middle, middle}, {middle, low, middle},
        {low, low, middle},     {high, low, high},      {low, low, low},
        {high, high, high},     {low, high, low},       {middle, middle, high},
    };
    const float directions[][3] = {
        {1, 0, 0}, {-1, 0, 0}, {0, 1, 0}, {1, 1, 1}, {-1, -1, -1}, {-1, 2, -3}, {0, 0, -1},
    };
    for (const auto &point : points) {
      for (const auto &dir : directions) {
        Case &c = list.add("origin-on-boundary");
        c.node = unit_node();
        set_ray(c, point[0], point[1], point[2], dir[0], dir[1], dir[2]);
      }
    }
  }

  // Origins on a face widened by delta (2^-11 here), which give that child an
  // entry of zero. On the stored face itself the entry is -delta * |inv|.
  for (int child = 0; child < 4; child++) {
    float low = 1.0f + 2.0f * child;
    float high = 3.0f + 2.0f * child;
    float middle = 2.0f + 2.0f * child;
    const float widen = std::ldexp(1.0f, -11);
    const float across[][2] = {{0.0f, 0.0f}, {0.25f, -0.5f}, {-0.125f, 0.75f}};
    for (int axis = 0; axis < 3; axis++) {
      for (int side = 0; side < 2; side++) {
        for (const auto &other : across) {
          Case &c = list.add("origin-on-widened-face");
          c.node = unit_node();
          float o[3] = {middle, middle, middle};
          float d[3] = {other[0], other[0], other[0]};
          d[(axis + 2) % 3] = other[1];
          o[axis] = side ? high + widen : low - widen;
          d[axis] = side ? -1.0f : 1.0f;
          set_ray(c, o[0], o[1], o[2], d[0], d[1], d[2]);
        }
      }
    }
  }

  // Rays that graze an edge or a corner exactly at t = 4
  for (int child = 0; child < 4; child++) {
    float low = 1.0f + 2.0f * child;
    float high = 3.0f + 2.0f * child;
    const float corners[][3] = {{low, low, low}, {high, low, high}, {low, high, 2.0f + 2 * child}};
    const float directions[][3] = {{1, 0.25f, -0.5f}, {0.125f, 1, 1}, {-1, 1, 0}, {0.5f, -0.75f, 1}};
    for (const auto &corner : corners) {
      for (const auto &dir : directions) {
        Case &c = list.add("graze-corner");
        c.node = unit_node();
        set_ray(c, corner[0] - 4 * dir[0], corner[1] - 4 * dir[1], corner[2] - 4 * dir[2], dir[0],
                dir[1], dir[2]);
        Case &d = list.add("graze-corner-tcull");
        d = c;
        d.seed = list.next_seed++;
        d.kind = "graze-corner-tcull";
        d.tcull = bits_of(4.0f);
        Case &e = list.add("graze-corner-tmin");
        e = c;
        e.seed = list.next_seed++;
        e.kind = "graze-corner-tmin";
        e.tmin = bits_of(4.0f);
      }
    }
  }

  // Rays that touch the box widened by delta (2^-11 for the unit node) along
  // an edge, entering on x and leaving on y at t = 8, with directions whose
  // reciprocals round
  for (int child = 0; child < 4; child++) {
    const float widen = std::ldexp(1.0f, -11);
    float point[3] = {1.0f + 2.0f * child - widen, 3.0f + 2.0f * child + widen, 2.0f + 2.0f * child};
    for (int pick = 0; pick < 12; pick++) {
      float dir[3] = {float(7 + 4 * pick) / 64.0f, float(45 - 3 * pick) / 64.0f,
                      float(pick - 6) / 64.0f};
      Case &c = list.add("graze-widened-edge");
      c.node = unit_node();
      set_ray(c, point[0] - 8 * dir[0], point[1] - 8 * dir[1], point[2] - 8 * dir[2], dir[0], dir[1],
              dir[2]);
    }
  }

  // Step products that overflow with a zero bound (0 * inf gives NaN)
  for (int e : {200, 230, 254, 255}) {
    for (float d : {3.0e-38f, -2.0e-38f, 1.5e-37f}) {
      Case &c = list.add("step-overflow");
      c.node = unit_node();
      c.node.set_exp(0, e);
      c.node.set_origin(0, bits_of(-1.0e30f));
      c.node.set_bounds(0, 0, 0, 0);
      c.node.set_bounds(1, 0, 0, 1);
      c.node.set_bounds(2, 0, 0, 255);
      c.node.set_bounds(3, 0, 1, 2);
      set_ray(c, -2.0e30f, 2.0f, 2.0f, d, 1.0f, 0.0f);
      c.org[1] = bits_of(-8.0f);
    }
  }

  // Every near plane NaN: a point box reached along a negative direction
  // whose step overflows to -inf, so the zero bound gives 0 * -inf
  for (int nan_axes = 1; nan_axes <= 3; nan_axes++) {
    Case &c = list.add("step-overflow-all-axes");
    c.node = unit_node();
    for (int axis = 0; axis < 3; axis++) {
      c.node.set_origin(axis, bits_of(0.0f));
      if (axis < nan_axes) c.node.set_exp(axis, 200);
    }
    for (int child = 0; child < 4; child++) {
      for (int axis = 0; axis < nan_axes; axis++) c.node.set_bounds(child, axis, 0, 0);
    }
    float start = std::ldexp(1.0f, -100);
    float step = -std::ldexp(1.0f, -120);
    set_ray(c, start, start, start, step, step, step);
  }

  // Largest and smallest scales, with and without a reciprocal on that axis
  for (int e : {0, 1, 126, 127, 128, 254, 255}) {
    for (float dx : {0.0f, 1.0f, -3.0f, 1.0e-30f, 1.0e30f}) {
      Case &c = list.add("scale-extremes");
      c.node = unit_node();
      c.node.set_exp(0, e);
      c.node.set_origin(0, bits_of(e > 200 ? -3.0e38f : 0.0f));
      c.node.set_bounds(0, 0, 0, 0);
      c.node.set_bounds(1, 0, 0, 255);
      c.node.set_bounds(2, 0, 1, 1);
      c.node.set_bounds(3, 0, 128, 255);
      set_ray(c, 0.0f, 2.0f, 2.0f, dx, 0.5f, 0.25f);
      c.org[1] = bits_of(-20.0f);
      finish_ray(c);
    }
  }

  // Directions above 2^126, whose reciprocals are subnormal, on normal and
  // the largest scales
  for (int e : {127, 254, 255}) {
    for (float dx : {std::ldexp(1.5f, 126), -std::ldexp(1.0f, 127), 3.0e38f, -float_of(kMaxFloat)}) {
      Case &c = list.add("subnormal-inv");
      c.node = unit_node();
      c.node.set_exp(0, e);
      c.node.set_origin(0, bits_of(e > 200 ? -3.0e38f : 0.0f));
      c.node.set_bounds(0, 0, 0, 0);
      c.node.set_bounds(1, 0, 0, 255);
      c.node.set_bounds(2, 0, 1, 1);
      c.node.set_bounds(3, 0, 128, 255);
      set_ray(c, 0.0f, 2.0f, 2.0f, dx, 0.5f, 0.25f);
      c.org[1] = bits_of(-20.0f);
      finish_ray(c);
    }
  }

  // Zero-extent boxes hit exactly
  for (int flat = 1; flat <= 3; flat++) {
    for (int child = 0; child < 4; child++) {
      Case &c = list.add("zero-extent");
      c.node = unit_node();
      for (int axis = 0; axis < flat; axis++) c.node.set_bounds(child, axis, 32, 32);
      float point[3];
      for (int axis = 0; axis < 3; axis++) point[axis] = box_point(c.node, child, axis, 0.5);
      const float dir[3] = {0.5f, 0.25f, 1.0f};
      set_ray(c, point[0] - 8 * dir[0], point[1] - 8 * dir[1], point[2] - 8 * dir[2], dir[0],
              dir[1], dir[2]);
    }
  }

  // Empty children over boxes that would pass, and every leaf count
  for (int count = 0; count < 8; count++) {
    Case &c = list.add("types-and-counts");
    c.node = unit_node();
    for (int child = 0; child < 4; child++) c.node.set_bounds(child, 0, 0, 255);
    for (int child = 0; child < 4; child++) c.node.set_bounds(child, 1, 0, 255);
    for (int child = 0; child < 4; child++) c.node.set_bounds(child, 2, 0, 255);
    c.node.set_meta(0, 0 | (count << 2));
    c.node.set_meta(1, 2 | (count << 2));
    c.node.set_meta(2, 3);
    c.node.set_meta(3, 1 | (count << 2));
    set_ray(c, 2.0f, 2.0f, -5.0f, 0.0f, 0.0f, 1.0f);
  }

  // Malformed meta on each child, empty ones included, and instances in
  // object space
  for (int child = 0; child < 4; child++) {
    for (int bad = 1; bad < 8; bad++) {
      Case &c = list.add("malformed-meta");
      c.node = unit_node();
      c.node.set_meta(child, (c.node.meta(child) & 0x1F) | (bad << 5));
      if (bad == 4) c.node.set_meta(child, bad << 5);
      set_ray(c, -1.0f, -1.0f, -1.0f, 1.0f, 1.0f, 1.0f);
    }
    for (int object = 0; object < 2; object++) {
      Case &c = list.add("instance-child");
      c.node = unit_node();
      c.node.set_meta(child, 3);
      c.object = object != 0;
      set_ray(c, -1.0f, -1.0f, -1.0f, 1.0f, 1.0f, 1.0f);
    }
  }

  // Equal entry distances: identical boxes and entries of either zero sign
  for (int pattern = 0; pattern < 16; pattern++) {
    Case &c = list.add("equal-entries");
    c.node = unit_node();
    for (int child = 0; child < 4; child++) {
      int span = (pattern >> child) & 1 ? 64 : 96;
      for (int axis = 0; axis < 3; axis++) c.node.set_bounds(child, axis, 16, span);
    }
    set_ray(c, -3.0f, 2.0f, 2.5f, 1.0f, 0.0f, 0.0f);
  }
  // Three children share a near face at x = 1 and tie at -delta with the
  // origin on it, and at zero with the origin delta (2^-11) outside it
  for (float start : {1.0f, 1.0f - std::ldexp(1.0f, -11)}) {
    for (int child = 0; child < 4; child++) {
      Case &c = list.add("equal-entries-zero");
      c.node = unit_node();
      for (int other = 0; other < 4; other++) {
        for (int axis = 0; axis < 3; axis++) c.node.set_bounds(other, axis, 16, 80);
      }
      set_ray(c, start, 2.0f, 2.0f, 1.0f, 0.0f, 0.0f);
      c.node.set_bounds(child, 0, 8, 80);
      c.node.set_origin(1, bits_of(-0.0f));
    }
  }

  // Near planes of -0 (x, an exact cancellation) and +0 (y, an underflow)
  // as the largest, so the entry is a zero whose sign max must choose
  {
    Case &c = list.add("zero-sign-entry");
    c.node = unit_node();
    c.node.set_bounds(0, 0, 16, 48);
    c.node.set_bounds(0, 1, 0, 48);
    c.node.set_bounds(0, 2, 16, 48);
    set_ray(c, 1.0f - std::ldexp(1.0f, -11), -(std::ldexp(1.0f, -11) + std::ldexp(1.0f, -30)), 2.0f,
            1.0f, std::ldexp(1.0f, 126), 0.0f);
  }

  // Culling distance and tmin exactly at the computed plane
  for (float limit : {1.0f, 2.0f, 3.0f, 5.0f, 7.0f, 9.0f}) {
    for (int which = 0; which < 2; which++) {
      Case &c = list.add(which ? "tmin-boundary" : "tcull-boundary");
      c.node = unit_node();
      set_ray(c, 0.0f, 2.0f, 2.0f, 1.0f, 0.0f, 0.0f);
      for (int child = 0; child < 4; child++) c.node.set_bounds(child, 1, 0, 255);
      for (int child = 0; child < 4; child++) c.node.set_bounds(child, 2, 0, 255);
      if (which) {
        c.tmin = bits_of(limit);
      } else {
        c.tcull = bits_of(limit);
      }
    }
  }

  // Near the limits of the range
  {
    Case &c = list.add("huge-origin");
    c.node = unit_node();
    c.node.set_origin(2, kMaxFloat);
    c.node.set_exp(2, 254);
    set_ray(c, 2.0f, 2.0f, -float_of(kMaxFloat), 0.0f, 0.0f, 1.0f);
  }
  {
    Case &c = list.add("tiny-node");
    c.node = unit_node();
    for (int axis = 0; axis < 3; axis++) {
      c.node.set_origin(axis, 0x00000001u);
      c.node.set_exp(axis, 0);
    }
    set_ray(c, -1.0e-44f, 0.0f, 0.0f, 1.0f, 1.0e-3f, 2.0e-3f);
  }

  for (Case &c : list.cases) {
    for (int child = 0; child < 4; child++) {
      c.node.set_offset(child, (c.node.offset(child) & ~3u) | uint32_t(child));
    }
  }
  return list.cases;
}

// Random group: one node per case, scale and direction style by seed
std::vector<Case> random_cases(uint64_t group_seed, int count) {
  std::vector<Case> cases;
  Random group(group_seed);
  for (int index = 0; index < count; index++) {
    uint64_t seed = group_seed * 1000003u + uint64_t(index);
    Random random(seed);
    Case c;
    c.seed = seed;
    int scale_exp = random.chance(70) ? random.range(-10, 10) : random.range(-110, 110);
    bool coherent = random.chance(50);
    float base_dir[3] = {0.6f, -0.3f, 0.74f};
    c.kind = coherent ? "random-coherent" : "random";
    if (random_node(random, c.node, scale_exp)) c.kind += "-extreme";
    random_ray(random, c, scale_exp, coherent ? base_dir : nullptr);
    c.tag = 0;
    cases.push_back(c);
  }
  (void)group;
  return cases;
}

// Simulation harness
class Bench {
 public:
  explicit Bench(VerilatedContext *context) : top_(new Vjrt_box_pipe{context}) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->s_valid = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  void drive(const Case *c) {
    top_->s_valid = c != nullptr;
    if (c == nullptr) return;
    top_->s_tag = c->tag;
    for (int word = 0; word < 16; word++) top_->s_node[word] = c->node.get32(4 * word);
    for (int axis = 0; axis < 3; axis++) {
      top_->s_org[axis] = c->org[axis];
      top_->s_inv[axis] = c->inv[axis];
    }
    top_->s_tmin = c->tmin;
    top_->s_tcull = c->tcull;
    top_->s_object = c->object;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  void reset(bool asserted) { top_->rst_n = asserted ? 0 : 1; }

  bool valid() const { return top_->m_valid; }

  Output output() const {
    Output o;
    o.malformed = top_->m_malformed;
    o.tag = top_->m_tag;
    o.valid_bits = top_->m_child_valid;
    o.count = 0;
    while (o.count < 4 && ((o.valid_bits >> o.count) & 1)) o.count++;
    for (int lane = 0; lane < 4; lane++) {
      o.code[lane] = (top_->m_child_code >> (4 * lane)) & 0xF;
      o.offset[lane] = top_->m_child_offset[lane];
      o.dist[lane] = field(top_->m_child_dist, 28 * lane, 28);
    }
    return o;
  }

  uint64_t cycle() const { return cycle_; }

 private:
  template <typename Wide>
  static uint32_t field(const Wide &wide, int lsb, int width) {
    uint64_t low = wide[lsb / 32];
    uint64_t high = (lsb / 32 + 1) < 4 ? uint64_t(wide[lsb / 32 + 1]) : 0;
    uint64_t both = low | (high << 32);
    return uint32_t((both >> (lsb % 32)) & ((1ull << width) - 1));
  }

  std::unique_ptr<Vjrt_box_pipe> top_;
  uint64_t cycle_ = 0;
};

struct InFlight {
  size_t index;
  uint64_t cycle;
};

// Runs the cases through the pipe with idle gaps and resets in mid-traffic
void run(Bench &bench, std::vector<Case> &cases, uint64_t seed, Tally &tally, int &printed) {
  Random random(seed);
  std::deque<InFlight> in_flight;
  size_t next = 0;
  int reset_left = 0;
  bool after_reset = true;

  bench.reset(true);
  for (int i = 0; i < 3; i++) bench.tick();
  bench.reset(false);

  while (next < cases.size() || !in_flight.empty()) {
    // Reset now and then, dropping what is in flight. Nodes presented during
    // reset must vanish, and a node always follows in the first cycle after it.
    if (reset_left == 0 && next < cases.size() && random.range(0, 4999) == 0) {
      reset_left = random.range(1, 3);
      for (const InFlight &entry : in_flight) cases.push_back(cases[entry.index]);
      in_flight.clear();
    }
    const Case *sent = nullptr;
    if (reset_left > 0) {
      bench.reset(true);
      reset_left--;
      after_reset = true;
      if (next < cases.size() && random.chance(50)) sent = &cases[next];
    } else {
      bench.reset(false);
      if (next < cases.size() && (after_reset || !random.chance(12))) {
        cases[next].tag = uint16_t(random.bits());
        sent = &cases[next];
        in_flight.push_back({next, bench.cycle()});
        next++;
      }
      after_reset = false;
    }
    bench.drive(sent);
    bench.tick();

    if (bench.valid()) {
      if (in_flight.empty()) {
        std::printf("box: output with nothing in flight at cycle %" PRIu64 "\n", bench.cycle());
        tally.failed++;
        tally.cases++;
        continue;
      }
      InFlight entry = in_flight.front();
      in_flight.pop_front();
      const Case &c = cases[entry.index];
      Output o = bench.output();
      std::string why = check(c, o, tally);
      if (bench.cycle() - entry.cycle != uint64_t(kLatency)) {
        why += "latency " + std::to_string(bench.cycle() - entry.cycle) + "; ";
      }
      tally.cases++;
      if (!why.empty()) {
        tally.failed++;
        if (printed < 12) {
          printed++;
          std::printf("box: FAIL %s\n  %s\n  got %s\n", describe(c).c_str(), why.c_str(),
                      describe(o).c_str());
        }
      }
    } else if (!in_flight.empty() && bench.cycle() - in_flight.front().cycle > uint64_t(kLatency)) {
      std::printf("box: missing output for seed %" PRIu64 "\n", cases[in_flight.front().index].seed);
      in_flight.pop_front();
      tally.failed++;
      tally.cases++;
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  int random_count = 60000;
  uint64_t only_seed = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+cases=", 7) == 0) random_count = std::atoi(argv[i] + 7);
    if (std::strncmp(argv[i], "+case=", 6) == 0) only_seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }

  Tally tally;
  int printed = 0;
  if (!model_available()) {
    std::printf("box: model kernels not available, bit-exact comparison cannot run\n");
    tally.cases++;
    tally.failed++;
  }

  Bench bench(context.get());
  std::vector<Case> directed = directed_cases();
  std::vector<Case> randoms;
  const uint64_t group_seeds[] = {11, 12, 13, 14};
  for (uint64_t group : group_seeds) {
    std::vector<Case> part = random_cases(group, random_count / 4);
    randoms.insert(randoms.end(), part.begin(), part.end());
  }

  if (only_seed != 0) {
    std::vector<Case> one;
    for (const Case &c : directed) {
      if (c.seed == only_seed) one.push_back(c);
    }
    for (const Case &c : randoms) {
      if (c.seed == only_seed) one.push_back(c);
    }
    if (one.empty()) {
      uint64_t group = only_seed / 1000003u;
      std::vector<Case> part = random_cases(group, int(only_seed % 1000003u) + 1);
      one.push_back(part.back());
    }
    run(bench, one, 1, tally, printed);
  } else {
    long before = tally.failed;
    run(bench, directed, 1, tally, printed);
    std::printf("box: %zu directed cases, %ld failed\n", directed.size(), tally.failed - before);
    run(bench, randoms, 2, tally, printed);
  }

  std::printf("box: %ld children entered by the exact ray, %ld more passed (%.1f%% extra)\n",
              tally.exact_pass, tally.extra_pass,
              tally.exact_pass ? 100.0 * double(tally.extra_pass) / double(tally.exact_pass) : 0.0);
  std::printf("box: on random nodes without extreme fields, %ld entered, %ld more passed (%.1f%% extra)\n",
              tally.ordinary_exact_pass, tally.ordinary_extra_pass,
              tally.ordinary_exact_pass
                  ? 100.0 * double(tally.ordinary_extra_pass) / double(tally.ordinary_exact_pass)
                  : 0.0);
  std::printf("box: %ld children culled although the exact ray meets their box widened by delta\n",
              tally.widened_drop);
  if (!tally.widened_example.empty()) {
    std::printf("box: first such case (not counted as a failure)\n  %s\n",
                tally.widened_example.c_str());
  }
  std::printf("box: %ld cases compared with the model\n", tally.model_cases);
  std::printf("box: %ld passed, %ld failed\n", tally.cases - tally.failed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
