// Seeded scenes and a binned-SAH four-wide BVH builder
#include "jrt_scene.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <map>

#include "jrt_random.h"
#include "jrt_softfloat.h"

namespace jrt {

namespace {

struct Vec {
  double x, y, z;
};

Vec operator+(Vec a, Vec b) { return {a.x + b.x, a.y + b.y, a.z + b.z}; }
Vec operator*(Vec a, double s) { return {a.x * s, a.y * s, a.z * s}; }
double length(Vec a) { return std::sqrt(a.x * a.x + a.y * a.y + a.z * a.z); }
Vec normalized(Vec a) { return a * (1.0 / length(a)); }

Triangle make_triangle(Vec a, Vec b, Vec c, uint32_t primitive, bool opaque) {
  Triangle t;
  const Vec corners[3] = {a, b, c};
  for (int i = 0; i < 3; i++) {
    t.v[i][0] = float(corners[i].x);
    t.v[i][1] = float(corners[i].y);
    t.v[i][2] = float(corners[i].z);
  }
  t.primitive = primitive;
  t.opaque = opaque;
  return t;
}

Vec random_point(Random &rng, double half) {
  return {rng.range(-half, half), rng.range(-half, half), rng.range(-half, half)};
}

// Triangles in list order get primitive IDs from first_id
void number(std::vector<Triangle> &list, uint32_t first_id) {
  for (size_t i = 0; i < list.size(); i++) list[i].primitive = first_id + uint32_t(i);
}

void set_opacity(std::vector<Triangle> &list, Random &rng, bool mixed) {
  for (auto &t : list) t.opaque = mixed ? rng.below(3) != 0 : true;
}

std::vector<Triangle> soup(Random &rng, unsigned count, double half) {
  std::vector<Triangle> list;
  for (unsigned i = 0; i < count; i++) {
    Vec center = random_point(rng, half);
    double size = half * (rng.below(4) == 0 ? 0.3 : 0.05) * rng.range(0.2, 1.0);
    Vec a = center + random_point(rng, size);
    Vec b = center + random_point(rng, size);
    Vec c = center + random_point(rng, size);
    list.push_back(make_triangle(a, b, c, 0, true));
  }
  return list;
}

// Cosine-like wave of period one built from parabolas. We avoid the C library's sin
// and cos because their last bits differ between hosts, and so would the scenes.
double wave(double turns) {
  double u = turns - std::floor(turns);
  double v = std::min(u, 1 - u);
  return v < 0.25 ? 1 - 16 * v * v : 16 * (0.5 - v) * (0.5 - v) - 1;
}

// Heightfield of columns x rows cells, two triangles each
std::vector<Triangle> grid(Random &rng, unsigned columns, unsigned rows, double cell) {
  double phase[4];
  for (double &p : phase) p = rng.unit();
  auto height = [&](double x, double y) {
    return 0.8 * wave(0.05 * x + phase[0]) * wave(0.043 * y + phase[1]) +
           0.3 * wave(0.21 * x + 0.11 * y + phase[2]) + 0.1 * wave(0.46 * y + phase[3]);
  };
  std::vector<Triangle> list;
  double x0 = -0.5 * columns * cell;
  double y0 = -0.5 * rows * cell;
  for (unsigned j = 0; j < rows; j++) {
    for (unsigned i = 0; i < columns; i++) {
      auto corner = [&](unsigned di, unsigned dj) {
        double x = x0 + (i + di) * cell;
        double y = y0 + (j + dj) * cell;
        return Vec{x, y, height(x, y)};
      };
      Vec p00 = corner(0, 0), p10 = corner(1, 0), p01 = corner(0, 1), p11 = corner(1, 1);
      list.push_back(make_triangle(p00, p10, p11, 0, true));
      list.push_back(make_triangle(p00, p11, p01, 0, true));
    }
  }
  return list;
}

// Box [lo, hi] split into nx, ny, nz cells per face, wound outward
std::vector<Triangle> subdivided_box(Vec lo, Vec hi, const unsigned cells[3]) {
  std::vector<Triangle> list;
  const double low[3] = {lo.x, lo.y, lo.z};
  const double high[3] = {hi.x, hi.y, hi.z};
  for (int axis = 0; axis < 3; axis++) {
    int u = (axis + 1) % 3;
    int v = (axis + 2) % 3;
    for (int side = 0; side < 2; side++) {
      double plane = side ? high[axis] : low[axis];
      for (unsigned i = 0; i < cells[u]; i++) {
        for (unsigned j = 0; j < cells[v]; j++) {
          auto point = [&](unsigned di, unsigned dj) {
            double p[3];
            p[axis] = plane;
            p[u] = low[u] + (high[u] - low[u]) * double(i + di) / cells[u];
            p[v] = low[v] + (high[v] - low[v]) * double(j + dj) / cells[v];
            return Vec{p[0], p[1], p[2]};
          };
          Vec a = point(0, 0), b = point(1, 0), c = point(1, 1), d = point(0, 1);
          // u x v points along +axis, so the high face keeps this order
          if (side) {
            list.push_back(make_triangle(a, b, c, 0, true));
            list.push_back(make_triangle(a, c, d, 0, true));
          } else {
            list.push_back(make_triangle(a, c, b, 0, true));
            list.push_back(make_triangle(a, d, c, 0, true));
          }
        }
      }
    }
  }
  return list;
}

// Icosphere with vertices shared by index, so shared edges are bit-identical
std::vector<Triangle> icosphere(unsigned levels, Vec center, double radius) {
  double g = (1.0 + std::sqrt(5.0)) / 2.0;
  std::vector<Vec> vertices = {{-1, g, 0}, {1, g, 0},   {-1, -g, 0}, {1, -g, 0},
                               {0, -1, g}, {0, 1, g},   {0, -1, -g}, {0, 1, -g},
                               {g, 0, -1}, {g, 0, 1},   {-g, 0, -1}, {-g, 0, 1}};
  for (auto &v : vertices) v = normalized(v);
  std::vector<std::array<int, 3>> faces = {
      {0, 11, 5}, {0, 5, 1},  {0, 1, 7},   {0, 7, 10}, {0, 10, 11}, {1, 5, 9}, {5, 11, 4},
      {11, 10, 2}, {10, 7, 6}, {7, 1, 8},  {3, 9, 4},  {3, 4, 2},   {3, 2, 6}, {3, 6, 8},
      {3, 8, 9},  {4, 9, 5},  {2, 4, 11},  {6, 2, 10}, {8, 6, 7},   {9, 8, 1}};
  for (unsigned level = 0; level < levels; level++) {
    std::map<std::pair<int, int>, int> middle;
    auto midpoint = [&](int a, int b) {
      auto key = std::make_pair(std::min(a, b), std::max(a, b));
      auto found = middle.find(key);
      if (found != middle.end()) return found->second;
      vertices.push_back(normalized((vertices[a] + vertices[b]) * 0.5));
      int index = int(vertices.size()) - 1;
      middle[key] = index;
      return index;
    };
    std::vector<std::array<int, 3>> next;
    for (auto &f : faces) {
      int ab = midpoint(f[0], f[1]), bc = midpoint(f[1], f[2]), ca = midpoint(f[2], f[0]);
      next.push_back({f[0], ab, ca});
      next.push_back({f[1], bc, ab});
      next.push_back({f[2], ca, bc});
      next.push_back({ab, bc, ca});
    }
    faces = next;
  }
  std::vector<Triangle> list;
  for (auto &f : faces) {
    // Outward normals make rays from outside front-facing
    list.push_back(make_triangle(center + vertices[f[0]] * radius,
                                 center + vertices[f[1]] * radius,
                                 center + vertices[f[2]] * radius, 0, true));
  }
  return list;
}

// Rotation from a random unit quaternion, drawn inside the unit 4-ball
// Tetrahedron subdivided five times (4,096 faces) with its vertices pushed onto a
// bumpy sphere. Vertices are shared by index, so the mesh stays closed.
std::vector<Triangle> bumpy_sphere(double radius) {
  std::vector<Vec> vertices = {{1, 1, 1}, {1, -1, -1}, {-1, 1, -1}, {-1, -1, 1}};
  std::vector<std::array<int, 3>> faces = {{0, 1, 2}, {1, 3, 2}, {0, 2, 3}, {0, 3, 1}};
  for (unsigned level = 0; level < 5; level++) {
    std::map<std::pair<int, int>, int> middle;
    auto midpoint = [&](int a, int b) {
      auto key = std::make_pair(std::min(a, b), std::max(a, b));
      auto found = middle.find(key);
      if (found != middle.end()) return found->second;
      vertices.push_back((vertices[a] + vertices[b]) * 0.5);
      int index = int(vertices.size()) - 1;
      middle[key] = index;
      return index;
    };
    std::vector<std::array<int, 3>> next;
    for (auto &f : faces) {
      int ab = midpoint(f[0], f[1]), bc = midpoint(f[1], f[2]), ca = midpoint(f[2], f[0]);
      next.push_back({f[0], ab, ca});
      next.push_back({f[1], bc, ab});
      next.push_back({f[2], ca, bc});
      next.push_back({ab, bc, ca});
    }
    faces = next;
  }

  // Bumps from a polynomial of the unit direction, at most 6% of the radius
  for (auto &v : vertices) {
    Vec n = normalized(v);
    double bump = n.x * n.y * n.z * 2.5 + (n.x * n.x - n.y * n.y) * 0.6 * n.z;
    v = n * (radius * (1 + 0.06 * std::max(-1.0, std::min(1.0, bump))));
  }
  std::vector<Triangle> list;
  for (auto &f : faces) {
    list.push_back(make_triangle(vertices[f[0]], vertices[f[1]], vertices[f[2]], 0, true));
  }
  return list;
}

void random_rotation(Random &rng, double r[3][3]) {
  double q[4], norm = 0;
  do {
    norm = 0;
    for (double &c : q) {
      c = rng.range(-1.0, 1.0);
      norm += c * c;
    }
  } while (norm < 0.01 || norm > 1.0);
  double scale = 1.0 / std::sqrt(norm);
  double w = q[0] * scale, x = q[1] * scale, y = q[2] * scale, z = q[3] * scale;
  double m[3][3] = {{1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)},
                    {2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x)},
                    {2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)}};
  std::memcpy(r, m, sizeof m);
}

