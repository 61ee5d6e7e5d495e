// Triangle pipe testbench: closed meshes hit exactly once, flag rules, special values,
// and a bit-exact comparison with the reference model's triangle test.
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vjrt_tri_pipe.h"
#include "verilated.h"

#ifdef JRT_HAVE_MODEL
#include "jrt_kernels.h"
#include "jrt_random.h"
#endif

namespace {

constexpr int kLatency = 18;
constexpr int kMaxReports = 12;

// Ray flag and instance flag bits
constexpr uint32_t kForceOpaque = 1u << 0;
constexpr uint32_t kForceNonOpaque = 1u << 1;
constexpr uint32_t kCullBack = 1u << 3;
constexpr uint32_t kCullFront = 1u << 4;
constexpr uint32_t kCullOpaque = 1u << 5;
constexpr uint32_t kCullNonOpaque = 1u << 6;
constexpr uint32_t kInstForceOpaque = 1u << 0;
constexpr uint32_t kInstForceNonOpaque = 1u << 1;
constexpr uint32_t kInstNoCull = 1u << 2;
constexpr uint32_t kInstFlip = 1u << 3;

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float value_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

bool finite_bits(uint32_t bits) { return (bits & 0x7F800000u) != 0x7F800000u; }

// splitmix64, the same generator the model tools use
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next64() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t next32() { return uint32_t(next64() >> 32); }
  uint32_t below(uint32_t bound) { return uint32_t((next64() >> 32) % bound); }
  double unit() { return double(next64() >> 11) * (1.0 / 9007199254740992.0); }
  double range(double low, double high) { return low + (high - low) * unit(); }

 private:
  uint64_t state_;
};

struct Vec3 {
  double x, y, z;
  double operator[](int i) const { return i == 0 ? x : (i == 1 ? y : z); }
};

Vec3 operator+(Vec3 a, Vec3 b) { return {a.x + b.x, a.y + b.y, a.z + b.z}; }
Vec3 operator-(Vec3 a, Vec3 b) { return {a.x - b.x, a.y - b.y, a.z - b.z}; }
Vec3 operator*(double s, Vec3 a) { return {s * a.x, s * a.y, s * a.z}; }
double dot(Vec3 a, Vec3 b) { return a.x * b.x + a.y * b.y + a.z * b.z; }
Vec3 cross(Vec3 a, Vec3 b) {
  return {a.y * b.z - a.z * b.y, a.z * b.x - a.x * b.z, a.x * b.y - a.y * b.x};
}
Vec3 to_float(Vec3 a) { return {double(float(a.x)), double(float(a.y)), double(float(a.z))}; }

// Ray record as the pipe sees it
struct RayRecord {
  uint32_t org[3];
  uint32_t dir[3];
  int kx, ky, kz;
  uint32_t sx, sy, sz;
};

#ifndef JRT_HAVE_MODEL
// Local setup, used only while the model kernels are not built in. The host float
// unit rounds to nearest even, and the build disables contraction.
RayRecord local_setup(const uint32_t org[3], const uint32_t dir[3]) {
  RayRecord r;
  for (int i = 0; i < 3; i++) {
    r.org[i] = org[i];
    bool subnormal = (dir[i] & 0x7F800000u) == 0 && (dir[i] & 0x007FFFFFu) != 0;
    r.dir[i] = subnormal ? (dir[i] & 0x80000000u) : dir[i];
  }
  int kz = 0;
  for (int i = 1; i < 3; i++) {
    if ((r.dir[i] & 0x7FFFFFFFu) > (r.dir[kz] & 0x7FFFFFFFu)) kz = i;
  }
  int kx = (kz + 1) % 3;
  int ky = (kx + 1) % 3;
  if (r.dir[kz] >> 31) std::swap(kx, ky);
  r.kx = kx;
  r.ky = ky;
  r.kz = kz;
  volatile float one = 1.0f;
  float sz = one / value_of(r.dir[kz]);
  r.sz = bits_of(sz);
  r.sx = bits_of(value_of(r.dir[kx]) * sz);
  r.sy = bits_of(value_of(r.dir[ky]) * sz);
  return r;
}
#endif

RayRecord make_ray(const uint32_t org[3], const uint32_t dir[3]) {
#ifdef JRT_HAVE_MODEL
  jrt::SetupRecord s = jrt::setup(org, dir);
  RayRecord r;
  for (int i = 0; i < 3; i++) {
    r.org[i] = s.org[i];
    r.dir[i] = s.dir[i];
  }
  r.kx = s.kx;
  r.ky = s.ky;
  r.kz = s.kz;
  r.sx = s.sx;
  r.sy = s.sy;
  r.sz = s.sz;
  return r;
#else
  return local_setup(org, dir);
#endif
}

