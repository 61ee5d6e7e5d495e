// Model traversal against a brute-force loop, plus directed traversal cases
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "jrt_kernels.h"
#include "jrt_model.h"
#include "jrt_random.h"
#include "jrt_scene.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

int passed = 0;
int failed = 0;
std::string out_dir;
uint64_t master_seed = 1;

// Divides seen while the model runs, for the softfloatpy check
std::set<std::tuple<uint32_t, uint32_t, uint32_t, int>> divides;

void log_divide(void *, uint32_t a, uint32_t b, uint32_t q, RoundingMode rm) {
  divides.insert(std::make_tuple(a, b, q, int(rm)));
}

void report(bool ok, const std::string &name, const std::string &detail = "") {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  if (failed <= 40) printf("  FAIL %s %s\n", name.c_str(), detail.c_str());
}

uint32_t bits(double value) { return fp_bits(float(value)); }

// Any-hit decision shared with the float64 checker: accept or ignore by candidate
uint32_t decision_for(uint32_t primitive, uint32_t instance) {
  uint32_t h = primitive * 0x9E3779B1u + instance * 0x85EBCA77u;
  return (h >> 16) & 1;
}

uint32_t decide(const ResultRecord &r, unsigned) { return decision_for(r.primitive, r.instance); }

struct Ray {
  uint32_t org[3], dir[3];
  uint32_t tmin = 0, tmax = kPosInf;
  uint32_t flags = 0, mask = 0xFF;
  bool closest = true;   // the result is the closest hit, so brute force applies
  bool watertight = false;
  bool float64 = true;
};

RayRequest request(const Ray &ray, uint32_t tag) {
  return RayRequest::make(ray.org, ray.dir, ray.tmin, ray.tmax, tag, 3, ray.flags, ray.mask);
}

void store32(uint8_t *bytes, uint32_t value) {
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(value >> (8 * i));
}

Record triangle_record(const Triangle &t) {
  Record record;
  record.fill(0);
  for (int v = 0; v < 3; v++) {
    for (int a = 0; a < 3; a++) store32(record.data() + 12 * v + 4 * a, fp_bits(t.v[v][a]));
  }
  store32(record.data() + 36, t.primitive);
  record[40] = t.opaque ? 1 : 0;
  return record;
}

Record instance_record(const Instance &inst) {
  Record record;
  record.fill(0);
  for (int k = 0; k < 12; k++) store32(record.data() + 4 * k, fp_bits(inst.matrix[k]));
  record[60] = inst.mask;
  record[61] = inst.flags;
  return record;
}

struct Brute {
  bool valid = false;
  uint32_t t = 0, det = 0, u = 0, v = 0, primitive = 0, instance = 0;
  bool front = false;
  unsigned candidates = 0;   // every candidate, before tmin and tmax
};

void consider(Brute &best, const TriResult &r, uint32_t primitive, uint32_t instance,
              const Ray &ray) {
  best.candidates++;
  if (compare_ratio(r.t_num, r.det, ray.tmin, kOne) < 0) return;
  if (compare_ratio(r.t_num, r.det, ray.tmax, kOne) > 0) return;
  if (!r.opaque && decision_for(primitive, instance) == 0) return;
  if (best.valid) {
    int order = compare_ratio(r.t_num, r.det, best.t, best.det);
    if (order > 0) return;
    if (order == 0 && std::make_pair(primitive, instance) >
                          std::make_pair(best.primitive, best.instance)) {
      return;
    }
  }
  best.valid = true;
  best.t = r.t_num;
  best.det = r.det;
  best.u = r.u_num;
  best.v = r.v_num;
  best.primitive = primitive;
  best.instance = instance;
  best.front = r.front;
}