bool invert3x4(const double m[12], double out[12]) {
  double a = m[0], b = m[1], c = m[2], d = m[4], e = m[5], f = m[6], g = m[8], h = m[9],
         i = m[10];
  double det = a * (e * i - f * h) - b * (d * i - f * g) + c * (d * h - e * g);
  if (std::fabs(det) < 1e-30) return false;
  double inv[9] = {(e * i - f * h) / det,  -(b * i - c * h) / det, (b * f - c * e) / det,
                   -(d * i - f * g) / det, (a * i - c * g) / det,  -(a * f - c * d) / det,
                   (d * h - e * g) / det,  -(a * h - b * g) / det, (a * e - b * d) / det};
  for (int r = 0; r < 3; r++) {
    for (int k = 0; k < 3; k++) out[4 * r + k] = inv[3 * r + k];
    out[4 * r + 3] = -(inv[3 * r] * m[3] + inv[3 * r + 1] * m[7] + inv[3 * r + 2] * m[11]);
  }
  return true;
}

Instance random_instance(Random &rng, uint32_t blas, uint32_t id, double half) {
  double rotation[3][3];
  random_rotation(rng, rotation);
  double scale[3];
  double uniform = rng.range(0.5, 2.0);
  for (double &s : scale) s = rng.below(3) == 0 ? rng.range(0.5, 2.0) : uniform;
  if (rng.below(4) == 0) scale[0] = -scale[0];
  Vec move = random_point(rng, half);
  double object_to_world[12];
  for (int r = 0; r < 3; r++) {
    for (int k = 0; k < 3; k++) object_to_world[4 * r + k] = rotation[r][k] * scale[k];
  }
  object_to_world[3] = move.x;
  object_to_world[7] = move.y;
  object_to_world[11] = move.z;
  double world_to_object[12];
  invert3x4(object_to_world, world_to_object);
  Instance inst;
  for (int k = 0; k < 12; k++) inst.matrix[k] = float(world_to_object[k]);
  inst.blas = blas;
  inst.id = id;
  inst.mask = rng.below(8) == 0 ? uint8_t(1u << rng.below(8)) : uint8_t(0xFF);
  inst.flags = 0;
  if (rng.below(4) == 0) inst.flags |= rng.below(2) ? 1 : 2;
  if (rng.below(5) == 0) inst.flags |= 4;
  if (rng.below(5) == 0) inst.flags |= 8;
  return inst;
}

}  // namespace