struct Triangle {
  uint32_t v[3][3];
  uint32_t prim;
  uint8_t geom_flags;
};

void pack_triangle(const Triangle& tri, uint8_t bytes[64]) {
  std::memset(bytes, 0, 64);
  for (int v = 0; v < 3; v++) {
    for (int i = 0; i < 3; i++) std::memcpy(bytes + 12 * v + 4 * i, &tri.v[v][i], 4);
  }
  std::memcpy(bytes + 36, &tri.prim, 4);
  bytes[40] = tri.geom_flags;
}

// One triangle sent down the pipe, with what the testbench expects of it
struct Item {
  Triangle tri;
  int ray;
  uint32_t ray_flags;
  uint32_t inst_flags;
  int group;  // mesh ray the item belongs to, or -1
  bool got = false;
  bool candidate = false;
  uint32_t t = 0, det = 0, u = 0, v = 0, prim = 0;
  bool front = false, opaque = false;
};

// A mesh ray and what its hits must look like
struct MeshRay {
  std::string mesh;
  int ray;
  int expect_front;  // exact count, or -1 for any
  int expect_back;
  int expect_total;
  double t_in, t_out;  // float64 distances of the entry and exit points
  Vec3 origin, dir;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vjrt_tri_pipe> dut;
  std::vector<RayRecord> rays;
  std::vector<Item> items;
  std::vector<MeshRay> mesh_rays;
  long seed = 1;
  long passed = 0;
  long failed = 0;
  int reports = 0;