Brute brute_force(const Scene &scene, const Ray &ray) {
  Brute best;
  SetupRecord world = setup(ray.org, ray.dir);
  for (const auto &t : scene.world) {
    Record record = triangle_record(t);
    TriResult r = tri_test(record.data(), world, ray.flags, 0);
    if (r.candidate) consider(best, r, t.primitive, 0xFFFFFFFFu, ray);
  }
  for (const auto &inst : scene.instances) {
    if ((inst.mask & ray.mask) == 0) continue;
    Record inst_bytes = instance_record(inst);
    uint32_t org[3], dir[3];
    if (!instance_transform(inst_bytes.data(), ray.org, ray.dir, org, dir)) continue;
    SetupRecord object = setup(org, dir);
    for (const auto &t : scene.blases[inst.blas]) {
      Record record = triangle_record(t);
      TriResult r = tri_test(record.data(), object, ray.flags, inst.flags);
      if (r.candidate) consider(best, r, t.primitive, inst.id, ray);
    }
  }
  return best;
}

// Every candidate of the world mesh, ignoring range and flags
unsigned crossings(const Scene &scene, const Ray &ray) {
  SetupRecord world = setup(ray.org, ray.dir);
  unsigned count = 0;
  for (const auto &t : scene.world) {
    Record record = triangle_record(t);
    count += tri_test(record.data(), world, 0, 0).candidate ? 1 : 0;
  }
  return count;
}

// Ray generators
struct Point {
  double x[3];
};

Point triangle_point(const Triangle &t, Random &rng, int where) {
  double a = rng.unit(), b = rng.unit();
  if (a + b > 1) {
    a = 1 - a;
    b = 1 - b;
  }
  if (where == 1) b = 0;                    // on the edge v0 to v1
  if (where == 2) a = 1, b = 0;             // on v1
  if (where == 3) a = 0.5, b = 0;           // edge midpoint
  Point p;
  for (int i = 0; i < 3; i++) {
    p.x[i] = (1 - a - b) * t.v[0][i] + a * t.v[1][i] + b * t.v[2][i];
  }
  return p;
}

// World-space point of an instanced triangle, through the inverse matrix
Point to_world(const Instance &inst, Point p) {
  double m[9];
  for (int r = 0; r < 3; r++) {
    for (int k = 0; k < 3; k++) m[3 * r + k] = inst.matrix[4 * r + k];
  }
  double q[3] = {p.x[0] - inst.matrix[3], p.x[1] - inst.matrix[7], p.x[2] - inst.matrix[11]};
  double det = m[0] * (m[4] * m[8] - m[5] * m[7]) - m[1] * (m[3] * m[8] - m[5] * m[6]) +
               m[2] * (m[3] * m[7] - m[4] * m[6]);
  double inv[9] = {(m[4] * m[8] - m[5] * m[7]) / det,  -(m[1] * m[8] - m[2] * m[7]) / det,
                   (m[1] * m[5] - m[2] * m[4]) / det,  -(m[3] * m[8] - m[5] * m[6]) / det,
                   (m[0] * m[8] - m[2] * m[6]) / det,  -(m[0] * m[5] - m[2] * m[3]) / det,
                   (m[3] * m[7] - m[4] * m[6]) / det,  -(m[0] * m[7] - m[1] * m[6]) / det,
                   (m[0] * m[4] - m[1] * m[3]) / det};
  Point w;
  for (int r = 0; r < 3; r++) w.x[r] = inv[3 * r] * q[0] + inv[3 * r + 1] * q[1] + inv[3 * r + 2] * q[2];
  return w;
}

Point scene_point(const Scene &scene, Random &rng, int where) {
  size_t total = scene.world.size();
  for (const auto &inst : scene.instances) total += scene.blases[inst.blas].size();
  size_t pick = rng.below(uint32_t(total));
  if (pick < scene.world.size()) return triangle_point(scene.world[pick], rng, where);
  pick -= scene.world.size();
  for (const auto &inst : scene.instances) {
    const auto &blas = scene.blases[inst.blas];
    if (pick < blas.size()) return to_world(inst, triangle_point(blas[pick], rng, where));
    pick -= blas.size();
  }
  return Point{{0, 0, 0}};
}