double Scene::extent() const {
  double largest = 0;
  for (const auto &t : world) {
    for (const auto &v : t.v) {
      for (float c : v) largest = std::max(largest, double(std::fabs(c)));
    }
  }
  for (const auto &inst : instances) {
    double m[12], back[12];
    for (int k = 0; k < 12; k++) m[k] = inst.matrix[k];
    invert3x4(m, back);
    for (const auto &t : blases[inst.blas]) {
      for (const auto &v : t.v) {
        for (int r = 0; r < 3; r++) {
          double c = back[4 * r] * v[0] + back[4 * r + 1] * v[1] + back[4 * r + 2] * v[2] +
                     back[4 * r + 3];
          largest = std::max(largest, std::fabs(c));
        }
      }
    }
  }
  return largest;
}

Scene make_scene(const SceneOptions &options) {
  Random rng(options.seed * 0x9E3779B97F4A7C15ull + unsigned(options.kind));
  Scene scene;
  switch (options.kind) {
    case SceneKind::kSoup:
      scene.name = "soup";
      scene.world = soup(rng, options.triangles, 8.0);
      break;
    case SceneKind::kGrid:
      scene.name = "grid";
      scene.world = grid(rng, 64, 32, 0.5);
      break;
    case SceneKind::kSphere:
      scene.name = "sphere";
      scene.world = bumpy_sphere(8.0);
      break;
    case SceneKind::kClosed: {
      scene.name = "closed";
      scene.convex_closed = true;
      if (options.seed % 2 == 0) {
        unsigned cells[3] = {2 + rng.below(5), 2 + rng.below(5), 2 + rng.below(5)};
        Vec lo{-double(1 + rng.below(4)), -double(1 + rng.below(4)), -double(1 + rng.below(4))};
        Vec hi{double(1 + rng.below(4)), double(1 + rng.below(4)), double(1 + rng.below(4))};
        scene.world = subdivided_box(lo, hi, cells);
        scene.axis_aligned = true;
      } else {
        scene.world = icosphere(1 + rng.below(2), random_point(rng, 1.0), rng.range(1.0, 4.0));
      }
      break;
    }
    case SceneKind::kAxisBoxes: {
      scene.name = "axis";
      scene.axis_aligned = true;
      const unsigned ones[3] = {1, 1, 1};
      for (int b = 0; b < 12; b++) {
        Vec lo{double(int(rng.below(16)) - 8), double(int(rng.below(16)) - 8),
               double(int(rng.below(16)) - 8)};
        Vec size{double(1 + rng.below(4)) * 0.5, double(1 + rng.below(4)) * 0.5,
                 double(1 + rng.below(4)) * 0.5};
        auto box = subdivided_box(lo, lo + size, ones);
        scene.world.insert(scene.world.end(), box.begin(), box.end());
      }
      break;
    }
    case SceneKind::kDeep: {
      // One wide triangle per depth, so the chain pushes all but one of them
      scene.name = "deep";
      for (unsigned level = 0; level < options.depth; level++) {
        double z = 0.25 * double(options.depth - level);
        scene.world.push_back(make_triangle({-40, -40, z}, {40, -40, z}, {0, 40, z + 0.0625}, 0,
                                            true));
      }
      break;
    }
    case SceneKind::kLayers: {
      // Triangles spread over a square, one per depth, so that a chain build nests
      // every inner box over the whole square and a ray going down it visits one
      // node per three triangles. At the default size it rarely enters a leaf.
      scene.name = "layers";
      for (unsigned level = 0; level < options.triangles; level++) {
        Vec center{rng.range(-8.0, 8.0), rng.range(-8.0, 8.0), 8.0 - 16.0 * (level + 0.5) / options.triangles};
        Vec a = center + random_point(rng, options.layer_size);
        Vec b = center + random_point(rng, options.layer_size);
        Vec c = center + random_point(rng, options.layer_size);
        scene.world.push_back(make_triangle(a, b, c, 0, true));
      }
      break;
    }
    case SceneKind::kInstanced: {
      scene.name = "instanced";
      scene.blases.push_back(soup(rng, 96, 2.0));
      scene.blases.push_back(icosphere(2, {0, 0, 0}, 1.5));
      scene.blases.push_back(grid(rng, 8, 8, 0.5));
      uint32_t next_id = 0;
      for (auto &blas : scene.blases) {
        number(blas, next_id);
        next_id += uint32_t(blas.size());
        set_opacity(blas, rng, options.mixed_opacity);
      }
      for (uint32_t i = 0; i < 14; i++) {
        scene.instances.push_back(random_instance(rng, rng.below(3), 100 + 7 * i, 8.0));
      }
      scene.world = soup(rng, 24, 8.0);
      number(scene.world, next_id);
      set_opacity(scene.world, rng, options.mixed_opacity);
      return scene;
    }
    case SceneKind::kTwoInstances: {
      // Two copies of one soup, the second moved by a small fraction of its size, so
      // a ray aimed at a triangle of the first passes through both instance boxes
      scene.name = "two-instances";
      scene.blases.push_back(soup(rng, options.triangles, 2.0));
      number(scene.blases[0], 0);
      set_opacity(scene.blases[0], rng, options.mixed_opacity);
      const double shift[2] = {0.0, 0.0625};
      for (uint32_t i = 0; i < 2; i++) {
        Instance inst;
        for (int k = 0; k < 12; k++) inst.matrix[k] = k % 5 == 0 ? 1.0f : 0.0f;
        for (int r = 0; r < 3; r++) inst.matrix[4 * r + 3] = float(-shift[i]);
        inst.blas = 0;
        inst.id = 200 + i;
        inst.mask = 0xFF;
        inst.flags = 0;
        scene.instances.push_back(inst);
      }
      return scene;
    }
  }
  number(scene.world, 0);
  set_opacity(scene.world, rng, options.mixed_opacity);
  return scene;
}