  void report(const char* what, const std::string& text) {
    failed++;
    if (reports++ < kMaxReports) {
      std::printf("tri: FAIL seed %ld %s: %s\n", seed, what, text.c_str());
    }
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  int add_ray(const uint32_t org[3], const uint32_t dir[3]) {
    rays.push_back(make_ray(org, dir));
    return int(rays.size()) - 1;
  }

  void drive(size_t index) {
    const Item& item = items[index];
    const RayRecord& ray = rays[item.ray];
    uint8_t bytes[64];
    pack_triangle(item.tri, bytes);
    for (int w = 0; w < 16; w++) {
      uint32_t word;
      std::memcpy(&word, bytes + 4 * w, 4);
      dut->s_tri[w] = word;
    }
    for (int i = 0; i < 3; i++) dut->s_org[i] = ray.org[i];
    dut->s_shear[0] = ray.sx;
    dut->s_shear[1] = ray.sy;
    dut->s_shear[2] = ray.sz;
    dut->s_axes = uint32_t(ray.kx) | (uint32_t(ray.ky) << 2) | (uint32_t(ray.kz) << 4);
    dut->s_ray_flags = item.ray_flags;
    dut->s_inst_flags = item.inst_flags;
    dut->s_tag = uint32_t(index);
    dut->s_valid = 1;
  }

  void collect() {
    if (!dut->m_valid) return;
    uint32_t tag = dut->m_tag;
    if (tag >= items.size() || items[tag].got) {
      report("output", "unexpected or repeated tag " + std::to_string(tag));
      return;
    }
    Item& item = items[tag];
    item.got = true;
    item.candidate = dut->m_candidate;
    item.t = dut->m_t;
    item.det = dut->m_det;
    item.u = dut->m_u;
    item.v = dut->m_v;
    item.prim = dut->m_prim;
    item.front = dut->m_front;
    item.opaque = dut->m_opaque;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    dut->s_valid = 0;
    for (int i = 0; i < cycles; i++) tick();
    dut->rst_n = 1;
  }

  // Streams items [first, items.size()) with occasional bubbles
  void run(size_t first, Rng& rng) {
    size_t next = first;
    long idle = 0;
    while (idle < kLatency + 4) {
      dut->s_valid = 0;
      if (next < items.size() && rng.below(8) != 0) {
        drive(next);
        next++;
      }
      tick();
      collect();
      idle = (next < items.size()) ? 0 : idle + 1;
    }
  }

  std::string describe(const Item& item) const {
    const RayRecord& ray = rays[item.ray];
    char text[512];
    std::snprintf(text, sizeof text,
                  "tri v0 %08x %08x %08x v1 %08x %08x %08x v2 %08x %08x %08x prim %u geom %x "
                  "ray org %08x %08x %08x dir %08x %08x %08x flags %02x inst %02x",
                  item.tri.v[0][0], item.tri.v[0][1], item.tri.v[0][2], item.tri.v[1][0],
                  item.tri.v[1][1], item.tri.v[1][2], item.tri.v[2][0], item.tri.v[2][1],
                  item.tri.v[2][2], item.tri.prim, item.tri.geom_flags, ray.org[0], ray.org[1],
                  ray.org[2], ray.dir[0], ray.dir[1], ray.dir[2], item.ray_flags, item.inst_flags);
    return text;
  }
};

// Opacity and culling from the rule order, independent of model and RTL
bool rule_opaque(const Item& item) {
  if (item.ray_flags & kForceOpaque) return true;
  if (item.ray_flags & kForceNonOpaque) return false;
  if (item.inst_flags & kInstForceOpaque) return true;
  if (item.inst_flags & kInstForceNonOpaque) return false;
  return (item.tri.geom_flags & 1u) != 0;
}

// Closed and open meshes
struct Mesh {
  std::string name;
  std::vector<Vec3> vertices;
  std::vector<int> faces;  // three indices per triangle, wound outward
  bool closed;
};

Mesh make_cube(int half) {
  Mesh mesh;
  mesh.name = "cube";
  mesh.closed = true;
  std::map<std::tuple<int, int, int>, int> index;
  auto vertex = [&](int x, int y, int z) {
    auto key = std::make_tuple(x, y, z);
    auto found = index.find(key);
    if (found != index.end()) return found->second;
    mesh.vertices.push_back({double(x), double(y), double(z)});
    index[key] = int(mesh.vertices.size()) - 1;
    return int(mesh.vertices.size()) - 1;
  };
  for (int axis = 0; axis < 3; axis++) {
    int u = (axis + 1) % 3;
    int v = (axis + 2) % 3;
    for (int side = -1; side <= 1; side += 2) {
      for (int i = -half; i < half; i++) {
        for (int j = -half; j < half; j++) {
          int corner[4];
          int coords[4][2] = {{i, j}, {i + 1, j}, {i + 1, j + 1}, {i, j + 1}};
          for (int k = 0; k < 4; k++) {
            int p[3];
            p[axis] = side * half;
            p[u] = coords[k][0];
            p[v] = coords[k][1];
            corner[k] = vertex(p[0], p[1], p[2]);
          }
          int tris[2][3];
          if (((i + j) & 1) == 0) {
            int a[2][3] = {{corner[0], corner[1], corner[2]}, {corner[0], corner[2], corner[3]}};
            std::memcpy(tris, a, sizeof a);
          } else {
            int a[2][3] = {{corner[0], corner[1], corner[3]}, {corner[1], corner[2], corner[3]}};
            std::memcpy(tris, a, sizeof a);
          }
          for (auto& t : tris) {
            if (side < 0) std::swap(t[1], t[2]);
            mesh.faces.insert(mesh.faces.end(), t, t + 3);
          }
        }
      }
    }
  }
  return mesh;
}

Mesh make_icosphere(int levels, double radius) {
  Mesh mesh;
  mesh.name = "icosphere";
  mesh.closed = true;
  const double g = (1.0 + std::sqrt(5.0)) / 2.0;
  std::vector<Vec3> unit = {{-1, g, 0}, {1, g, 0},  {-1, -g, 0}, {1, -g, 0},
                            {0, -1, g}, {0, 1, g},  {0, -1, -g}, {0, 1, -g},
                            {g, 0, -1}, {g, 0, 1},  {-g, 0, -1}, {-g, 0, 1}};
  std::vector<int> faces = {0, 11, 5, 0, 5,  1, 0, 1, 7, 0, 7,  10, 0, 10, 11,
                            1, 5,  9, 5, 11, 4, 11, 10, 2, 10, 7, 6, 7, 1,  8,
                            3, 9,  4, 3, 4,  2, 3, 2,  6, 3, 6,  8, 3, 8,  9,
                            4, 9,  5, 2, 4,  11, 6, 2, 10, 8, 6, 7, 9, 8, 1};
  auto normalize = [](Vec3 p) { return (1.0 / std::sqrt(dot(p, p))) * p; };
  for (auto& p : unit) p = normalize(p);
  for (int level = 0; level < levels; level++) {
    std::map<std::pair<int, int>, int> middle;
    std::vector<int> next;
    auto mid = [&](int a, int b) {
      auto key = std::make_pair(std::min(a, b), std::max(a, b));
      auto found = middle.find(key);
      if (found != middle.end()) return found->second;
      unit.push_back(normalize(0.5 * (unit[a] + unit[b])));
      middle[key] = int(unit.size()) - 1;
      return int(unit.size()) - 1;
    };
    for (size_t f = 0; f < faces.size(); f += 3) {
      int a = faces[f], b = faces[f + 1], c = faces[f + 2];
      int ab = mid(a, b), bc = mid(b, c), ca = mid(c, a);
      int add[12] = {a, ab, ca, b, bc, ab, c, ca, bc, ab, bc, ca};
      next.insert(next.end(), add, add + 12);
    }
    faces = next;
  }
  for (auto& p : unit) mesh.vertices.push_back(to_float(radius * p));
  mesh.faces = faces;
  return mesh;
}

// Heightfield over [0, n]^2 with integer heights, wound upward
Mesh make_grid(int n, Rng& rng) {
  Mesh mesh;
  mesh.name = "grid";
  mesh.closed = false;
  for (int j = 0; j <= n; j++) {
    for (int i = 0; i <= n; i++) {
      mesh.vertices.push_back({double(i), double(j), double(rng.below(2))});
    }
  }
  auto at = [n](int i, int j) { return j * (n + 1) + i; };
  for (int j = 0; j < n; j++) {
    for (int i = 0; i < n; i++) {
      int a = at(i, j), b = at(i + 1, j), c = at(i + 1, j + 1), d = at(i, j + 1);
      if (rng.below(2)) {
        int add[6] = {a, b, c, a, c, d};
        mesh.faces.insert(mesh.faces.end(), add, add + 6);
      } else {
        int add[6] = {a, b, d, b, c, d};
        mesh.faces.insert(mesh.faces.end(), add, add + 6);
      }
    }
  }
  return mesh;
}

// Clips the ray against every face plane of a convex mesh in float64
bool convex_span(const Mesh& mesh, Vec3 o, Vec3 d, double& t_in, double& t_out) {
  t_in = -INFINITY;
  t_out = INFINITY;
  for (size_t f = 0; f < mesh.faces.size(); f += 3) {
    Vec3 a = mesh.vertices[mesh.faces[f]];
    Vec3 n = cross(mesh.vertices[mesh.faces[f + 1]] - a, mesh.vertices[mesh.faces[f + 2]] - a);
    double nn = std::sqrt(dot(n, n));
    n = (1.0 / nn) * n;
    double denom = dot(n, d);
    double dist = dot(n, a - o);
    // A ray in or along a face plane grazes the mesh, so it is not used
    if (std::fabs(denom) < 1e-9) return false;
    double t = dist / denom;
    if (denom < 0) {
      t_in = std::max(t_in, t);
    } else {
      t_out = std::min(t_out, t);
    }
  }
  if (!(t_out > t_in)) return false;

  // Depth of the chord midpoint; a ray along an edge or ridge is too close to call
  Vec3 middle = o + (0.5 * (t_in + t_out)) * d;
  for (size_t f = 0; f < mesh.faces.size(); f += 3) {
    Vec3 a = mesh.vertices[mesh.faces[f]];
    Vec3 n = cross(mesh.vertices[mesh.faces[f + 1]] - a, mesh.vertices[mesh.faces[f + 2]] - a);
    if (dot(n, a - middle) < 1e-4 * std::sqrt(dot(n, n))) return false;
  }
  return true;
}

void add_mesh_ray(Bench& bench, const Mesh& mesh, Vec3 o, Vec3 d, uint32_t flags, int front,
                  int back, int total, double t_in, double t_out) {
  uint32_t org[3] = {bits_of(float(o.x)), bits_of(float(o.y)), bits_of(float(o.z))};
  uint32_t dir[3] = {bits_of(float(d.x)), bits_of(float(d.y)), bits_of(float(d.z))};
  int ray = bench.add_ray(org, dir);
  int group = int(bench.mesh_rays.size());
  bench.mesh_rays.push_back({mesh.name, ray, front, back, total, t_in, t_out, o, d});
  for (size_t f = 0; f < mesh.faces.size(); f += 3) {
    Item item;
    for (int v = 0; v < 3; v++) {
      Vec3 p = mesh.vertices[mesh.faces[f + v]];
      item.tri.v[v][0] = bits_of(float(p.x));
      item.tri.v[v][1] = bits_of(float(p.y));
      item.tri.v[v][2] = bits_of(float(p.z));
    }
    item.tri.prim = uint32_t(f / 3);
    item.tri.geom_flags = 1;
    item.ray = ray;
    item.ray_flags = flags;
    item.inst_flags = 0;
    item.group = group;
    bench.items.push_back(item);
  }
}

// Points a ray can aim at: vertices and edge midpoints of the mesh
Vec3 mesh_target(const Mesh& mesh, Rng& rng) {
  size_t f = 3 * rng.below(uint32_t(mesh.faces.size() / 3));
  Vec3 a = mesh.vertices[mesh.faces[f]];
  Vec3 b = mesh.vertices[mesh.faces[f + 1]];
  switch (rng.below(3)) {
    case 0:
      return a;
    case 1:
      return to_float(0.5 * (a + b));
    default: {
      Vec3 c = mesh.vertices[mesh.faces[f + 2]];
      return to_float((1.0 / 3.0) * (a + b + c));
    }
  }
}

// Direction with a power-of-two major component, so the shear is exact
Vec3 exact_direction(Rng& rng, int major) {
  double comps[3];
  for (int i = 0; i < 3; i++) comps[i] = double(int(rng.below(7)) - 3);
  comps[major] = (rng.below(2) ? 1.0 : -1.0) * double(4 << rng.below(2));
  return {comps[0], comps[1], comps[2]};
}

// The line of a ray through the interior of a convex mesh crosses it twice, entering
// through a front face and leaving through a back face, whichever side the origin is on
void convex_line(Bench& bench, const Mesh& mesh, Vec3 o, Vec3 d, bool outside, Rng& rng) {
  double t_in, t_out;
  if (!convex_span(mesh, o, d, t_in, t_out)) return;
  double length = std::sqrt(dot(d, d));
  if ((t_out - t_in) * length < 1e-3) return;
  if (outside && t_in * length < 1e-3) return;
  switch (rng.below(3)) {
    case 0:
      add_mesh_ray(bench, mesh, o, d, 0, 1, 1, 2, t_in, t_out);
      break;
    case 1:
      add_mesh_ray(bench, mesh, o, d, kCullBack, 1, 0, 1, t_in, t_out);
      break;
    default:
      add_mesh_ray(bench, mesh, o, d, kCullFront, 0, 1, 1, t_in, t_out);
      break;
  }
}

void build_mesh_rays(Bench& bench, Rng& rng) {
  const int half = 4;
  Mesh cube = make_cube(half);
  Mesh sphere = make_icosphere(2, 3.0);
  Mesh grid = make_grid(8, rng);

  // Cube from inside, exact rays through vertices and edges
  for (int r = 0; r < 240; r++) {
    Vec3 target = mesh_target(cube, rng);
    Vec3 d = exact_direction(rng, int(rng.below(3)));
    double scale = 0.25 * double(1 + rng.below(4));
    Vec3 o = target - scale * d;
    if (std::fabs(o.x) > half - 0.5 || std::fabs(o.y) > half - 0.5 || std::fabs(o.z) > half - 0.5) {
      r--;
      continue;
    }
    convex_line(bench, cube, o, d, false, rng);
  }

  // Cube from outside, origins on the extension of a mesh edge
  for (int r = 0; r < 240; r++) {
    size_t f = 3 * rng.below(uint32_t(cube.faces.size() / 3));
    int e = int(rng.below(3));
    Vec3 p = cube.vertices[cube.faces[f + e]];
    Vec3 q = cube.vertices[cube.faces[f + (e + 1) % 3]];
    Vec3 o = q + double(2 * half + rng.below(3)) * (q - p);
    Vec3 target = rng.below(2) ? mesh_target(cube, rng)
                               : Vec3{double(int(rng.below(5)) - 2), double(int(rng.below(5)) - 2),
                                      double(int(rng.below(5)) - 2)};
    convex_line(bench, cube, o, target - o, true, rng);
  }

  // Cube from outside, exact rays through vertices and edges
  for (int r = 0; r < 160; r++) {
    Vec3 target = mesh_target(cube, rng);
    Vec3 d = exact_direction(rng, int(rng.below(3)));
    Vec3 o = target - 2.0 * d;
    convex_line(bench, cube, o, d, true, rng);
  }

  // Sphere from inside
  for (int r = 0; r < 320; r++) {
    Vec3 o = to_float({rng.range(-1, 1), rng.range(-1, 1), rng.range(-1, 1)});
    if (rng.below(4) == 0) o = {0, 0, 0};
    Vec3 target = mesh_target(sphere, rng);
    convex_line(bench, sphere, o, to_float(target - o), false, rng);
  }

  // Sphere from outside, through vertices and edges and from edge extensions
  for (int r = 0; r < 320; r++) {
    Vec3 o;
    if (rng.below(2)) {
      size_t f = 3 * rng.below(uint32_t(sphere.faces.size() / 3));
      int e = int(rng.below(3));
      Vec3 p = sphere.vertices[sphere.faces[f + e]];
      Vec3 q = sphere.vertices[sphere.faces[f + (e + 1) % 3]];
      o = to_float(q + double(8 + rng.below(8)) * (q - p));
    } else {
      o = to_float({rng.range(-9, 9), rng.range(-9, 9), rng.range(-9, 9)});
    }
    Vec3 target = rng.below(3) ? mesh_target(sphere, rng)
                               : to_float({rng.range(-1, 1), rng.range(-1, 1), rng.range(-1, 1)});
    convex_line(bench, sphere, o, to_float(target - o), true, rng);
  }

  // Grid from above, exact and rounded rays at interior vertices and edges
  for (int r = 0; r < 800; r++) {
    int i = 1 + int(rng.below(7));
    int j = 1 + int(rng.below(7));
    Vec3 target = grid.vertices[j * 9 + i];
    int kind = int(rng.below(3));
    if (kind == 1) target = 0.5 * (target + grid.vertices[j * 9 + i + 1]);
    if (kind == 2) target = 0.5 * (target + grid.vertices[(j + 1) * 9 + i]);
    Vec3 d;
    if (rng.below(4) == 0) {
      d = to_float({rng.range(-0.3, 0.3), rng.range(-0.3, 0.3), -1.0});
    } else {
      d = {double(int(rng.below(3)) - 1), double(int(rng.below(3)) - 1),
           -double(4 << rng.below(2))};
    }
    Vec3 o = to_float(target - double(1 << rng.below(3)) * d);
    if (rng.below(2)) {
      add_mesh_ray(bench, grid, o, d, 0, 1, 0, 1, NAN, NAN);
    } else {
      add_mesh_ray(bench, grid, o, d, kCullFront, 0, 0, 0, NAN, NAN);
    }
  }
}

// Float64 distance check on a candidate against the mesh entry or exit
bool distance_close(double t_num, double det, double expected) {
  if (std::isnan(expected)) return true;
  double t = t_num / det;
  return std::fabs(t - expected) <= std::ldexp(1.0, -14) * (1.0 + std::fabs(expected));
}

void check_mesh_rays(Bench& bench) {
  std::vector<int> front(bench.mesh_rays.size(), 0), back(bench.mesh_rays.size(), 0);
  std::vector<std::string> hits(bench.mesh_rays.size());
  std::vector<bool> distance_ok(bench.mesh_rays.size(), true);
  for (const Item& item : bench.items) {
    if (item.group < 0 || !item.got || !item.candidate) continue;
    const MeshRay& mr = bench.mesh_rays[item.group];
    bool is_front = item.front;
    (is_front ? front : back)[item.group]++;
    double t_num = value_of(item.t), det = value_of(item.det);
    if (!distance_close(t_num, det, is_front ? mr.t_in : mr.t_out)) {
      distance_ok[item.group] = false;
    }
    char text[96];
    std::snprintf(text, sizeof text, " prim %u %s t %.9g", item.prim, is_front ? "front" : "back",
                  t_num / det);
    hits[item.group] += text;
  }
  for (size_t g = 0; g < bench.mesh_rays.size(); g++) {
    const MeshRay& mr = bench.mesh_rays[g];
    bool ok = (front[g] + back[g] == mr.expect_total) &&
              (mr.expect_front < 0 || front[g] == mr.expect_front) &&
              (mr.expect_back < 0 || back[g] == mr.expect_back) && distance_ok[g];
    if (ok) {
      bench.passed++;
    } else {
      const RayRecord& ray = bench.rays[mr.ray];
      char text[512];
      std::snprintf(text, sizeof text,
                    "%s ray org %08x %08x %08x dir %08x %08x %08x expected front %d back %d "
                    "total %d, got front %d back %d:",
                    mr.mesh.c_str(), ray.org[0], ray.org[1], ray.org[2], ray.dir[0], ray.dir[1],
                    ray.dir[2], mr.expect_front, mr.expect_back, mr.expect_total, front[g],
                    back[g]);
      bench.report("mesh", text + hits[g]);
    }
  }
}

// Random values with every special class represented
uint32_t special_value(Rng& rng) {
  static const uint32_t kSpecials[] = {0x7F800000u, 0xFF800000u, 0x7FC00000u, 0xFFC00001u,
                                       0x7F800001u, 0x00000001u, 0x80000001u, 0x007FFFFFu,
                                       0x00000000u, 0x80000000u, 0x7F7FFFFFu, 0xFF7FFFFFu};
  return kSpecials[rng.below(sizeof kSpecials / sizeof kSpecials[0])];
}

uint32_t random_flags(Rng& rng) {
  uint32_t flags = 0;
  if (rng.below(4) == 0) flags |= rng.below(2) ? kForceOpaque : kForceNonOpaque;
  if (rng.below(4) == 0) flags |= kCullBack;
  if (rng.below(4) == 0) flags |= kCullFront;
  if (rng.below(6) == 0) flags |= kCullOpaque;
  if (rng.below(6) == 0) flags |= kCullNonOpaque;
  if (rng.below(8) == 0) flags |= 1u << 2;
  return flags;
}

// Random triangles near random rays, some with special values or flags
void build_random(Bench& bench, Rng& rng, int rays, int per_ray) {
  for (int r = 0; r < rays; r++) {
    uint32_t org[3], dir[3];
    double scale = std::ldexp(1.0, int(rng.below(40)) - 20);
    for (int i = 0; i < 3; i++) {
      org[i] = bits_of(float(rng.range(-scale, scale)));
      dir[i] = bits_of(float(rng.range(-1, 1)));
    }
    switch (rng.below(6)) {
      case 0:
        dir[rng.below(3)] = 0;
        break;
      case 1:
        dir[0] = dir[1] = 0;
        dir[rng.below(3)] = bits_of(rng.below(2) ? 1.0f : -1.0f);
        break;
      case 2:
        dir[rng.below(3)] = 0x00000003u | (rng.below(2) << 31);
        break;
      default:
        break;
    }
    if ((dir[0] | dir[1] | dir[2]) == 0) dir[2] = bits_of(1.0f);
    int ray = bench.add_ray(org, dir);
    Vec3 o = {value_of(org[0]), value_of(org[1]), value_of(org[2])};
    Vec3 d = {value_of(dir[0]), value_of(dir[1]), value_of(dir[2])};
    for (int k = 0; k < per_ray; k++) {
      Item item;
      Vec3 centre = o + rng.range(-0.5, 4.0) * scale * d;
      double size = scale * std::ldexp(1.0, -int(rng.below(12)));
      for (int v = 0; v < 3; v++) {
        Vec3 p = centre + Vec3{rng.range(-size, size), rng.range(-size, size),
                               rng.range(-size, size)};
        item.tri.v[v][0] = bits_of(float(p.x));
        item.tri.v[v][1] = bits_of(float(p.y));
        item.tri.v[v][2] = bits_of(float(p.z));
      }
      int special = int(rng.below(16));
      if (special == 0) item.tri.v[rng.below(3)][rng.below(3)] = special_value(rng);
      if (special == 1) std::memcpy(item.tri.v[1], item.tri.v[0], 12);
      if (special == 2) {
        for (int i = 0; i < 3; i++) item.tri.v[rng.below(3)][i] = special_value(rng);
      }
      item.tri.prim = rng.next32();
      item.tri.geom_flags = uint8_t(rng.below(4));
      item.ray = ray;
      item.ray_flags = random_flags(rng);
      item.inst_flags = rng.below(3) == 0 ? (rng.next32() & 0xFu) : 0;
      item.group = -1;
      bench.items.push_back(item);
    }
  }
}

// Rules that hold whatever the arithmetic
void check_rules(Bench& bench) {
  for (const Item& item : bench.items) {
    if (!item.got) {
      bench.report("output", "no result for " + bench.describe(item));
      continue;
    }
    if (item.prim != item.tri.prim) {
      bench.report("prim", bench.describe(item));
      continue;
    }
    bool opaque = rule_opaque(item);
    bool bad = false;
    std::string why;
    if (item.opaque != opaque) {
      bad = true;
      why = "opacity rule";
    }
    bool finite = true;
    for (int v = 0; v < 3; v++) {
      for (int i = 0; i < 3; i++) finite = finite && finite_bits(item.tri.v[v][i]);
    }
    if (item.candidate) {
      bool opacity_skip = ((item.ray_flags & kCullOpaque) && opaque) ||
                          ((item.ray_flags & kCullNonOpaque) && !opaque);
      bool det_positive = !(item.det >> 31);
      bool front = det_positive != bool(item.inst_flags & kInstFlip);
      bool face_skip = !(item.inst_flags & kInstNoCull) &&
                       (((item.ray_flags & kCullBack) && !front) ||
                        ((item.ray_flags & kCullFront) && front));
      if (opacity_skip) {
        why = "opacity culling";
        bad = true;
      }
      if (front != item.front) {
        why = "facing";
        bad = true;
      }
      if (face_skip) {
        why = "face culling";
        bad = true;
      }
      if (!finite) {
        why = "candidate from NaN or infinite vertex";
        bad = true;
      }
    }
    if (bad) {
      bench.report(why.c_str(), bench.describe(item));
    } else {
      bench.passed++;
    }
  }
}

void check_model(Bench& bench) {
#ifdef JRT_HAVE_MODEL
  for (const Item& item : bench.items) {
    if (!item.got) continue;
    const RayRecord& ray = bench.rays[item.ray];
    jrt::SetupRecord setup;
    std::memset(&setup, 0, sizeof setup);
    for (int i = 0; i < 3; i++) {
      setup.org[i] = ray.org[i];
      setup.dir[i] = ray.dir[i];
    }
    setup.kx = ray.kx;
    setup.ky = ray.ky;
    setup.kz = ray.kz;
    setup.sx = ray.sx;
    setup.sy = ray.sy;
    setup.sz = ray.sz;
    uint8_t bytes[64];
    pack_triangle(item.tri, bytes);
    jrt::TriResult expected = jrt::tri_test(bytes, setup, item.ray_flags, item.inst_flags);
    bool same = expected.candidate == item.candidate;
    if (same && expected.candidate) {
      same = expected.t_num == item.t && expected.det == item.det && expected.u_num == item.u &&
             expected.v_num == item.v && expected.front == item.front &&
             expected.opaque == item.opaque;
    }
    if (same) {
      bench.passed++;
    } else {
      char text[256];
      std::snprintf(text, sizeof text,
                    " expected cand %d T %08x det %08x U %08x V %08x front %d opaque %d, got "
                    "cand %d T %08x det %08x U %08x V %08x front %d opaque %d",
                    expected.candidate, expected.t_num, expected.det, expected.u_num,
                    expected.v_num, expected.front, expected.opaque, item.candidate, item.t,
                    item.det, item.u, item.v, item.front, item.opaque);
      bench.report("model", bench.describe(item) + text);
    }
  }
#else
  bench.failed++;
  std::printf("tri: FAIL model kernels not available, bit-exact comparison did not run\n");
#endif
}

// Reset in mid-stream: nothing in flight may come out, and the items issued from the
// first cycle after reset must come out as usual
void check_reset(Bench& bench, Rng& rng) {
  size_t first = bench.items.size();
  build_random(bench, rng, 4, 16);
  size_t next = first;
  for (int cycle = 0; cycle < 10; cycle++) {
    bench.dut->s_valid = 0;
    bench.drive(next++);
    bench.tick();
    bench.collect();
  }
  bench.reset(2);
  for (size_t i = first; i < next; i++) bench.items[i].got = false;
  for (size_t i = first; i < next; i++) bench.items[i].group = -2;
  while (next < bench.items.size()) {
    bench.dut->s_valid = 0;
    bench.drive(next++);
    bench.tick();
    bench.collect();
  }
  bench.dut->s_valid = 0;
  for (int cycle = 0; cycle < kLatency + 4; cycle++) {
    bench.tick();
    bench.collect();
  }
  for (size_t i = first; i < bench.items.size(); i++) {
    Item& item = bench.items[i];
    if (item.group == -2) {
      if (item.got) {
        bench.report("reset", "item issued before reset came out: " + bench.describe(item));
      } else {
        bench.passed++;
      }
      item.got = true;
      item.candidate = false;
      item.prim = item.tri.prim;
      item.opaque = rule_opaque(item);
      item.group = -3;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.dut = std::make_unique<Vjrt_tri_pipe>(bench.context.get());
  const char* seed_arg = bench.context->commandArgsPlusMatch("seed+");
  if (seed_arg && std::strlen(seed_arg) > 6) bench.seed = std::atol(seed_arg + 6);
  long random_rays = 4000;
  const char* count_arg = bench.context->commandArgsPlusMatch("rays+");
  if (count_arg && std::strlen(count_arg) > 6) random_rays = std::atol(count_arg + 6);

  Rng rng(uint64_t(bench.seed) * 0x2545F4914F6CDD1Dull + 7);
  build_mesh_rays(bench, rng);
  build_random(bench, rng, int(random_rays), 24);

  bench.reset(4);
  bench.run(0, rng);
  check_reset(bench, rng);

  check_mesh_rays(bench);
  check_rules(bench);
  // Reset phase items were never compared with the model, so drop them
  std::vector<Item> kept;
  for (const Item& item : bench.items) {
    if (item.group != -3) kept.push_back(item);
  }
  bench.items.swap(kept);
  check_model(bench);

  long candidates = 0, zero_edges = 0;
  for (const Item& item : bench.items) {
    if (!item.got || !item.candidate) continue;
    candidates++;
    if ((item.u & 0x7FFFFFFFu) == 0 || (item.v & 0x7FFFFFFFu) == 0) zero_edges++;
  }
  std::printf("tri: %zu mesh rays, %zu triangles, %ld candidates, %ld with a zero U or V\n",
              bench.mesh_rays.size(), bench.items.size(), candidates, zero_edges);
  bench.dut->final();
  std::printf("tri: %ld passed, %ld failed\n", bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