Point mesh_center(const Scene &scene) {
  Point c{{0, 0, 0}};
  for (const auto &t : scene.world) {
    for (const auto &v : t.v) {
      for (int a = 0; a < 3; a++) c.x[a] += v[a];
    }
  }
  for (double &x : c.x) x /= 3.0 * double(scene.world.size());
  return c;
}

void aim(Ray &ray, const Point &from, const Point &to) {
  for (int i = 0; i < 3; i++) {
    ray.org[i] = bits(from.x[i]);
    ray.dir[i] = bits(to.x[i] - from.x[i]);
  }
}

Point random_far(Random &rng, double radius) {
  Point p;
  for (double &c : p.x) c = rng.range(-radius, radius);
  return p;
}

void random_flags(Ray &ray, Random &rng) {
  uint32_t roll = rng.below(16);
  if (roll == 0) ray.flags |= 8;
  if (roll == 1) ray.flags |= 16;
  if (roll == 2) ray.flags |= 1;
  if (roll == 3) ray.flags |= 2;
  if (roll == 4) ray.flags |= 32;
  if (roll == 5) ray.flags |= 64;
  if (roll == 6) ray.mask = 1u << rng.below(8);
  if (roll == 7) {
    ray.flags |= 4;
    ray.closest = false;
  }
  if (roll == 8) ray.tmin = bits(rng.range(0.0, 10.0));
  if (roll == 9) ray.tmax = bits(rng.range(0.5, 3.0));
}

std::vector<Ray> make_rays(const Scene &scene, const Image &image, Random &rng, unsigned count,
                           const char *style) {
  std::vector<Ray> rays;
  double radius = 1.5 * scene.extent() + 1;
  std::string kind = style;
  for (unsigned i = 0; i < count; i++) {
    Ray ray;
    if (kind == "random") {
      aim(ray, random_far(rng, radius), scene_point(scene, rng, 0));
      random_flags(ray, rng);
    } else if (kind == "edges") {
      // Through edges, edge midpoints and vertices from outside
      Point target = scene_point(scene, rng, 1 + int(rng.below(3)));
      Point from = random_far(rng, radius);
      if (scene.convex_closed) {
        // From outside, through the target toward the inside, so no ray grazes the mesh
        Point center = mesh_center(scene);
        double outward[3], length = 0;
        for (int a = 0; a < 3; a++) {
          outward[a] = target.x[a] - center.x[a];
          length += outward[a] * outward[a];
        }
        length = std::sqrt(length);
        for (int a = 0; a < 3; a++) {
          double jitter = rng.range(-0.05, 0.05) * length;
          from.x[a] = target.x[a] + (outward[a] + jitter) * (radius / length);
        }
        ray.watertight = true;
      }
      aim(ray, from, target);
    } else if (kind == "axis") {
      // Axis-parallel, with one or two zero direction components
      Point target = scene_point(scene, rng, int(rng.below(4)));
      int axis = int(rng.below(3));
      Point from = target;
      double step = rng.below(2) ? radius : -radius;
      from.x[axis] -= step;
      aim(ray, from, target);
      if (rng.below(3) == 0) {
        int other = (axis + 1 + int(rng.below(2))) % 3;
        ray.dir[other] = bits(rng.range(-0.5, 0.5));
      }
      random_flags(ray, rng);
    } else if (kind == "origin-edge") {
      // Origins on edges and vertices, tmin zero
      Point from = scene_point(scene, rng, 1 + int(rng.below(3)));
      aim(ray, from, random_far(rng, radius));
    } else if (kind == "origin-face") {
      // Origins on the quantized child box faces of nodes
      Record node;
      image.memory.read(image.node_addresses[rng.below(uint32_t(image.node_addresses.size()))], node);
      int child = int(rng.below(4));
      bool is_node = (node[40 + child] & 3) != 0;
      Point from = random_far(rng, radius);
      int face_axis = int(rng.below(3));
      if (is_node) {
        for (int a = 0; a < 3; a++) {
          uint32_t word = uint32_t(node[4 * a]) | (uint32_t(node[4 * a + 1]) << 8) |
                          (uint32_t(node[4 * a + 2]) << 16) | (uint32_t(node[4 * a + 3]) << 24);
          double origin = fp_value(word);
          double scale = std::ldexp(1.0, int(node[12 + a]) - 127);
          uint8_t lo = node[16 + 6 * child + a], hi = node[16 + 6 * child + 3 + a];
          from.x[a] = origin + scale * (rng.below(2) ? lo : hi);
          if (a != face_axis && rng.below(2)) from.x[a] = origin + scale * rng.range(lo, hi);
        }
      }
      Point target = scene_point(scene, rng, 0);
      int flat = int(rng.below(3));
      aim(ray, from, target);
      if (rng.below(2)) {
        ray.dir[flat] = 0;
        if (ray.dir[(flat + 1) % 3] == 0 && ray.dir[(flat + 2) % 3] == 0) ray.dir[(flat + 1) % 3] = kOne;
      }
    } else if (kind == "primary") {
      // Coherent pinhole camera over the scene
      unsigned width = unsigned(std::sqrt(double(count)));
      unsigned x = i % width, y = i / width;
      Point eye{{0.0, -22.0, 14.0}};
      Point look{{-16.0 + 32.0 * (x + 0.5) / width, 0.0 + 0.0 * y, 0.0}};
      look.x[1] = -8.0 + 16.0 * (y + 0.5) / width;
      aim(ray, eye, look);
    }
    rays.push_back(ray);
  }
  return rays;
}