namespace {

struct Box {
  double lo[3] = {INFINITY, INFINITY, INFINITY};
  double hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  void grow(const Box &b) {
    for (int a = 0; a < 3; a++) {
      lo[a] = std::min(lo[a], b.lo[a]);
      hi[a] = std::max(hi[a], b.hi[a]);
    }
  }
  double area() const {
    double d[3];
    for (int a = 0; a < 3; a++) d[a] = std::max(0.0, hi[a] - lo[a]);
    return 2 * (d[0] * d[1] + d[1] * d[2] + d[2] * d[0]);
  }
};

struct Item {
  Box box;
  double centroid[3];
  bool instance;
  uint32_t index;
};

struct Child {
  int type = 0;           // 0 empty, 1 internal, 2 leaf, 3 instance
  Box box;
  int node = -1;          // internal: index into nodes
  std::vector<uint32_t> items;
};

struct BuildNode {
  Child children[4];
};

class Builder {
 public:
  Builder(std::vector<Item> items, const BuildOptions &options)
      : items_(std::move(items)), options_(options) {}

  std::vector<BuildNode> nodes;
  unsigned max_depth = 0;

  int build() {
    std::vector<uint32_t> all(items_.size());
    for (uint32_t i = 0; i < all.size(); i++) all[i] = i;
    return options_.chain ? build_chain(all, 1) : build_sah(all, 1);
  }