void write_rays(FILE *out, const std::vector<Ray> &rays, const std::vector<Prediction> &results) {
  for (size_t i = 0; i < rays.size(); i++) {
    const Ray &r = rays[i];
    const ResultRecord &f = results[i].final;
    fprintf(out, "R %zu", i);
    for (uint32_t c : r.org) fprintf(out, " %08x", c);
    for (uint32_t c : r.dir) fprintf(out, " %08x", c);
    fprintf(out, " %08x %08x %u %u %d %u %08x %08x %08x %u %08x %d\n", r.tmin, r.tmax, r.flags,
            r.mask, r.closest && r.float64 ? 1 : 0, f.status, f.t, f.u, f.v, f.primitive, f.instance,
            f.front ? 1 : 0);
  }
}

std::string describe(const Ray &r) {
  char text[200];
  snprintf(text, sizeof text, "org %08x %08x %08x dir %08x %08x %08x tmin %08x tmax %08x flags %02x mask %02x",
           r.org[0], r.org[1], r.org[2], r.dir[0], r.dir[1], r.dir[2], r.tmin, r.tmax, r.flags,
           r.mask);
  return text;
}

struct Case {
  SceneOptions scene;
  BuildOptions build;
  const char *style;
  unsigned rays;
};

void run_case(const Case &c, unsigned index) {
  Scene scene = make_scene(c.scene);
  Image image;
  std::string error;
  uint64_t base = 0x100000000ull * (1 + index % 7) + 0x40000ull * index;
  bool built = build_image(scene, c.build, base, image, error);
  std::string name = scene.name + "/" + std::to_string(c.scene.seed) + "/" + c.style;
  report(built, name + " build", error);
  if (!built) return;

  Random rng(master_seed * 1000003 + index);
  std::vector<Ray> rays = make_rays(scene, image, rng, c.rays, c.style);
  Model model(image.memory);
  ContextConfig context;
  context.root = image.root;

  unsigned mismatches = 0, leaks = 0, holes = 0;
  std::vector<Prediction> results;
  for (size_t i = 0; i < rays.size(); i++) {
    const Ray &ray = rays[i];
    set_div_observer(log_divide, nullptr);
    Prediction p = model.predict(context, request(ray, uint32_t(i)), decide);
    set_div_observer(nullptr, nullptr);
    results.push_back(p);
    if (p.final.status == kInvalid) continue;

    // Reads stay inside the image
    for (uint64_t address : p.reads) {
      if (!image.memory.contains(address)) leaks++;
    }

    if (ray.closest) {
      Brute b = brute_force(scene, ray);
      ResultRecord want;
      want.tag = uint32_t(i);
      want.context = 3;
      want.status = b.valid ? kHit : kMiss;
      if (b.valid) {
        want.t = div_rne(b.t, b.det);
        want.u = div_rne(b.u, b.det);
        want.v = div_rne(b.v, b.det);
        want.primitive = b.primitive;
        want.instance = b.instance;
        want.front = b.front;
      }
      if (!(want == p.final)) {
        mismatches++;
        if (mismatches <= 5) {
          printf("  %s seed %" PRIu64 " ray %zu %s\n    brute force %s\n    model       %s\n",
                 name.c_str(), master_seed, i, describe(ray).c_str(), want.text().c_str(),
                 p.final.text().c_str());
        }
      }
    }
    if (ray.watertight) {
      unsigned count = crossings(scene, ray);
      if (count != 2) {
        holes++;
        if (holes <= 5) {
          printf("  %s seed %" PRIu64 " ray %zu %s: %u crossings of a closed mesh\n", name.c_str(),
                 master_seed, i, describe(ray).c_str(), count);
        }
      }
    }
  }
  report(mismatches == 0, name + " brute force", std::to_string(mismatches) + " rays differ");
  report(leaks == 0, name + " reads", std::to_string(leaks) + " reads outside the image");
  report(holes == 0, name + " watertight", std::to_string(holes) + " rays");

  unsigned hits = 0;
  for (const auto &p : results) hits += p.final.status == kHit;
  printf("  %-28s %5zu rays, %5u hits, %4u nodes, depth %u\n", name.c_str(), rays.size(), hits,
         image.nodes, image.max_node_depth);

  std::string stem = out_dir + "/case" + std::to_string(index);
  write_scene_text(scene, stem + ".scene");
  FILE *out = fopen((stem + ".rays").c_str(), "w");
  if (out) {
    write_rays(out, rays, results);
    fclose(out);
  }
  if (index == 0) {
    // The saved image must predict the same results once loaded again
    image.memory.save(stem + ".image");
    Memory loaded;
    bool same = loaded.load(stem + ".image") && loaded.records() == image.memory.records();
    Model reloaded(loaded);
    for (size_t i = 0; same && i < rays.size(); i += 7) {
      same = reloaded.predict(context, request(rays[i], uint32_t(i)), decide).final == results[i].final;
    }
    report(same, name + " image round trip");
    FILE *dump = fopen((stem + ".dump").c_str(), "w");
    if (dump) {
      fputs(dump_image(image).c_str(), dump);
      fclose(dump);
    }
  }
}