  const std::vector<Item> &items() const { return items_; }

 private:
  Box bounds(const std::vector<uint32_t> &group) const {
    Box b;
    for (uint32_t i : group) b.grow(items_[i].box);
    return b;
  }

  bool is_leaf(const std::vector<uint32_t> &group) const {
    if (group.size() == 1 && items_[group[0]].instance) return true;
    if (group.size() > options_.max_leaf) return false;
    for (uint32_t i : group) {
      if (items_[i].instance) return false;
    }
    return true;
  }

  Child make_child(std::vector<uint32_t> group, unsigned depth) {
    Child child;
    child.box = bounds(group);
    if (is_leaf(group)) {
      child.type = items_[group[0]].instance ? 3 : 2;
      child.items = group;
    } else {
      child.type = 1;
      child.node = options_.chain ? build_chain(group, depth + 1) : build_sah(group, depth + 1);
    }
    return child;
  }

  // Binned SAH split of one group into two
  void split(const std::vector<uint32_t> &group, std::vector<uint32_t> &left,
             std::vector<uint32_t> &right) const {
    const unsigned bins = options_.bins;
    double best_cost = INFINITY;
    int best_axis = -1;
    unsigned best_bin = 0;
    double best_lo = 0, best_scale = 0;
    for (int a = 0; a < 3; a++) {
      double lo = INFINITY, hi = -INFINITY;
      for (uint32_t i : group) {
        lo = std::min(lo, items_[i].centroid[a]);
        hi = std::max(hi, items_[i].centroid[a]);
      }
      if (!(hi > lo)) continue;
      double scale = bins / (hi - lo);
      std::vector<Box> boxes(bins);
      std::vector<unsigned> counts(bins, 0);
      for (uint32_t i : group) {
        unsigned b = std::min(bins - 1, unsigned((items_[i].centroid[a] - lo) * scale));
        boxes[b].grow(items_[i].box);
        counts[b]++;
      }
      for (unsigned cut = 1; cut < bins; cut++) {
        Box lb, rb;
        unsigned lc = 0, rc = 0;
        for (unsigned b = 0; b < cut; b++) {
          lb.grow(boxes[b]);
          lc += counts[b];
        }
        for (unsigned b = cut; b < bins; b++) {
          rb.grow(boxes[b]);
          rc += counts[b];
        }
        if (lc == 0 || rc == 0) continue;
        double cost = lb.area() * lc + rb.area() * rc;
        if (cost < best_cost) {
          best_cost = cost;
          best_axis = a;
          best_bin = cut;
          best_lo = lo;
          best_scale = scale;
        }
      }
    }
    left.clear();
    right.clear();
    if (best_axis < 0) {
      // Coincident centroids: split by count
      size_t half = group.size() / 2;
      left.assign(group.begin(), group.begin() + half);
      right.assign(group.begin() + half, group.end());
      return;
    }
    for (uint32_t i : group) {
      unsigned b = std::min(bins - 1,
                            unsigned((items_[i].centroid[best_axis] - best_lo) * best_scale));
      (b < best_bin ? left : right).push_back(i);
    }
  }

  int build_sah(const std::vector<uint32_t> &group, unsigned depth) {
    max_depth = std::max(max_depth, depth);
    std::vector<std::vector<uint32_t>> groups = {group};
    while (groups.size() < 4) {
      int pick = -1;
      double pick_area = -1;
      for (size_t g = 0; g < groups.size(); g++) {
        if (groups[g].size() < 2) continue;
        if (groups.size() > 1 && is_leaf(groups[g])) continue;
        double area = bounds(groups[g]).area() * double(groups[g].size());
        if (area > pick_area) {
          pick_area = area;
          pick = int(g);
        }
      }
      if (pick < 0) break;
      std::vector<uint32_t> left, right;
      split(groups[pick], left, right);
      groups[pick] = left;
      groups.push_back(right);
    }
    int index = int(nodes.size());
    nodes.emplace_back();
    for (size_t g = 0; g < groups.size(); g++) {
      Child child = make_child(groups[g], depth);
      nodes[index].children[g] = child;
    }
    return index;
  }

  // Farthest items along z become leaves, the rest one internal child
  int build_chain(std::vector<uint32_t> group, unsigned depth) {
    max_depth = std::max(max_depth, depth);
    std::sort(group.begin(), group.end(), [&](uint32_t a, uint32_t b) {
      return items_[a].centroid[2] > items_[b].centroid[2];
    });
    int index = int(nodes.size());
    nodes.emplace_back();
    if (group.size() <= 4) {
      for (size_t k = 0; k < group.size(); k++) {
        nodes[index].children[k] = make_child({group[k]}, depth);
      }
      return index;
    }
    std::vector<uint32_t> rest(group.begin() + 3, group.end());
    Child inner = make_child(rest, depth);
    nodes[index].children[0] = inner;
    for (int k = 0; k < 3; k++) nodes[index].children[1 + k] = make_child({group[k]}, depth);
    return index;
  }

  std::vector<Item> items_;
  BuildOptions options_;
};

Box triangle_box(const Triangle &t) {
  Box b;
  for (const auto &v : t.v) {
    for (int a = 0; a < 3; a++) {
      b.lo[a] = std::min(b.lo[a], double(v[a]));
      b.hi[a] = std::max(b.hi[a], double(v[a]));
    }
  }
  return b;
}

void store32(uint8_t *bytes, uint32_t value) {
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(value >> (8 * i));
}

uint32_t load32(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) | (uint32_t(bytes[2]) << 16) |
         (uint32_t(bytes[3]) << 24);
}

// Quantized frame of one axis: origin, exponent and the per-child bounds
bool quantize_axis(const Box *boxes, const bool *used, int axis, float &origin, int &exponent,
                   uint8_t qlo[4], uint8_t qhi[4], std::string &error) {
  double lo = INFINITY, hi = -INFINITY;
  for (int c = 0; c < 4; c++) {
    if (!used[c]) continue;
    lo = std::min(lo, boxes[c].lo[axis]);
    hi = std::max(hi, boxes[c].hi[axis]);
  }
  int start = 1;
  if (hi > lo) {
    start = std::max(1, int(std::floor(std::log2((hi - lo) / 255.0))) + 127 - 1);
  }
  for (int e = start; e <= 254; e++) {
    double s = std::ldexp(1.0, e - 127);
    double n = std::floor(lo / s) * s;
    if (std::fabs(n) >= std::ldexp(s, 24)) continue;
    if (n + 255 * s < hi) continue;
    bool fits = true;
    for (int c = 0; c < 4 && fits; c++) {
      if (!used[c]) {
        qlo[c] = qhi[c] = 0;
        continue;
      }
      double low = std::max(0.0, std::min(255.0, std::floor((boxes[c].lo[axis] - n) / s)));
      double high = std::max(0.0, std::min(255.0, std::ceil((boxes[c].hi[axis] - n) / s)));
      while (low > 0 && n + low * s > boxes[c].lo[axis]) low -= 1;
      while (high < 255 && n + high * s < boxes[c].hi[axis]) high += 1;
      // Exact check: n and the bounds are multiples of s below 2^26 s
      if (n + low * s > boxes[c].lo[axis] || n + high * s < boxes[c].hi[axis]) fits = false;
      qlo[c] = uint8_t(low);
      qhi[c] = uint8_t(high);
    }
    if (!fits) continue;
    origin = float(n);
    if (double(origin) != n) continue;
    exponent = e;
    return true;
  }
  char text[160];
  snprintf(text, sizeof text, "no quantization for axis %d of [%g, %g]", axis, lo, hi);
  error = text;
  return false;
}

struct Layout {
  std::vector<Record> records;
  uint32_t allocate() {
    records.emplace_back();
    records.back().fill(0);
    return uint32_t(records.size() - 1);
  }
};

class Writer {
 public:
  Writer(const Builder &builder, const std::vector<Triangle> &triangles,
         const std::vector<Instance> &instances, const std::vector<uint64_t> &blas_bases,
         Image &image)
      : builder_(builder), triangles_(triangles), instances_(instances),
        blas_bases_(blas_bases), image_(image) {}

  bool write_node(int index, uint32_t offset, std::string &error) {
    const BuildNode &node = builder_.nodes[index];
    Box boxes[4];
    bool used[4];
    for (int c = 0; c < 4; c++) {
      boxes[c] = node.children[c].box;
      used[c] = node.children[c].type != 0;
    }
    Record record;
    record.fill(0);
    for (int a = 0; a < 3; a++) {
      float origin = 0;
      int exponent = 1;
      uint8_t qlo[4], qhi[4];
      if (!quantize_axis(boxes, used, a, origin, exponent, qlo, qhi, error)) return false;
      store32(record.data() + 4 * a, fp_bits(origin));
      record[12 + a] = uint8_t(exponent);
      for (int c = 0; c < 4; c++) {
        record[16 + 6 * c + a] = qlo[c];
        record[16 + 6 * c + 3 + a] = qhi[c];
      }
      image_.boxes_checked += used[0] + used[1] + used[2] + used[3];
    }

    for (int c = 0; c < 4; c++) {
      const Child &child = node.children[c];
      uint32_t target = 0;
      uint8_t meta = uint8_t(child.type);
      if (child.type == 1) {
        target = layout.allocate();
        if (!write_node(child.node, target, error)) return false;
      } else if (child.type == 2) {
        target = uint32_t(layout.records.size());
        for (uint32_t item : child.items) write_triangle(builder_.items()[item].index);
        meta |= uint8_t((child.items.size() - 1) << 2);
      } else if (child.type == 3) {
        target = write_instance(builder_.items()[child.items[0]].index);
      }
      record[40 + c] = meta;
      store32(record.data() + 48 + 4 * c, target);
    }
    layout.records[offset] = record;
    node_offsets.push_back(offset);
    image_.nodes++;
    return true;
  }