// Directed cases on small hand-made images
Record node_record(const float origin[3], int exponent) {
  Record r;
  r.fill(0);
  for (int a = 0; a < 3; a++) {
    store32(r.data() + 4 * a, fp_bits(origin[a]));
    r[12 + a] = uint8_t(exponent);
  }
  return r;
}

void set_child(Record &node, int c, const uint8_t lo[3], const uint8_t hi[3], uint8_t meta,
               uint32_t offset) {
  for (int a = 0; a < 3; a++) {
    node[16 + 6 * c + a] = lo[a];
    node[16 + 6 * c + 3 + a] = hi[a];
  }
  node[40 + c] = meta;
  store32(node.data() + 48 + 4 * c, offset);
}

Ray straight_ray() {
  Ray ray;
  ray.org[0] = bits(0.1);
  ray.org[1] = bits(0.2);
  ray.org[2] = bits(-50.0);
  ray.dir[0] = 0;
  ray.dir[1] = 0;
  ray.dir[2] = kOne;
  return ray;
}

void directed_deep() {
  // 265 triangles need 264 pushes, one more triangle overflows the stack
  for (unsigned count : {265u, 266u}) {
    SceneOptions so;
    so.kind = SceneKind::kDeep;
    so.depth = count;
    Scene scene = make_scene(so);
    BuildOptions bo;
    bo.chain = true;
    bo.max_leaf = 1;
    Image image;
    std::string error;
    bool built = build_image(scene, bo, 0x200000000ull, image, error);
    report(built, "deep build", error);
    if (!built) return;
    Model model(image.memory);
    ContextConfig context;
    context.root = image.root;
    Ray ray = straight_ray();
    Prediction p = model.predict(context, request(ray, 1));
    uint32_t want = count == 265 ? kHit : kStackOverflow;
    report(p.final.status == want && p.max_depth == std::min(count - 1, kStackCapacity),
           "stack depth " + std::to_string(count),
           std::string(status_name(p.final.status)) + " depth " + std::to_string(p.max_depth));
    if (want == kHit) {
      Brute b = brute_force(scene, ray);
      report(b.valid && b.primitive == p.final.primitive, "deep closest hit");
    }
  }
}