  Layout layout;
  std::vector<uint32_t> node_offsets;

 private:
  void write_triangle(uint32_t index) {
    const Triangle &t = triangles_[index];
    uint32_t offset = layout.allocate();
    Record &record = layout.records[offset];
    for (int v = 0; v < 3; v++) {
      for (int a = 0; a < 3; a++) store32(record.data() + 12 * v + 4 * a, fp_bits(t.v[v][a]));
    }
    store32(record.data() + 36, t.primitive);
    record[40] = t.opaque ? 1 : 0;
  }

  uint32_t write_instance(uint32_t index) {
    const Instance &inst = instances_[index];
    uint32_t offset = layout.allocate();
    Record &record = layout.records[offset];
    for (int k = 0; k < 12; k++) store32(record.data() + 4 * k, fp_bits(inst.matrix[k]));
    uint64_t base = blas_bases_[inst.blas];
    store32(record.data() + 48, uint32_t(base));
    store32(record.data() + 52, uint32_t(base >> 32));
    store32(record.data() + 56, inst.id);
    record[60] = inst.mask;
    record[61] = inst.flags;
    return offset;
  }

  const Builder &builder_;
  const std::vector<Triangle> &triangles_;
  const std::vector<Instance> &instances_;
  const std::vector<uint64_t> &blas_bases_;
  Image &image_;
};

bool write_bvh(std::vector<Item> items, const BuildOptions &options,
               const std::vector<Triangle> &triangles, const std::vector<Instance> &instances,
               const std::vector<uint64_t> &blas_bases, uint64_t base, Image &image,
               std::string &error, uint64_t &end) {
  Builder builder(std::move(items), options);
  int root = builder.build();
  Writer writer(builder, triangles, instances, blas_bases, image);
  uint32_t root_offset = writer.layout.allocate();
  if (!writer.write_node(root, root_offset, error)) return false;
  image.max_node_depth = std::max(image.max_node_depth, builder.max_depth);
  for (size_t i = 0; i < writer.layout.records.size(); i++) {
    image.memory.write(base + 64 * i, writer.layout.records[i]);
  }
  for (uint32_t offset : writer.node_offsets) image.node_addresses.push_back(base + 64 * uint64_t(offset));
  end = base + 64 * writer.layout.records.size();
  return true;
}

std::vector<Item> triangle_items(const std::vector<Triangle> &triangles) {
  std::vector<Item> items;
  for (uint32_t i = 0; i < triangles.size(); i++) {
    Item item;
    item.box = triangle_box(triangles[i]);
    for (int a = 0; a < 3; a++) item.centroid[a] = 0.5 * (item.box.lo[a] + item.box.hi[a]);
    item.instance = false;
    item.index = i;
    items.push_back(item);
  }
  return items;
}

// World box of an instance from its BLAS box, padded for the transform's rounding
Box instance_box(const Instance &inst, const std::vector<Triangle> &blas) {
  Box object;
  for (const auto &t : blas) object.grow(triangle_box(t));
  double m[12], back[12];
  for (int k = 0; k < 12; k++) m[k] = inst.matrix[k];
  invert3x4(m, back);
  Box world;
  for (int corner = 0; corner < 8; corner++) {
    double p[3];
    for (int a = 0; a < 3; a++) p[a] = (corner >> a) & 1 ? object.hi[a] : object.lo[a];
    Box point;
    for (int r = 0; r < 3; r++) {
      double c = back[4 * r] * p[0] + back[4 * r + 1] * p[1] + back[4 * r + 2] * p[2] +
                 back[4 * r + 3];
      point.lo[r] = point.hi[r] = c;
    }
    world.grow(point);
  }
  double size = 0;
  for (int a = 0; a < 3; a++) {
    size = std::max(size, std::fabs(world.lo[a]));
    size = std::max(size, std::fabs(world.hi[a]));
  }
  for (int a = 0; a < 3; a++) {
    world.lo[a] -= size * 1e-3;
    world.hi[a] += size * 1e-3;
  }
  return world;
}

}  // namespace

bool build_image(const Scene &scene, const BuildOptions &options, uint64_t base, Image &image,
                 std::string &error) {
  image = Image();
  image.root = base;

  // BLASes go first in memory after the TLAS region, so lay them out separately
  uint64_t blas_area = base + (uint64_t(1) << 24);
  uint64_t next = blas_area;
  BuildOptions blas_options = options;
  blas_options.chain = false;
  for (const auto &blas : scene.blases) {
    image.blas_bases.push_back(next);
    uint64_t end = 0;
    if (!write_bvh(triangle_items(blas), blas_options, blas, {}, {}, next, image, error, end)) {
      return false;
    }
    next = (end + 4095) & ~uint64_t(4095);
  }

  std::vector<Item> items = triangle_items(scene.world);
  for (uint32_t i = 0; i < scene.instances.size(); i++) {
    Item item;
    item.box = instance_box(scene.instances[i], scene.blases[scene.instances[i].blas]);
    for (int a = 0; a < 3; a++) item.centroid[a] = 0.5 * (item.box.lo[a] + item.box.hi[a]);
    item.instance = true;
    item.index = i;
    items.push_back(item);
  }
  uint64_t end = 0;
  if (!write_bvh(items, options, scene.world, scene.instances, image.blas_bases, base, image,
                 error, end)) {
    return false;
  }
  if (end > blas_area) {
    error = "TLAS overlaps the BLAS area";
    return false;
  }
  return true;
}

namespace {

void dump_bvh(const Memory &memory, uint64_t base, bool top, std::string &out,
              std::vector<uint64_t> &blases) {
  std::vector<std::pair<uint32_t, int>> pending = {{0, 0}};
  char line[256];
  while (!pending.empty()) {
    auto [offset, indent] = pending.back();
    pending.pop_back();
    Record node;
    if (!memory.read(base + 64 * uint64_t(offset), node)) continue;
    std::string pad(2 * size_t(indent), ' ');
    snprintf(line, sizeof line, "%snode %u origin %.9g %.9g %.9g exp %u %u %u\n", pad.c_str(),
             offset, fp_value(load32(node.data())), fp_value(load32(node.data() + 4)),
             fp_value(load32(node.data() + 8)), node[12], node[13], node[14]);
    out += line;
    for (int c = 0; c < 4; c++) {
      uint8_t meta = node[40 + c];
      uint32_t target = load32(node.data() + 48 + 4 * c);
      const uint8_t *q = node.data() + 16 + 6 * c;
      int type = meta & 3;
      if (type == 0) continue;
      static const char *const names[] = {"empty", "node", "leaf", "instance"};
      snprintf(line, sizeof line, "%s  child %d %s -> %u q [%u %u %u]-[%u %u %u]", pad.c_str(), c,
               names[type], target, q[0], q[1], q[2], q[3], q[4], q[5]);
      out += line;
      if (type == 2) {
        unsigned count = ((meta >> 2) & 7) + 1;
        snprintf(line, sizeof line, " tris %u:", count);
        out += line;
        for (unsigned i = 0; i < count; i++) {
          Record tri;
          memory.read(base + 64 * uint64_t(target + i), tri);
          snprintf(line, sizeof line, " %u%s", load32(tri.data() + 36), tri[40] & 1 ? "" : "n");
          out += line;
        }
      } else if (type == 3 && top) {
        Record inst;
        memory.read(base + 64 * uint64_t(target), inst);
        uint64_t blas = uint64_t(load32(inst.data() + 48)) |
                        (uint64_t(load32(inst.data() + 52)) << 32);
        snprintf(line, sizeof line, " id %u mask %02x flags %x blas %012" PRIx64,
                 load32(inst.data() + 56), inst[60], inst[61], blas);
        out += line;
        if (std::find(blases.begin(), blases.end(), blas) == blases.end()) blases.push_back(blas);
      }
      out += "\n";
      if (type == 1) pending.push_back({target, indent + 1});
    }
  }
}

}  // namespace

std::string dump_image(const Image &image) {
  std::string out;
  char line[128];
  snprintf(line, sizeof line, "TLAS at %012" PRIx64 "\n", image.root);
  out += line;
  std::vector<uint64_t> blases;
  dump_bvh(image.memory, image.root, true, out, blases);
  for (uint64_t blas : blases) {
    snprintf(line, sizeof line, "BLAS at %012" PRIx64 "\n", blas);
    out += line;
    dump_bvh(image.memory, blas, false, out, blases);
  }
  return out;
}

bool write_scene_text(const Scene &scene, const std::string &path) {
  FILE *out = fopen(path.c_str(), "w");
  if (!out) return false;
  fprintf(out, "scene %s\n", scene.name.c_str());
  auto put_triangle = [&](const char *prefix, const Triangle &t) {
    fprintf(out, "%s %u %d", prefix, t.primitive, t.opaque ? 1 : 0);
    for (const auto &v : t.v) {
      for (float c : v) fprintf(out, " %08x", fp_bits(c));
    }
    fprintf(out, "\n");
  };
  for (const auto &t : scene.world) put_triangle("W", t);
  for (size_t b = 0; b < scene.blases.size(); b++) {
    std::string prefix = "B " + std::to_string(b);
    for (const auto &t : scene.blases[b]) put_triangle(prefix.c_str(), t);
  }
  for (const auto &inst : scene.instances) {
    fprintf(out, "I %u %u %u %u", inst.blas, inst.id, inst.mask, inst.flags);
    for (float m : inst.matrix) fprintf(out, " %08x", fp_bits(m));
    fprintf(out, "\n");
  }
  return fclose(out) == 0;
}

}  // namespace jrt