void directed_errors() {
  // Root with one leaf of one triangle and an internal child at offset 2
  const float origin[3] = {-1, -1, -1};
  const uint8_t lo[3] = {0, 0, 0}, hi[3] = {255, 255, 255};
  Triangle tri;
  const float v[9] = {-1, -1, 0, 1, -1, 0, 0, 1, 0};
  std::memcpy(tri.v, v, sizeof v);
  tri.primitive = 42;
  tri.opaque = true;
  uint64_t base = 0x300000000ull;
  ContextConfig context;
  context.root = base;
  Ray ray = straight_ray();

  auto image_with = [&](uint8_t second_meta, uint32_t second_offset) {
    Memory memory;
    Record root = node_record(origin, 127 - 7);
    set_child(root, 0, lo, hi, 2, 1);
    set_child(root, 1, lo, hi, second_meta, second_offset);
    memory.write(base, root);
    memory.write(base + 64, triangle_record(tri));
    return memory;
  };

  Memory good = image_with(0, 0);
  Prediction p = Model(good).predict(context, request(ray, 7));
  report(p.final.status == kHit && p.final.primitive == 42 && p.final.instance == 0xFFFFFFFFu &&
             p.final.tag == 7,
         "single triangle hit", p.final.text());

  Memory bad_meta = image_with(0x21, 0);
  p = Model(bad_meta).predict(context, request(ray, 7));
  report(p.final.status == kBvhError && p.final.t == 0, "meta bits 7:5", p.final.text());

  Memory missing = image_with(1, 9);
  p = Model(missing).predict(context, request(ray, 7));
  report(p.final.status == kMemError, "unmapped node", p.final.text());
  ModelOptions injected;
  injected.error_addresses.insert(base + 64);
  p = Model(good, injected).predict(context, request(ray, 7));
  report(p.final.status == kMemError && p.allowed_after_error().count(kAborted), "read error");

  // Instance child pointing at a BLAS that itself holds an instance
  Memory nested;
  Record root = node_record(origin, 127 - 7);
  set_child(root, 0, lo, hi, 3, 1);
  nested.write(base, root);
  Instance inst{};
  const float identity[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  std::memcpy(inst.matrix, identity, sizeof identity);
  inst.mask = 0x0F;
  inst.id = 5;
  Record inst_bytes = instance_record(inst);
  uint64_t blas = base + 0x10000;
  store32(inst_bytes.data() + 48, uint32_t(blas));
  store32(inst_bytes.data() + 52, uint32_t(blas >> 32));
  store32(inst_bytes.data() + 56, 5);
  nested.write(base + 64, inst_bytes);
  Record blas_root = node_record(origin, 127 - 7);
  set_child(blas_root, 0, lo, hi, 2, 1);
  nested.write(blas, blas_root);
  nested.write(blas + 64, triangle_record(tri));
  p = Model(nested).predict(context, request(ray, 8));
  report(p.final.status == kHit && p.final.instance == 5, "instance hit", p.final.text());
  Ray masked = ray;
  masked.mask = 0xF0;
  p = Model(nested).predict(context, request(masked, 8));
  report(p.final.status == kMiss && p.reads.size() == 2, "instance masked", p.final.text());

  set_child(blas_root, 1, lo, hi, 3, 1);
  nested.write(blas, blas_root);
  p = Model(nested).predict(context, request(ray, 8));
  report(p.final.status == kBvhError, "instance inside a BLAS", p.final.text());

  set_child(blas_root, 1, lo, hi, 0, 0);
  nested.write(blas, blas_root);
  store32(inst_bytes.data() + 48, uint32_t(blas) | 0x20);
  nested.write(base + 64, inst_bytes);
  p = Model(nested).predict(context, request(ray, 8));
  report(p.final.status == kBvhError, "misaligned BLAS base", p.final.text());

  // Validity and context checks
  Ray zero = ray;
  zero.dir[2] = bits(std::ldexp(1.0, -101));
  report(Model(good).predict(context, request(zero, 1)).final.status == kInvalid, "tiny direction");
  Ray negative = ray;
  negative.tmin = 0x80000000u;
  report(Model(good).predict(context, request(negative, 1)).final.status == kHit, "tmin -0 valid");
  negative.tmin = bits(-1e-30);
  report(Model(good).predict(context, request(negative, 1)).final.status == kInvalid, "tmin < 0");
  Ray both = ray;
  both.flags = 3;
  report(Model(good).predict(context, request(both, 1)).final.status == kInvalid, "both force flags");
  Ray nan = ray;
  nan.tmax = kQuietNan;
  report(Model(good).predict(context, request(nan, 1)).final.status == kInvalid, "NaN tmax");
  ContextConfig disabled = context;
  disabled.state = 0;
  report(Model(good).predict(disabled, request(ray, 1)).final.status == kRejected, "disabled context");
  report(Model(good).predict(disabled, request(nan, 1)).final.status == kInvalid, "invalid first");
}

void directed_anyhit() {
  // Four stacked non-opaque triangles in one leaf, nearest last
  uint64_t base = 0x400000000ull;
  Memory memory;
  const float origin[3] = {-2, -2, -2};
  const uint8_t lo[3] = {0, 0, 0}, hi[3] = {255, 255, 255};
  Record root = node_record(origin, 127 - 6);
  set_child(root, 0, lo, hi, 2 | (3 << 2), 1);
  memory.write(base, root);
  for (int k = 0; k < 4; k++) {
    Triangle tri;
    float z = 1.0f - 0.25f * float(k);
    const float v[9] = {-1, -1, z, 1, -1, z, 0, 1, z};
    std::memcpy(tri.v, v, sizeof v);
    tri.primitive = 10 + uint32_t(k);
    tri.opaque = k == 1;
    memory.write(base + 64 * (1 + k), triangle_record(tri));
  }
  ContextConfig context;
  context.root = base;
  Ray ray = straight_ray();
  Model model(memory);

  // Prim 10 parks, 11 is opaque, 12 and 13 park
  std::vector<uint32_t> decisions = {1, 0, 1};
  Prediction p = model.predict(context, request(ray, 9),
                               [&](const ResultRecord &, unsigned i) { return decisions[i]; });
  bool sequence = p.anyhits.size() == 3 && p.anyhits[0].primitive == 10 &&
                  p.anyhits[1].primitive == 12 && p.anyhits[2].primitive == 13;
  report(sequence && p.final.status == kHit && p.final.primitive == 13, "anyhit sequence",
         p.final.text());
  decisions = {0, 2, 1};
  p = model.predict(context, request(ray, 9),
                    [&](const ResultRecord &, unsigned i) { return decisions[i]; });
  report(p.anyhits.size() == 2 && p.final.primitive == 12, "accept and terminate", p.final.text());
  Ray first = ray;
  first.flags = 4;
  p = model.predict(context, request(first, 9), [](const ResultRecord &, unsigned) { return 1u; });
  report(p.anyhits.size() == 1 && p.final.primitive == 10, "terminate on first hit", p.final.text());
  first.flags = 4 | 1;
  p = model.predict(context, request(first, 9));
  report(p.anyhits.empty() && p.final.primitive == 10, "force opaque first hit", p.final.text());
  Ray culled = ray;
  culled.flags = 64;
  p = model.predict(context, request(culled, 9));
  report(p.anyhits.empty() && p.final.primitive == 11, "cull non-opaque", p.final.text());

  // Error statuses allowed for an in-flight ray of a context in error
  ResultRecord aborted;
  aborted.status = kAborted;
  aborted.tag = 9;
  aborted.context = 3;
  report(p.allows_after_error(aborted) && p.allows_after_error(p.final), "allowed after error");
  ResultRecord wrong = p.final;
  wrong.t ^= 1;
  report(!p.allows_after_error(wrong), "changed result not allowed");
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 3) {
    fprintf(stderr, "usage: %s seed out_dir [quick]\n", argv[0]);
    return 2;
  }
  master_seed = strtoull(argv[1], nullptr, 0);
  out_dir = argv[2];
  bool quick = argc > 3;
  unsigned scale = quick ? 1 : 4;

  directed_errors();
  directed_anyhit();
  directed_deep();

  std::vector<Case> cases;
  auto add = [&](SceneKind kind, uint64_t seed, unsigned leaf, const char *style, unsigned rays,
                 bool mixed = false, unsigned triangles = 512) {
    Case c;
    c.scene.kind = kind;
    c.scene.seed = master_seed * 100 + seed;
    c.scene.triangles = triangles;
    c.scene.mixed_opacity = mixed;
    c.scene.depth = 60;
    c.build.max_leaf = leaf;
    c.build.chain = kind == SceneKind::kDeep;
    c.style = style;
    c.rays = rays * scale;
    cases.push_back(c);
  };
  add(SceneKind::kGrid, 1, 4, "primary", 1024);
  add(SceneKind::kSoup, 1, 1, "random", 250, true);
  add(SceneKind::kSoup, 2, 8, "random", 250, false, 1000);
  add(SceneKind::kSoup, 3, 3, "origin-edge", 150);
  add(SceneKind::kSoup, 4, 5, "origin-face", 150, true);
  add(SceneKind::kClosed, 1, 2, "edges", 250);
  add(SceneKind::kClosed, 2, 4, "edges", 250);
  add(SceneKind::kClosed, 3, 6, "edges", 250);
  add(SceneKind::kClosed, 4, 1, "axis", 250);
  add(SceneKind::kAxisBoxes, 1, 2, "axis", 250);
  add(SceneKind::kAxisBoxes, 2, 4, "origin-face", 250);
  add(SceneKind::kAxisBoxes, 3, 8, "origin-edge", 150);
  add(SceneKind::kDeep, 1, 1, "random", 100);
  add(SceneKind::kInstanced, 1, 4, "random", 250, true);
  add(SceneKind::kInstanced, 2, 2, "axis", 150, true);
  add(SceneKind::kInstanced, 3, 6, "edges", 150);
  for (unsigned i = 0; i < cases.size(); i++) run_case(cases[i], i);

  // Divides for the softfloatpy check
  FILE *out = fopen((out_dir + "/divides.bin").c_str(), "wb");
  if (out) {
    for (const auto &d : divides) {
      uint32_t words[4] = {std::get<0>(d), std::get<1>(d), std::get<2>(d), uint32_t(std::get<3>(d))};
      fwrite(words, sizeof words, 1, out);
    }
    fclose(out);
  }
  printf("  %zu distinct divides logged, %zu cases written\n", divides.size(), cases.size());
  if (failed) printf("traversal: seed %" PRIu64 "\n", master_seed);
  printf("traversal: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
