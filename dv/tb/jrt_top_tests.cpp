// Top-level tests of jrt_top against the reference model
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <regex>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

int jrt_spill_test(const std::string &name, uint64_t seed, int argc, char **argv);
int jrt_deep_test(const char *which, uint64_t seed, int argc, char **argv);

namespace {

int g_argc = 0;
char **g_argv = nullptr;
bool g_short = false;
bool g_long = false;

// The CI form (+short), the full form and the sweep's long form (+long). Tests whose
// own CI target runs the full form take a longer size under +long.
unsigned scaled(unsigned full, unsigned brief) { return g_short ? brief : full; }
unsigned lengthened(unsigned full, unsigned sweep) { return g_long ? sweep : full; }

uint32_t bits(double value) { return fp_bits(float(value)); }

uint64_t scene_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

// A scene loaded for one or more contexts, with what the ray generators need
struct World {
  Scene scene;
  Image image;
  uint64_t root = 0;
};

struct Point {
  double x[3];
};

Point on_triangle(const Triangle &t, Random &rng, int where) {
  double a = rng.unit(), b = rng.unit();
  if (a + b > 1) {
    a = 1 - a;
    b = 1 - b;
  }
  if (where == 1) b = 0;
  if (where == 2) a = 1, b = 0;
  if (where == 3) a = 0.5, b = 0;
  Point p;
  for (int i = 0; i < 3; i++) p.x[i] = (1 - a - b) * t.v[0][i] + a * t.v[1][i] + b * t.v[2][i];
  return p;
}

Point far_point(Random &rng, double radius) {
  Point p;
  for (double &c : p.x) c = rng.range(-radius, radius);
  return p;
}

Point target_point(const World &w, Random &rng, int where) {
  if (!w.scene.world.empty() && (w.scene.instances.empty() || rng.below(2))) {
    return on_triangle(w.scene.world[rng.below(uint32_t(w.scene.world.size()))], rng, where);
  }
  return far_point(rng, 0.8 * w.scene.extent());
}

void aim(uint32_t org[3], uint32_t dir[3], const Point &from, const Point &to) {
  for (int i = 0; i < 3; i++) {
    org[i] = bits(from.x[i]);
    dir[i] = bits(to.x[i] - from.x[i]);
  }
}

enum class Style { kRandom, kEdges, kAxis, kOriginEdge, kOriginFace, kPrimary };

// One ray of the given style at a world; flags and ranges vary when mixed is set
RayRequest make_ray(const World &w, Random &rng, Style style, uint32_t ctx, bool mixed,
                    unsigned index = 0, unsigned count = 1) {
  uint32_t org[3], dir[3];
  uint32_t tmin = 0, tmax = kPosInf, flags = 0, mask = 0xFF;
  double radius = 1.5 * w.scene.extent() + 1;
  switch (style) {
    case Style::kRandom:
      aim(org, dir, far_point(rng, radius), target_point(w, rng, 0));
      break;
    case Style::kEdges:
      aim(org, dir, far_point(rng, radius), target_point(w, rng, 1 + int(rng.below(3))));
      break;
    case Style::kAxis: {
      Point to = target_point(w, rng, int(rng.below(4)));
      Point from = to;
      int axis = int(rng.below(3));
      from.x[axis] += rng.below(2) ? radius : -radius;
      aim(org, dir, from, to);
      for (int a = 0; a < 3; a++) {
        if (a == axis) continue;
        uint32_t roll = rng.below(6);
        if (roll == 0) dir[a] = 0x80000000u;                  // -0
        if (roll == 1) dir[a] = 1u + rng.below(0x7FFFFF);     // subnormal, flushed to zero
        if (roll == 2) dir[a] = bits(rng.range(-0.3, 0.3));  // one zero axis only
      }
      break;
    }
    case Style::kOriginEdge:
      aim(org, dir, target_point(w, rng, 1 + int(rng.below(3))), far_point(rng, radius));
      break;
    case Style::kOriginFace: {
      Point from = far_point(rng, radius);
      if (!w.image.node_addresses.empty()) {
        Record node;
        w.image.memory.read(w.image.node_addresses[rng.below(uint32_t(w.image.node_addresses.size()))], node);
        int child = int(rng.below(4));
        int face = int(rng.below(3));
        if ((node[40 + child] & 3) != 0) {
          for (int a = 0; a < 3; a++) {
            uint32_t word = uint32_t(node[4 * a]) | (uint32_t(node[4 * a + 1]) << 8) |
                            (uint32_t(node[4 * a + 2]) << 16) | (uint32_t(node[4 * a + 3]) << 24);
            double scale = std::ldexp(1.0, int(node[12 + a]) - 127);
            uint8_t lo = node[16 + 6 * child + a], hi = node[16 + 6 * child + 3 + a];
            from.x[a] = fp_value(word) + scale * (rng.below(2) ? lo : hi);
            if (a != face && rng.below(2)) from.x[a] = fp_value(word) + scale * rng.range(lo, hi);
          }
        }
      }
      aim(org, dir, from, target_point(w, rng, 0));
      if (rng.below(2)) {
        int flat = int(rng.below(3));
        dir[flat] = 0;
        if (dir[(flat + 1) % 3] == 0 && dir[(flat + 2) % 3] == 0) dir[(flat + 1) % 3] = kOne;
      }
      break;
    }
    case Style::kPrimary: {
      unsigned width = unsigned(std::sqrt(double(count)));
      if (width == 0) width = 1;
      unsigned x = index % width, y = (index / width) % width;
      Point eye{{0.0, -22.0, 14.0}};
      Point look{{-16.0 + 32.0 * (x + 0.5) / width, -8.0 + 16.0 * (y + 0.5) / width, 0.0}};
      aim(org, dir, eye, look);
      break;
    }
  }
  if (mixed) {
    uint32_t roll = rng.below(20);
    if (roll == 0) flags |= JRT_RAY_CULL_BACK;
    if (roll == 1) flags |= JRT_RAY_CULL_FRONT;
    if (roll == 2) flags |= JRT_RAY_FORCE_OPAQUE;
    if (roll == 3) flags |= JRT_RAY_FORCE_NON_OPAQUE;
    if (roll == 4) flags |= JRT_RAY_CULL_OPAQUE;
    if (roll == 5) flags |= JRT_RAY_CULL_NON_OPAQUE;
    if (roll == 6) mask = 1u << rng.below(8);
    if (roll == 7) flags |= JRT_RAY_TERMINATE;
    if (roll == 8) tmin = bits(rng.range(0.0, 10.0));
    if (roll == 9) tmax = bits(rng.range(0.5, 3.0));
  }
  return RayRequest::make(org, dir, tmin, tmax, 0, ctx, flags, mask);
}

// Scenes for up to seven contexts; context 6 shares context 0's image
struct SceneSpec {
  SceneKind kind;
  unsigned triangles;
  unsigned depth;
  bool chain;
  bool mixed;
  unsigned leaf;
};

std::vector<World> load_worlds(Bench &b, const std::vector<SceneSpec> &specs, uint64_t seed) {
  std::vector<World> worlds(specs.size());
  for (unsigned c = 0; c < specs.size(); c++) {
    SceneOptions so;
    so.kind = specs[c].kind;
    so.seed = seed + c;
    so.triangles = specs[c].triangles;
    so.depth = specs[c].depth;
    so.mixed_opacity = specs[c].mixed;
    BuildOptions bo;
    bo.chain = specs[c].chain;
    bo.max_leaf = specs[c].leaf;
    worlds[c].scene = make_scene(so);
    worlds[c].root = b.load_scene(worlds[c].scene, bo, scene_base(c), 1u << c, &worlds[c].image);
  }
  return worlds;
}

std::vector<ContextSetup> context_setups(Bench &b, const std::vector<World> &worlds, bool random_quotas) {
  std::vector<ContextSetup> setups(kContexts);
  unsigned active = unsigned(worlds.size());
  unsigned spare = 32 - (kContexts - active);
  for (unsigned c = 0; c < active; c++) {
    ContextSetup &s = setups[c];
    s.active = true;
    s.root = worlds[c].root;
    s.spill = spill_base(c);
    s.cap = spare / active + (c < spare % active ? 1 : 0);
    if (random_quotas) {
      s.weight = 1 + b.rng.below(15);
      s.min_slots = b.rng.below(24);
      s.max_slots = 32 + b.rng.below(225);
      s.waymask = (0x3u << (2 * (c % 4))) | (b.rng.below(2) ? 0xFFu : 0u);
    }
  }
  return setups;
}

const std::vector<SceneSpec> kStandard = {
    {SceneKind::kSoup, 384, 0, false, true, 4},      {SceneKind::kInstanced, 0, 0, false, true, 4},
    {SceneKind::kGrid, 0, 0, false, false, 8},       {SceneKind::kClosed, 0, 0, false, false, 2},
    {SceneKind::kDeep, 0, 60, true, false, 1},       {SceneKind::kAxisBoxes, 0, 0, false, false, 3},
};

// Every test starts from reset with its scenes loaded and contexts enabled
bool bring_up(Bench &b, std::vector<World> &worlds, const std::vector<SceneSpec> &specs,
              bool random_quotas = true) {
  worlds = load_worlds(b, specs, b.seed);
  b.global_reset(10);
  return b.configure(context_setups(b, worlds, random_quotas));
}

const Style kStyles[] = {Style::kRandom, Style::kEdges, Style::kAxis, Style::kOriginEdge, Style::kOriginFace};

void send_mix(Bench &b, const std::vector<World> &worlds, unsigned count, bool mixed_flags) {
  for (unsigned i = 0; i < count; i++) {
    uint32_t ctx = b.rng.below(uint32_t(worlds.size()));
    Style style = kStyles[b.rng.below(5)];
    RayRequest ray = make_ray(worlds[ctx], b.rng, style, ctx, mixed_flags);
    b.send(b.rng.below(kPorts), ray, b.rng.below(4), b.rng.below(4 * count));
  }
}

// Random rays on random scenes across contexts with different weights and quotas
int test_random(uint64_t seed) {
  Bench b("top-random", seed, g_argc, g_argv);
  std::vector<World> worlds = load_worlds(b, kStandard, seed);

  // Context 6 walks context 0's BVH at the same addresses, so nothing may be shared between them
  worlds.push_back(worlds[0]);
  b.axi.load(worlds[0].image.memory, 1u << 6);
  b.global_reset(10);
  if (b.configure(context_setups(b, worlds, true))) {
    b.axi.config.read_latency_max = 60;
    send_mix(b, worlds, scaled(4000, 250), true);
    b.wait_all_done();
    b.check_quiet(true);
    printf("  %u rays, %" PRIu64 " retries, %u ANYHIT, %" PRIu64 " reads, %" PRIu64 " writes\n",
           b.checked_rays, b.retries_total, b.anyhits_total, b.axi.stats.reads, b.axi.stats.writes);
  }
  return b.finish();
}

// An integer cube of 2n cells per edge, wound outward, with random diagonals
Scene integer_cube(int n, Random &rng) {
  Scene scene;
  scene.name = "cube";
  scene.convex_closed = true;
  uint32_t id = 0;
  for (int axis = 0; axis < 3; axis++) {
    int u = (axis + 1) % 3, w = (axis + 2) % 3;
    for (int side = -1; side <= 1; side += 2) {
      for (int i = -n; i < n; i++) {
        for (int j = -n; j < n; j++) {
          float corner[4][3];
          const int du[4] = {0, 1, 1, 0}, dw[4] = {0, 0, 1, 1};
          for (int k = 0; k < 4; k++) {
            corner[k][axis] = float(side * n);
            corner[k][u] = float(i + du[k]);
            corner[k][w] = float(j + dw[k]);
          }
          int split = int(rng.below(2));
          int tris[2][3] = {{0, 1, 2}, {0, 2, 3}};
          if (split) {
            int other[2][3] = {{0, 1, 3}, {1, 2, 3}};
            memcpy(tris, other, sizeof tris);
          }
          for (auto &t : tris) {
            Triangle tri;
            int order[3] = {t[0], t[1], t[2]};
            if (side < 0) std::swap(order[1], order[2]);
            for (int v = 0; v < 3; v++) {
              for (int a = 0; a < 3; a++) tri.v[v][a] = corner[order[v]][a];
            }
            tri.primitive = id++;
            tri.opaque = true;
            scene.world.push_back(tri);
          }
        }
      }
    }
  }
  return scene;
}

// Closed meshes: rays through shared edges and vertices hit exactly once going in
int test_watertight(uint64_t seed) {
  Bench b("top-watertight", seed, g_argc, g_argv);
  std::vector<World> worlds = load_worlds(
      b, {{SceneKind::kClosed, 0, 0, false, false, 2}, {SceneKind::kClosed, 0, 0, false, false, 3}}, seed * 2);
  World cube;
  cube.scene = integer_cube(2, b.rng);
  cube.root = b.load_scene(cube.scene, BuildOptions(), scene_base(2), 1u << 2, &cube.image);
  worlds.push_back(cube);
  b.global_reset(10);
  if (b.configure(context_setups(b, worlds, true))) {
    std::vector<uint32_t> ignore_tags, opaque_tags;
    unsigned count = scaled(1500, 200);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = b.rng.below(3);
      const World &w = worlds[ctx];
      uint32_t org[3], dir[3];
      if (ctx == 2) {
        // Exact: integer target on an edge or vertex, power-of-two dominant direction
        int target[3];
        for (int a = 0; a < 3; a++) target[a] = int(b.rng.below(5)) - 2;
        int face = int(b.rng.below(3));
        target[face] = b.rng.below(2) ? 2 : -2;
        int d[3];
        for (int a = 0; a < 3; a++) d[a] = int(b.rng.below(3)) - 1;
        d[face] = target[face] > 0 ? -4 : 4;
        for (int a = 0; a < 3; a++) {
          if (a != face && std::abs(target[a]) == 2 && d[a] * target[a] >= 0) d[a] = target[a] > 0 ? -1 : 1;
          org[a] = bits(double(target[a] - 3 * d[a]));
          dir[a] = bits(double(d[a]));
        }
      } else {
        // Through a vertex or an edge point from outside, toward the inside
        const Triangle &t = w.scene.world[b.rng.below(uint32_t(w.scene.world.size()))];
        Point target = on_triangle(t, b.rng, 1 + int(b.rng.below(3)));
        Point center{{0, 0, 0}};
        for (const auto &tri : w.scene.world) {
          for (const auto &v : tri.v) {
            for (int a = 0; a < 3; a++) center.x[a] += v[a] / (3.0 * double(w.scene.world.size()));
          }
        }
        Point from;
        double radius = 1.5 * w.scene.extent() + 1;
        for (int a = 0; a < 3; a++) {
          double out = target.x[a] - center.x[a];
          from.x[a] = target.x[a] + (out + b.rng.range(-0.05, 0.05)) * radius;
        }
        aim(org, dir, from, target);
      }
      bool non_opaque = b.rng.below(2);
      RayRequest ray = RayRequest::make(org, dir, 0, kPosInf, 0, ctx,
                                        non_opaque ? JRT_RAY_FORCE_NON_OPAQUE : 0, 0xFF);
      uint32_t tag = b.send(b.rng.below(kPorts), ray, non_opaque ? kIgnoreAll : kAcceptAll, b.rng.below(2 * count));
      (non_opaque ? ignore_tags : opaque_tags).push_back(tag);
    }
    b.wait_all_done();

    // Independent of the model: two crossings, one entering and one leaving
    unsigned twice = 0;
    for (uint32_t tag : ignore_tags) {
      const auto &records = b.anyhits_by_tag[tag];
      unsigned front = 0;
      for (const auto &r : records) front += r.front ? 1 : 0;
      bool ok = records.size() == 2 && front == 1 && records[0].primitive != records[1].primitive;
      if (!ok && !b.dead()) {
        b.fail("tag " + std::to_string(tag) + " crossed the closed mesh " + std::to_string(records.size()) +
               " times with " + std::to_string(front) + " front-facing, expected 2 and 1");
      }
      twice += ok;
    }
    b.expect(b.dead() || twice == ignore_tags.size(), "every non-opaque ray crosses the mesh twice");
    unsigned hits = 0;
    for (uint32_t tag : opaque_tags) hits += b.final_by_tag.count(tag) && b.final_by_tag[tag] == kHit;
    b.expect(b.dead() || hits == opaque_tags.size(),
             std::to_string(opaque_tags.size() - hits) + " opaque rays into the closed mesh missed it");
    b.check_quiet(true);
  }
  return b.finish();
}

// One ray style over a set of scenes
int test_styles(const char *name, uint64_t seed, const std::vector<SceneSpec> &specs,
                const std::vector<Style> &styles, unsigned full, unsigned brief) {
  Bench b(name, seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, specs)) {
    unsigned count = scaled(full, brief);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = b.rng.below(uint32_t(worlds.size()));
      Style style = styles[b.rng.below(uint32_t(styles.size()))];
      RayRequest ray = make_ray(worlds[ctx], b.rng, style, ctx, b.rng.below(3) == 0);
      b.send(b.rng.below(kPorts), ray, b.rng.below(4), b.rng.below(2 * count));
    }
    b.wait_all_done();
    b.check_quiet(true);
  }
  return b.finish();
}

int test_axis(uint64_t seed) {
  return test_styles("top-axis", seed,
                     {{SceneKind::kAxisBoxes, 0, 0, false, false, 2}, {SceneKind::kSoup, 256, 0, false, true, 4},
                      {SceneKind::kGrid, 0, 0, false, false, 4}, {SceneKind::kInstanced, 0, 0, false, true, 4}},
                     {Style::kAxis}, 2000, 250);
}

uint32_t node_word(const Record &node, int at) {
  return uint32_t(node[at]) | (uint32_t(node[at + 1]) << 8) | (uint32_t(node[at + 2]) << 16) |
         (uint32_t(node[at + 3]) << 24);
}

// The box test's widening delta for a node and a ray origin
uint32_t box_delta(const Record &node, const uint32_t org[3]) {
  int reach = 0;
  for (int a = 0; a < 3; a++) {
    int exponent = int((sub_ru(node_word(node, 4 * a), org[a]) >> 23) & 0xFF);
    reach = std::max({reach, std::max(exponent, 1) + 2, int(node[12 + a]) + 9});
  }
  return uint32_t(std::min(std::max(reach - 16, 1), 254)) << 23;
}

// A ray from a face of a child of the root node, heading into the child. An
// origin on the stored face leaves the child's entry distance below zero,
// because the box test widens every offset by delta before scaling it. Only
// an origin moved out by delta, with an exact reciprocal on the face axis,
// gives an entry of zero. False when the picked face has no exact origin.
bool face_ray(Bench &b, const World &w, uint32_t ctx, bool widened, RayRequest &ray) {
  Record node;
  if (!w.image.memory.read(w.root, node)) return false;
  int child = int(b.rng.below(4));
  int face = int(b.rng.below(3));
  bool high = b.rng.below(2);
  if ((node[40 + child] & 3) == 0) return false;

  uint32_t org[3], dir[3];
  double plane = 0;
  for (int a = 0; a < 3; a++) {
    double base = fp_value(node_word(node, 4 * a));
    double scale = std::ldexp(1.0, int(node[12 + a]) - 127);
    uint8_t lo = node[16 + 6 * child + a], hi = node[16 + 6 * child + 3 + a];
    double position = base + scale * (a == face ? (high ? hi : lo) : b.rng.range(lo, hi));
    if (a == face) plane = position;
    org[a] = bits(position);
    dir[a] = bits(b.rng.range(-0.5, 0.5));
  }
  if (double(fp_value(org[face])) != plane) return false;
  double speed = widened || b.rng.below(2) ? 1.0 : b.rng.range(0.25, 1.0);
  dir[face] = bits(high ? -speed : speed);

  // Out by delta, exactly, and with the same delta from there
  if (widened) {
    uint32_t delta = box_delta(node, org);
    double moved = high ? plane + fp_value(delta) : plane - fp_value(delta);
    org[face] = bits(moved);
    if (double(fp_value(org[face])) != moved || box_delta(node, org) != delta) return false;
  }

  SetupRecord record = setup(org, dir);
  BoxResult result = box_test(node.data(), record, 0, kPosInf);
  uint32_t entry = result.entry_rd19[child];
  if (widened) {
    b.expect(result.child[child].pass && (entry & 0x7FFFFFFFu) == 0,
             "origin delta outside a root child's face gives that child an entry of zero");
  } else {
    b.expect(result.child[child].pass && fp_sign(entry) && !fp_is_zero(entry),
             "origin on a root child's stored face gives that child a negative entry");
  }
  ray = RayRequest::make(org, dir, 0, kPosInf, 0, ctx, 0, 0xFF);
  return true;
}

int test_origins(uint64_t seed) {
  Bench b("top-origins", seed, g_argc, g_argv);
  std::vector<World> worlds;
  const std::vector<SceneSpec> specs = {{SceneKind::kAxisBoxes, 0, 0, false, false, 2},
                                        {SceneKind::kSoup, 256, 0, false, false, 4},
                                        {SceneKind::kClosed, 0, 0, false, false, 2},
                                        {SceneKind::kGrid, 0, 0, false, false, 4}};
  const Style styles[] = {Style::kOriginEdge, Style::kOriginFace};
  if (bring_up(b, worlds, specs)) {
    unsigned count = scaled(2000, 250);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = b.rng.below(uint32_t(worlds.size()));
      Style style = styles[b.rng.below(2)];
      RayRequest ray = make_ray(worlds[ctx], b.rng, style, ctx, b.rng.below(3) == 0);
      b.send(b.rng.below(kPorts), ray, b.rng.below(4), b.rng.below(2 * count));
    }

    // Root child faces, stored and widened by delta
    unsigned faces = scaled(200, 40);
    unsigned sent[2] = {0, 0};
    for (unsigned attempt = 0; attempt < 20 * faces && sent[0] + sent[1] < faces; attempt++) {
      uint32_t ctx = b.rng.below(uint32_t(worlds.size()));
      bool widened = sent[1] < sent[0];
      RayRequest ray;
      if (!face_ray(b, worlds[ctx], ctx, widened, ray)) continue;
      b.send(b.rng.below(kPorts), ray, kAcceptAll, b.rng.below(2 * count));
      sent[widened]++;
    }
    printf("  %u rays from stored faces of root children, %u from faces widened by delta\n", sent[0], sent[1]);
    b.expect(sent[0] + sent[1] == faces, "every face ray found an exact origin");
    b.wait_all_done();
    b.check_quiet(true);
  }
  return b.finish();
}

// Rays whose tags are checked for one exact final status after the run
struct Expectation {
  uint32_t tag;
  uint32_t status;
  std::string what;
};

void check_statuses(Bench &b, const std::vector<Expectation> &list) {
  for (const auto &e : list) {
    auto found = b.final_by_tag.find(e.tag);
    uint32_t got = found == b.final_by_tag.end() ? 0xFF : found->second;
    b.expect(got == e.status, e.what + ": expected " + status_name(e.status) + ", got " +
                                  (got == 0xFF ? std::string("no result") : status_name(got)));
  }
}

// RETRY at quotas and weighted slot shares, REJECTED in every other state, INVALID for every rule
int test_admission(uint64_t seed) {
  Bench b("top-admission", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<Expectation> expect;
  bool ok = bring_up(b, worlds,
                     {{SceneKind::kSoup, 256, 0, false, false, 4}, {SceneKind::kGrid, 0, 0, false, false, 4},
                      {SceneKind::kSoup, 128, 0, false, false, 2}, {SceneKind::kClosed, 0, 0, false, false, 2}},
                     false);
  auto valid_ray = [&](uint32_t ctx) { return make_ray(worlds[ctx % 4], b.rng, Style::kRandom, ctx, false); };
  if (ok) {
    // INVALID, one ray per rule and round, on a running and on a disabled context
    const uint32_t nan = kQuietNan, inf = kPosInf;
    struct Rule {
      const char *what;
      std::function<void(RayRequest &)> edit;
      bool invalid;
    };
    std::vector<Rule> rules = {
        {"origin +inf", [&](RayRequest &r) { r.beat0[0] = inf; }, true},
        {"origin NaN", [&](RayRequest &r) { r.beat0[1] = 0x7FA00001u; }, true},
        {"direction -inf", [&](RayRequest &r) { r.beat0[5] = kNegInf; }, true},
        {"direction NaN", [&](RayRequest &r) { r.beat0[3] = nan; }, true},
        {"tmin NaN", [&](RayRequest &r) { r.beat0[6] = nan; }, true},
        {"tmax NaN", [&](RayRequest &r) { r.beat0[7] = 0xFFC00000u; }, true},
        {"tmin negative", [&](RayRequest &r) { r.beat0[6] = 0x80000001u; }, true},
        {"tmin -inf", [&](RayRequest &r) { r.beat0[6] = kNegInf; }, true},
        {"tmin above tmax", [&](RayRequest &r) { r.beat0[6] = bits(2.0); r.beat0[7] = bits(1.0); }, true},
        {"zero direction", [&](RayRequest &r) { r.beat0[3] = 0; r.beat0[4] = 0x80000000u; r.beat0[5] = 0; }, true},
        {"direction below 2^-100", [&](RayRequest &r) { r.beat0[3] = (27u << 23) - 1; r.beat0[4] = 0; r.beat0[5] = 5; }, true},
        {"both force flags", [&](RayRequest &r) { r.beat1[1] |= (JRT_RAY_FORCE_OPAQUE | JRT_RAY_FORCE_NON_OPAQUE) << 8; }, true},
        {"flag bit 7", [&](RayRequest &r) { r.beat1[1] |= 0x80u << 8; }, true},
        {"tmin -0 is valid", [&](RayRequest &r) { r.beat0[6] = 0x80000000u; }, false},
        {"tmin equal tmax is valid", [&](RayRequest &r) { r.beat0[6] = r.beat0[7] = bits(3.0); }, false},
        {"direction 2^-100 is valid", [&](RayRequest &r) { r.beat0[3] = 27u << 23; r.beat0[4] = 0; r.beat0[5] = 0; }, false},
    };
    for (unsigned round = 0; round < scaled(8, 1); round++) {
      for (uint32_t ctx : {0u, 7u}) {
        for (const auto &rule : rules) {
          RayRequest r = valid_ray(ctx);
          rule.edit(r);
          uint32_t tag = b.send(b.rng.below(kPorts), r);
          uint32_t want = rule.invalid ? kInvalid : (ctx == 7 ? kRejected : 0xFE);
          if (want != 0xFE) {
            expect.push_back({tag, want, std::string(rule.what) + " on context " + std::to_string(ctx)});
          }
        }
      }
    }
    b.wait_all_done();

    // RETRY at the maximum: context 0 may hold four slots while memory is slow
    bool slverr = false;
    b.max_retries = 20000;
    b.apb_write(JRT_CTX_REG(0, JRT_CREG_SLOTS), JRT_SLOTS(0, 4), slverr);
    b.axi.config.read_latency_min = 300;
    b.axi.config.read_latency_max = 400;
    uint64_t before = b.retries_total;
    uint32_t most = 0;
    for (unsigned i = 0; i < 24; i++) b.send(i % kPorts, valid_ray(0));
    for (unsigned i = 0; i < 20 && !b.dead(); i++) {
      uint32_t held = 0;
      if (b.apb_read(JRT_CTX_REG(0, JRT_CREG_IN_FLIGHT), held)) most = std::max(most, held);
      b.run(100);
    }
    b.wait_all_done();
    b.expect(b.dead() || b.retries_total > before, "no RETRY with the context at its maximum slots");
    b.expect(most <= 4, "IN_FLIGHT " + std::to_string(most) + " above the maximum of 4");

    // Memory goes back to its usual latency before the floods below. At 300 to 400
    // cycles a flood of 224 rays shares a handful of reads, and its first ray takes
    // over 26,000 cycles to finish, which the watchdog takes for a hang.
    b.axi.config.read_latency_min = 2;
    b.axi.config.read_latency_max = 40;

    // Highest IN_FLIGHT of each context over a flood of rays, sampled every 50 cycles
    auto flood = [&](const std::vector<std::pair<uint32_t, unsigned>> &load, std::vector<uint32_t> &peaks) {
      peaks.assign(load.size(), 0);
      unsigned total = 0;
      for (const auto &entry : load) total += entry.second;
      unsigned sent = 0;
      for (unsigned i = 0; sent < total; i++) {
        for (const auto &entry : load) {
          if (i >= entry.second) continue;
          b.send(sent % kPorts, valid_ray(entry.first), kAcceptAll, sent / 8);
          sent++;
        }
      }
      for (unsigned round = 0; round < 40 && !b.dead(); round++) {
        for (size_t k = 0; k < load.size(); k++) {
          uint32_t held = 0;
          if (b.apb_read(JRT_CTX_REG(load[k].first, JRT_CREG_IN_FLIGHT), held)) peaks[k] = std::max(peaks[k], held);
        }
        b.run(50);
      }
      b.wait_all_done();
    };
    auto set_weight = [&](uint32_t ctx, uint32_t weight) {
      b.apb_write(JRT_CTX_REG(ctx, JRT_CREG_WEIGHT), weight, slverr);
      b.expect(!slverr, "WEIGHT write of " + std::to_string(weight) + " to context " + std::to_string(ctx));
    };
    auto set_slots = [&](uint32_t ctx, uint32_t min_slots, uint32_t max_slots) {
      b.apb_write(JRT_CTX_REG(ctx, JRT_CREG_SLOTS), JRT_SLOTS(min_slots, max_slots), slverr);
      b.expect(!slverr, "SLOTS write of minimum " + std::to_string(min_slots) + " to context " + std::to_string(ctx));
    };
    auto expect_peak = [&](uint32_t ctx, uint32_t peak, uint32_t limit, const std::string &when) {
      b.expect(b.dead() || peak == limit, "context " + std::to_string(ctx) + " held at most " + std::to_string(peak) +
                                              " slots " + when + ", its limit is " + std::to_string(limit));
    };

    // Context 1 alone: its share is 224 of the 256 slots
    for (uint32_t c : {0u, 2u, 3u}) b.command(c, JRT_CMD_DRAIN);
    for (uint32_t c : {0u, 2u, 3u}) b.wait_state(c, JRT_STATE_DISABLED, 20000);
    b.run(200);
    before = b.retries_total;
    std::vector<uint32_t> peaks;
    uint32_t alone = 0, fewest = 256;
    for (unsigned i = 0; i < 400; i++) b.send(i % kPorts, valid_ray(1), kAcceptAll, i / 8);
    for (unsigned i = 0; i < 40 && !b.dead(); i++) {
      uint32_t held = 0, free_slots = 256;
      if (b.apb_read(JRT_CTX_REG(1, JRT_CREG_IN_FLIGHT), held)) alone = std::max(alone, held);
      if (b.apb_read(JRT_REG_FREE_SLOTS, free_slots)) fewest = std::min(fewest, free_slots);
      b.run(50);
    }
    b.wait_all_done();
    expect_peak(1, alone, 224, "running alone");
    b.expect(b.dead() || (fewest == 32 && b.retries_total > before),
             "alone, context 1 left " + std::to_string(fewest) + " slots free at least, expected 32 and RETRY");

    // Weights 1 and 3: shares of 56 and 168 slots
    b.command(2, JRT_CMD_ENABLE);
    set_weight(2, 3);
    b.run(200);
    flood({{1, 150}, {2, 350}}, peaks);
    expect_peak(1, peaks[0], 56, "beside context 2 at weight 3");
    expect_peak(2, peaks[1], 168, "at weight 3 beside context 1");

    // A minimum of 80 above the weighted limit of 56 gives no more than the share
    set_slots(1, 80, 256);
    b.run(200);
    flood({{1, 150}}, peaks);
    expect_peak(1, peaks[0], 56, "with a minimum of 80 clamped to its share");

    // A minimum of 200 on idle context 1 reserves only 56, so context 2 reaches its 168.
    // Without the clamp the reservation would stop context 2 at 55.
    set_slots(1, 200, 256);
    b.run(200);
    flood({{2, 350}}, peaks);
    expect_peak(2, peaks[0], 168, "beside a minimum of 200 clamped to 56");
    set_slots(1, 0, 256);
    set_weight(2, 1);

    // Context 2's lines are invalidated by a reset, so its next ray reads memory for the error case below
    b.command(2, JRT_CMD_RESET);
    b.wait_state(2, JRT_STATE_DISABLED, 20000);
    b.command(2, JRT_CMD_ENABLE);

    // REJECTED in DISABLED (context 0 after its drain), DRAINING, RESETTING and ERROR
    for (unsigned i = 0; i < 8; i++) {
      expect.push_back({b.send(i % kPorts, valid_ray(0)), kRejected, "ray of a disabled context"});
    }
    b.wait_all_done();
    b.command(0, JRT_CMD_ENABLE);
    b.command(3, JRT_CMD_ENABLE);
    b.axi.config.read_latency_min = 3000;
    b.axi.config.read_latency_max = 3000;
    for (unsigned i = 0; i < 8; i++) b.send(i % kPorts, valid_ray(0));
    for (unsigned i = 0; i < 8; i++) b.send(i % kPorts, valid_ray(3));
    b.run(300);
    b.command(0, JRT_CMD_DRAIN);
    b.command(3, JRT_CMD_RESET);
    uint32_t s0 = 0, s3 = 0;
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_STATE), s0);
    b.apb_read(JRT_CTX_REG(3, JRT_CREG_STATE), s3);
    b.expect(s0 == JRT_STATE_DRAINING, "context 0 not DRAINING with rays in flight");
    b.expect(s3 == JRT_STATE_RESETTING, "context 3 not RESETTING with reads outstanding");
    for (unsigned i = 0; i < 8; i++) {
      expect.push_back({b.send(i % kPorts, valid_ray(0)), kRejected, "ray of a draining context"});
      expect.push_back({b.send(i % kPorts, valid_ray(3)), kRejected, "ray of a resetting context"});
    }
    b.axi.error_on_read(2, 1, kRespSlvErr);
    b.axi.config.read_latency_min = 2;
    b.axi.config.read_latency_max = 40;
    b.send(0, valid_ray(2));
    b.wait_state(2, JRT_STATE_ERROR, 20000);
    for (unsigned i = 0; i < 8; i++) {
      expect.push_back({b.send(i % kPorts, valid_ray(2)), kRejected, "ray of a context in ERROR"});
    }
    b.wait_all_done();
    b.wait_state(0, JRT_STATE_DISABLED, 20000);
    b.wait_state(3, JRT_STATE_DISABLED, 20000);
    check_statuses(b, expect);
  }
  return b.finish();
}

// One result port stalls while the other three keep completing. A result held for the
// stalled port keeps its slot and can keep a commit entry, so the stalled port gets
// only rays of context 2 and fewer of them than commit has entries. Rays of context 2 on the other ports may wait for the release, and the
// rays of contexts 0, 1 and 3 must all finish before it. The port is released as soon
// as they have, so the stall limit can be generous: the full run takes about 60,000
// cycles on seed 101 with no stall at all.
int test_backpressure(uint64_t seed) {
  Bench b("top-backpressure", seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, {kStandard[0], kStandard[1], kStandard[2], kStandard[3]})) {
    const uint32_t stalled = 2, held_ctx = 2, held_most = 24;
    const uint32_t others[3] = {0, 1, 3};
    for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 40 + 20 * p;
    uint64_t stall = scaled(400000, 30000);
    b.sink_stall_until[stalled] = b.cycle + stall;
    unsigned count = scaled(1600, 300), held_sent = 0;
    std::vector<uint32_t> free_tags;
    for (unsigned i = 0; i < count; i++) {
      uint32_t port = i % kPorts;
      if (port == stalled && held_sent == held_most) port = others[(i / kPorts) % 3];
      uint32_t ctx = port == stalled ? held_ctx : b.rng.below(4);
      if (port == stalled) held_sent++;
      uint32_t tag = b.send(port, make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kAcceptAll, i / 4);
      if (ctx != held_ctx) free_tags.push_back(tag);
    }
    size_t free_next = 0;
    auto free_done = [&]() {
      while (free_next < free_tags.size() && b.final_by_tag.count(free_tags[free_next])) free_next++;
      return free_next == free_tags.size();
    };
    b.run_until(free_done, stall, "the rays of contexts 0, 1 and 3");
    uint64_t free_end = b.cycle;
    b.expect(b.dead() || free_end < b.sink_stall_until[stalled],
             "seed " + std::to_string(seed) + ": the rays of contexts 0, 1 and 3 finished only after the stall");
    b.expect(b.dead() || b.open_on_port(stalled) > 0, "the stalled port had nothing pending");
    b.sink_stall_until[stalled] = b.cycle;
    b.wait_all_done();
    printf("  %zu rays of contexts 0, 1 and 3 done at cycle %" PRIu64 ", %u rays of context 2 on the stalled port\n",
           free_tags.size(), free_end, held_sent);
    b.check_quiet(true);
  }
  return b.finish();
}

// Deep chains whose rays push several leaves per node, picked by the model's stack depth
struct DeepRay {
  RayRequest request;
  uint32_t policy;
  unsigned depth;
};

DeepRay deep_ray(Bench &b, const World &w, uint32_t ctx, uint32_t flags, uint32_t policy) {
  double top = 0.25 * double(w.scene.world.size()) + 10;
  bool up = b.rng.below(2);
  uint32_t org[3] = {bits(b.rng.range(-20, 20)), bits(b.rng.range(-20, 20)), bits(up ? -10.0 : top)};
  uint32_t dir[3] = {bits(b.rng.range(-0.1, 0.1)), bits(b.rng.range(-0.1, 0.1)), bits(up ? 1.0 : -1.0)};
  // A range that ends just past the 9th, 10th, 17th or 18th triangle stops the stack at 8, 9, 16 or 17
  const unsigned stops[4] = {9, 10, 17, 18};
  uint32_t tmax = b.rng.below(2) ? kPosInf : bits(10.0 + 0.25 * stops[b.rng.below(4)] + b.rng.range(-0.1, 0.1));
  DeepRay ray;
  ray.request = RayRequest::make(org, dir, 0, tmax, 0, ctx, flags, 0xFF);
  ray.policy = policy;
  ContextConfig config;
  config.root = w.root;
  config.spill_base = spill_base(ctx);
  Model model(b.memory);
  Prediction p = model.predict(config, ray.request, [policy](const ResultRecord &, unsigned index) {
    return policy_decision(policy, 0, index);
  });
  ray.depth = p.max_depth;
  return ray;
}

// AXI errors in some contexts while the others run unaffected
int test_errors(uint64_t seed) {
  Bench b("top-errors", seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, {kStandard[0], kStandard[1], kStandard[2], kStandard[4]})) {
    bool written = false;
    b.apb_write(JRT_REG_IRQ_ENABLE, 0x2u, written);
    b.axi.error_on_read(1, 30, kRespSlvErr);
    AxiErrorRule decerr;
    // The root is read by every ray of a cold context, so the error is sent in the short run too
    decerr.low = worlds[2].root;
    decerr.high = decerr.low + 64;
    decerr.resp = kRespDecErr;
    decerr.ctx_mask = 1u << 2;
    decerr.remaining = 1;
    b.axi.add_error_rule(decerr);
    AxiErrorRule spill;
    spill.low = spill_base(3);
    spill.high = spill_base(3) + 256 * 2048;
    spill.reads = false;
    spill.writes = true;
    spill.ctx_mask = 1u << 3;
    spill.remaining = 1;
    b.axi.add_error_rule(spill);

    unsigned count = scaled(2400, 400);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = b.rng.below(4);
      RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
      if (ctx == 3) {
        // Only rays that spill, so the write error is sent in the short run too
        DeepRay deep;
        do {
          deep = deep_ray(b, worlds[3], 3, JRT_RAY_FORCE_NON_OPAQUE, kIgnoreAll);
        } while (deep.depth <= 8);
        ray = deep.request;
      }
      b.send(b.rng.below(kPorts), ray, ctx == 3 ? kIgnoreAll : kMixed, b.rng.below(3 * count));
    }
    b.wait_all_done();

    // Error registers of each context against the first error it was sent
    const uint32_t kinds[4] = {JRT_ERR_NONE, JRT_ERR_SLVERR, JRT_ERR_DECERR, JRT_ERR_SLVERR};
    for (uint32_t c = 0; c < 4 && !b.dead(); c++) {
      const AxiErrorEvent *first = nullptr;
      for (const auto &e : b.axi.error_log) {
        if (e.ctx == c && !first) first = &e;
      }
      uint32_t state = 0, event = 0, info = 0, lo = 0, hi = 0;
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_STATE), state);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_EVENT), event);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_ERR_INFO), info);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_ERR_ADDR_LO), lo);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_ERR_ADDR_HI), hi);
      std::string who = "context " + std::to_string(c);
      if (c == 0 || !first) {
        b.expect(c == 0, who + " was never sent its error");
        b.expect(state == JRT_STATE_RUNNING && event == 0 && info == 0, who + " changed without an error");
        continue;
      }
      uint32_t want_info = kinds[c] | (first->write ? 4u : 0u);
      b.expect(state == JRT_STATE_ERROR, who + " not in ERROR");
      b.expect((event & JRT_EVENT_ERROR) != 0, who + " ERROR event not set");
      b.expect(info == want_info, who + " ERR_INFO " + std::to_string(info) + ", expected " + std::to_string(want_info));
      b.expect(lo == uint32_t(first->address) && hi == uint32_t(first->address >> 32),
               who + " ERR_ADDR differs from the first error's address");
    }
    uint32_t irq_status = 0;
    b.apb_read(JRT_REG_IRQ_STATUS, irq_status);
    b.expect((irq_status & 0x1u) == 0 && (irq_status & 0x2u) != 0, "IRQ_STATUS " + std::to_string(irq_status));

    // Context 1 recovers through RESET and runs again
    b.command(1, JRT_CMD_RESET);
    b.wait_state(1, JRT_STATE_DISABLED, 50000);
    uint32_t event = 0;
    b.apb_read(JRT_CTX_REG(1, JRT_CREG_EVENT), event);
    b.expect((event & JRT_EVENT_RESET_DONE) != 0, "RESET_DONE not set after the reset of context 1");
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), event, slverr);
    b.command(1, JRT_CMD_ENABLE);
    for (unsigned i = 0; i < scaled(300, 50); i++) {
      uint32_t ctx = i % 2 ? 0 : 1;
      b.send(b.rng.below(kPorts), make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kMixed, i);
    }
    b.wait_all_done();
    b.check_quiet(false);
  }
  return b.finish();
}

// A global reset in mid-traffic, then requests, a resume and APB in the first cycle after it
int test_reset(uint64_t seed) {
  Bench b("top-reset", seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, {kStandard[0], kStandard[1], kStandard[4]})) {
    for (unsigned round = 0; round < 2 && !b.dead(); round++) {
      for (unsigned i = 0; i < scaled(800, 150); i++) {
        uint32_t ctx = b.rng.below(3);
        b.send(b.rng.below(kPorts), make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, true), kMixed, i / 2);
      }
      b.run(300 + b.rng.below(400));
      b.expect(b.open_rays() > 0, "rays in flight before the global reset");

      // The second reset meets a raised interrupt from an idle context's drain
      if (round == 1) {
        bool slverr = false;
        b.apb_write(JRT_REG_IRQ_ENABLE, 1u << 9, slverr);
        b.command(9, JRT_CMD_ENABLE);
        b.command(9, JRT_CMD_DRAIN);
        b.wait_state(9, JRT_STATE_DISABLED, 5000);
        b.run(4);
        b.expect(b.irq_pin(), "irq low after an enabled drain event");
      }

      b.global_reset(5 + b.rng.below(5), true, [&]() { b.apb_prime(JRT_REG_ID, false, 0); });
      std::vector<Expectation> expect;
      for (uint32_t p = 0; p < kPorts; p++) {
        expect.push_back({b.send(p, make_ray(worlds[0], b.rng, Style::kRandom, p % 3, false)), kRejected,
                          "ray in the first cycle after reset"});
      }
      RayRequest bad = make_ray(worlds[0], b.rng, Style::kRandom, 1, false);
      bad.beat0[6] = kQuietNan;
      b.queue_bad_resume(uint64_t(0x2A) | (uint64_t(0x55) << 8) | (uint64_t(0) << 16) |
                         (uint64_t(JRT_DECISION_ACCEPT) << 20) | (uint64_t(0xDEAD) << 32));
      uint32_t id = 0;
      bool slverr = false;
      b.apb_finish(id, slverr);
      b.expect(id == JRT_ID_VALUE && !slverr, "ID read in the first cycle after reset");
      expect.push_back({b.send(0, bad), kInvalid, "invalid ray right after reset"});
      b.wait_all_done();
      check_statuses(b, expect);

      // Registers are back at their reset values
      uint32_t value = 0;
      b.apb_read(JRT_REG_FREE_SLOTS, value);
      b.expect(value == 256, "FREE_SLOTS after reset");
      for (uint32_t c = 0; c < 3; c++) {
        b.apb_read(JRT_CTX_REG(c, JRT_CREG_STATE), value);
        b.expect(value == JRT_STATE_DISABLED, "context state after reset");
        b.apb_read(JRT_CNT_REG(c, JRT_CNT_RAYS_DONE), value);
        b.expect(value == 0, "RAYS_DONE after reset");
        b.apb_read(JRT_CTX_REG(c, JRT_CREG_ROOT_LO), value);
        b.expect(value == 0, "ROOT_LO after reset");
      }
      if (!b.configure(context_setups(b, worlds, true))) break;
    }
    for (unsigned i = 0; i < scaled(600, 100); i++) {
      uint32_t ctx = b.rng.below(3);
      b.send(b.rng.below(kPorts), make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, true), kMixed, i);
    }
    b.wait_all_done();
    b.check_quiet(true);
  }
  return b.finish();
}

// Register reset values and refused writes, through the header's addresses
int test_registers(uint64_t seed) {
  Bench b("top-registers", seed, g_argc, g_argv);
  b.global_reset(10);
  auto read_is = [&](uint32_t address, uint32_t want, const std::string &what) {
    uint32_t value = 0;
    if (!b.apb_read(address, value)) return;
    char text[160];
    snprintf(text, sizeof text, "%s at 0x%03x reads 0x%08x, expected 0x%08x", what.c_str(), address, value, want);
    b.expect(value == want, text);
  };
  auto write = [&](uint32_t address, uint32_t data, bool refused, const std::string &what) {
    bool slverr = false;
    if (!b.apb_write(address, data, slverr)) return;
    char text[160];
    snprintf(text, sizeof text, "%s: write 0x%08x to 0x%03x %s", what.c_str(), data, address,
             refused ? "accepted, expected PSLVERR" : "refused");
    b.expect(slverr == refused, text);
  };

  // Reset values
  read_is(JRT_REG_ID, JRT_ID_VALUE, "ID");
  read_is(JRT_REG_ESC_AGE_SETUP, 256, "ESC_AGE_SETUP");
  read_is(JRT_REG_ESC_AGE_BOX, 271, "ESC_AGE_BOX");
  read_is(JRT_REG_ESC_AGE_LEAF, 280, "ESC_AGE_LEAF");
  read_is(JRT_REG_IRQ_STATUS, 0, "IRQ_STATUS");
  read_is(JRT_REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  read_is(JRT_REG_MIN_SUM, 0, "MIN_SUM");
  read_is(JRT_REG_CAP_SUM, 32, "CAP_SUM");
  read_is(JRT_REG_FREE_SLOTS, 256, "FREE_SLOTS");
  read_is(JRT_REG_FREE_MSHRS, 32, "FREE_MSHRS");
  for (uint32_t c = 0; c < kContexts && !b.dead(); c++) {
    std::string who = "context " + std::to_string(c) + " ";
    read_is(JRT_CTX_REG(c, JRT_CREG_CMD), 0, who + "CMD");
    read_is(JRT_CTX_REG(c, JRT_CREG_STATE), JRT_STATE_DISABLED, who + "STATE");
    read_is(JRT_CTX_REG(c, JRT_CREG_EVENT), 0, who + "EVENT");
    read_is(JRT_CTX_REG(c, JRT_CREG_ROOT_LO), 0, who + "ROOT_LO");
    read_is(JRT_CTX_REG(c, JRT_CREG_ROOT_HI), 0, who + "ROOT_HI");
    read_is(JRT_CTX_REG(c, JRT_CREG_SPILL_LO), 0, who + "SPILL_LO");
    read_is(JRT_CTX_REG(c, JRT_CREG_SPILL_HI), 0, who + "SPILL_HI");
    read_is(JRT_CTX_REG(c, JRT_CREG_WEIGHT), 1, who + "WEIGHT");
    read_is(JRT_CTX_REG(c, JRT_CREG_SLOTS), JRT_SLOTS(0, 256), who + "SLOTS");
    read_is(JRT_CTX_REG(c, JRT_CREG_WAYMASK), 0xFF, who + "WAYMASK");
    read_is(JRT_CTX_REG(c, JRT_CREG_AXICAP), 2, who + "AXICAP");
    read_is(JRT_CTX_REG(c, JRT_CREG_ERR_INFO), 0, who + "ERR_INFO");
    read_is(JRT_CTX_REG(c, JRT_CREG_ERR_ADDR_LO), 0, who + "ERR_ADDR_LO");
    read_is(JRT_CTX_REG(c, JRT_CREG_ERR_ADDR_HI), 0, who + "ERR_ADDR_HI");
    read_is(JRT_CTX_REG(c, JRT_CREG_IN_FLIGHT), 0, who + "IN_FLIGHT");
    read_is(JRT_CTX_REG(c, JRT_CREG_RESUME_DROPS), 0, who + "RESUME_DROPS");
    read_is(JRT_CNT_REG(c, JRT_CNT_RAYS_DONE), 0, who + "RAYS_DONE");
    read_is(JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES), 0, who + "BOX_ISSUES");
    read_is(JRT_CNT_REG(c, JRT_CNT_LEAF_ISSUES), 0, who + "LEAF_ISSUES");
    read_is(JRT_CNT_REG(c, JRT_CNT_ESCALATIONS), 0, who + "ESCALATIONS");
  }

  // Read-only and unmapped addresses refuse writes and change nothing
  const uint32_t read_only[] = {JRT_REG_ID, JRT_REG_IRQ_STATUS, JRT_REG_MIN_SUM, JRT_REG_CAP_SUM,
                                JRT_REG_FREE_SLOTS, JRT_REG_FREE_MSHRS,
                                JRT_CTX_REG(4, JRT_CREG_STATE), JRT_CTX_REG(4, JRT_CREG_ERR_INFO),
                                JRT_CTX_REG(4, JRT_CREG_ERR_ADDR_LO), JRT_CTX_REG(4, JRT_CREG_ERR_ADDR_HI),
                                JRT_CTX_REG(4, JRT_CREG_IN_FLIGHT), JRT_CTX_REG(4, JRT_CREG_RESUME_DROPS),
                                JRT_CNT_REG(4, JRT_CNT_RAYS_DONE), JRT_CNT_REG(4, JRT_CNT_BOX_ISSUES),
                                JRT_CNT_REG(4, JRT_CNT_LEAF_ISSUES), JRT_CNT_REG(4, JRT_CNT_ESCALATIONS)};
  for (uint32_t address : read_only) write(address, 0x5A5A5A5Au, true, "read-only register");
  read_is(JRT_REG_ID, JRT_ID_VALUE, "ID after a refused write");
  read_is(JRT_REG_CAP_SUM, 32, "CAP_SUM after a refused write");
  read_is(JRT_CTX_REG(4, JRT_CREG_STATE), JRT_STATE_DISABLED, "STATE after a refused write");
  const uint32_t unmapped[] = {0x028, 0x0FC, 0x500, 0x7FC, 0x900, 0xFFC};
  for (uint32_t address : unmapped) {
    write(address, 0xFFFFFFFFu, true, "unmapped address");
    read_is(address, 0, "unmapped address");
  }

  // Field masks: reserved bits are ignored and read back as zero
  write(JRT_CTX_REG(5, JRT_CREG_ROOT_LO), 0x1234567Fu, false, "ROOT_LO");
  read_is(JRT_CTX_REG(5, JRT_CREG_ROOT_LO), 0x12345640u, "ROOT_LO bits 5:0");
  write(JRT_CTX_REG(5, JRT_CREG_ROOT_HI), 0xABCD1234u, false, "ROOT_HI");
  read_is(JRT_CTX_REG(5, JRT_CREG_ROOT_HI), 0x1234u, "ROOT_HI bits 15:0");
  write(JRT_CTX_REG(5, JRT_CREG_SPILL_LO), 0x87654FFFu, false, "SPILL_LO");
  read_is(JRT_CTX_REG(5, JRT_CREG_SPILL_LO), 0x87654800u, "SPILL_LO bits 10:0");
  write(JRT_CTX_REG(5, JRT_CREG_SPILL_HI), 0xFFFF00FFu, false, "SPILL_HI");
  read_is(JRT_CTX_REG(5, JRT_CREG_SPILL_HI), 0x00FFu, "SPILL_HI bits 15:0");
  write(JRT_CTX_REG(5, JRT_CREG_WEIGHT), 0xF7u, false, "WEIGHT");
  read_is(JRT_CTX_REG(5, JRT_CREG_WEIGHT), 7, "WEIGHT bits 3:0");
  write(JRT_CTX_REG(5, JRT_CREG_WAYMASK), 0x1234u, false, "WAYMASK");
  read_is(JRT_CTX_REG(5, JRT_CREG_WAYMASK), 0x34u, "WAYMASK bits 7:0");
  write(JRT_REG_ESC_AGE_SETUP, 0xFC00u | 100u, false, "ESC_AGE_SETUP");
  read_is(JRT_REG_ESC_AGE_SETUP, 100, "ESC_AGE_SETUP bits 9:0");
  write(JRT_REG_ESC_AGE_BOX, 0xFC00u | 101u, false, "ESC_AGE_BOX");
  read_is(JRT_REG_ESC_AGE_BOX, 101, "ESC_AGE_BOX bits 9:0");
  write(JRT_REG_ESC_AGE_LEAF, 0xFC00u | 102u, false, "ESC_AGE_LEAF");
  read_is(JRT_REG_ESC_AGE_LEAF, 102, "ESC_AGE_LEAF bits 9:0");
  write(JRT_REG_IRQ_ENABLE, 0xFFFF0000u, false, "IRQ_ENABLE");
  read_is(JRT_REG_IRQ_ENABLE, 0, "IRQ_ENABLE bits 15:0");

  // Refused values
  write(JRT_REG_ESC_AGE_SETUP, 0, true, "ESC_AGE_SETUP of zero");
  read_is(JRT_REG_ESC_AGE_SETUP, 100, "ESC_AGE_SETUP after a refused write");
  write(JRT_REG_ESC_AGE_BOX, 0, true, "ESC_AGE_BOX of zero");
  read_is(JRT_REG_ESC_AGE_BOX, 101, "ESC_AGE_BOX after a refused write");
  write(JRT_REG_ESC_AGE_LEAF, 0x400, true, "ESC_AGE_LEAF of zero");
  read_is(JRT_REG_ESC_AGE_LEAF, 102, "ESC_AGE_LEAF after a refused write");
  write(JRT_CTX_REG(6, JRT_CREG_WEIGHT), 0, true, "weight of zero");
  write(JRT_CTX_REG(6, JRT_CREG_WEIGHT), 0x10, true, "weight of zero in bits 3:0");
  read_is(JRT_CTX_REG(6, JRT_CREG_WEIGHT), 1, "WEIGHT after refused writes");
  write(JRT_CTX_REG(6, JRT_CREG_WAYMASK), 0, true, "empty way mask");
  write(JRT_CTX_REG(6, JRT_CREG_WAYMASK), 0xF00, true, "empty way mask in bits 7:0");
  read_is(JRT_CTX_REG(6, JRT_CREG_WAYMASK), 0xFF, "WAYMASK after refused writes");
  write(JRT_CTX_REG(6, JRT_CREG_SLOTS), JRT_SLOTS(10, 5), true, "minimum above maximum");
  write(JRT_CTX_REG(6, JRT_CREG_SLOTS), JRT_SLOTS(0, 257), true, "maximum above 256");
  read_is(JRT_CTX_REG(6, JRT_CREG_SLOTS), JRT_SLOTS(0, 256), "SLOTS after refused writes");
  write(JRT_CTX_REG(6, JRT_CREG_SLOTS), JRT_SLOTS(200, 256), false, "minimum of 200");
  write(JRT_CTX_REG(7, JRT_CREG_SLOTS), JRT_SLOTS(56, 256), false, "minimum sum of exactly 256");
  write(JRT_CTX_REG(8, JRT_CREG_SLOTS), JRT_SLOTS(1, 256), true, "minimum sum over 256");
  read_is(JRT_REG_MIN_SUM, 256, "MIN_SUM");
  read_is(JRT_CTX_REG(8, JRT_CREG_SLOTS), JRT_SLOTS(0, 256), "SLOTS after a refused minimum");
  write(JRT_CTX_REG(6, JRT_CREG_AXICAP), 3, true, "cap sum over 32");
  write(JRT_CTX_REG(7, JRT_CREG_AXICAP), 1, false, "lower cap");
  write(JRT_CTX_REG(6, JRT_CREG_AXICAP), 3, false, "cap sum of exactly 32");
  read_is(JRT_REG_CAP_SUM, 32, "CAP_SUM");
  write(JRT_CTX_REG(6, JRT_CREG_AXICAP), 0x43, false, "cap with reserved bits");
  read_is(JRT_CTX_REG(6, JRT_CREG_AXICAP), 3, "AXICAP bits 5:0");

  // Commands allowed only from their states
  write(JRT_CTX_REG(9, JRT_CREG_CMD), JRT_CMD_DRAIN, true, "DRAIN while DISABLED");
  write(JRT_CTX_REG(9, JRT_CREG_CMD), JRT_CMD_RESET, true, "RESET while DISABLED");
  write(JRT_CTX_REG(9, JRT_CREG_CMD), 0, true, "command 0");
  write(JRT_CTX_REG(9, JRT_CREG_CMD), 4, true, "command 4");
  read_is(JRT_CTX_REG(9, JRT_CREG_STATE), JRT_STATE_DISABLED, "STATE after refused commands");
  write(JRT_CTX_REG(9, JRT_CREG_CMD), JRT_CMD_ENABLE, false, "ENABLE while DISABLED");
  read_is(JRT_CTX_REG(9, JRT_CREG_STATE), JRT_STATE_RUNNING, "STATE after ENABLE");
  write(JRT_CTX_REG(9, JRT_CREG_CMD), JRT_CMD_ENABLE, true, "ENABLE while RUNNING");
  write(JRT_CTX_REG(9, JRT_CREG_ROOT_LO), 0x1000u, true, "ROOT_LO while RUNNING");
  write(JRT_CTX_REG(9, JRT_CREG_SPILL_HI), 0x1u, true, "SPILL_HI while RUNNING");
  read_is(JRT_CTX_REG(9, JRT_CREG_ROOT_LO), 0, "ROOT_LO after a refused write");
  write(JRT_CTX_REG(9, JRT_CREG_WEIGHT), 9, false, "WEIGHT while RUNNING");
  write(JRT_CTX_REG(9, JRT_CREG_WAYMASK), 0x0F, false, "WAYMASK while RUNNING");

  // A drain with nothing in flight ends at once and raises the interrupt once enabled
  write(JRT_CTX_REG(9, JRT_CREG_CMD), JRT_CMD_DRAIN, false, "DRAIN while RUNNING");
  b.set_belief(9, JRT_STATE_DRAINING);
  b.wait_state(9, JRT_STATE_DISABLED, 5000);
  read_is(JRT_CTX_REG(9, JRT_CREG_EVENT), JRT_EVENT_DRAINED, "EVENT after a drain");
  read_is(JRT_REG_IRQ_STATUS, 1u << 9, "IRQ_STATUS after a drain");
  b.run(4);
  write(JRT_REG_IRQ_ENABLE, 1u << 9, false, "IRQ_ENABLE");
  b.run(4);
  uint32_t status = 0;
  b.apb_read(JRT_REG_IRQ_STATUS, status);
  b.run(2);
  b.check_quiet(false);
  write(JRT_CTX_REG(9, JRT_CREG_EVENT), JRT_EVENT_ERROR, false, "EVENT write of a clear bit");
  read_is(JRT_CTX_REG(9, JRT_CREG_EVENT), JRT_EVENT_DRAINED, "EVENT after writing another bit");
  write(JRT_CTX_REG(9, JRT_CREG_EVENT), JRT_EVENT_DRAINED, false, "EVENT write-one-to-clear");
  read_is(JRT_CTX_REG(9, JRT_CREG_EVENT), 0, "EVENT after clearing");
  read_is(JRT_REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing");
  b.check_quiet(false);
  return b.finish();
}

// Drain and context reset under traffic, with rays parked for any-hit
int test_drain(uint64_t seed) {
  Bench b("top-drain", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {kStandard[0], kStandard[1], kStandard[2], kStandard[4]};
  specs[1].mixed = true;
  if (bring_up(b, worlds, specs)) {
    b.resume_delay_max = 1500;
    for (unsigned round = 0; round < 2 && !b.dead(); round++) {
      unsigned count = scaled(1600, 300);
      for (unsigned i = 0; i < count; i++) {
        uint32_t ctx = b.rng.below(4);
        uint32_t flags = ctx == 1 ? JRT_RAY_FORCE_NON_OPAQUE : 0;
        RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
        ray.beat1[1] |= flags << 8;
        b.send(b.rng.below(kPorts), ray, kMixed, i / 2);
      }
      b.run(scaled(3000, 1000));
      b.command(2, JRT_CMD_DRAIN);
      b.command(1, JRT_CMD_RESET);
      b.wait_state(2, JRT_STATE_DISABLED, 400000);
      b.wait_state(1, JRT_STATE_DISABLED, 400000);
      uint32_t event = 0, value = 0;
      b.apb_read(JRT_CTX_REG(2, JRT_CREG_EVENT), event);
      b.expect((event & JRT_EVENT_DRAINED) != 0, "DRAINED not set after the drain");
      b.apb_read(JRT_CTX_REG(1, JRT_CREG_EVENT), event);
      b.expect((event & JRT_EVENT_RESET_DONE) != 0, "RESET_DONE not set after the context reset");
      for (uint32_t off : {JRT_CNT_RAYS_DONE, JRT_CNT_BOX_ISSUES, JRT_CNT_LEAF_ISSUES, JRT_CNT_ESCALATIONS}) {
        b.apb_read(JRT_CNT_REG(1, off), value);
        b.expect(value == 0, "counter " + std::to_string(off) + " of the reset context is " + std::to_string(value));
      }
      b.apb_read(JRT_CTX_REG(1, JRT_CREG_IN_FLIGHT), value);
      b.expect(value == 0, "IN_FLIGHT of the reset context");
      b.wait_all_done();
      bool slverr = false;
      b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), 0xF, slverr);
      b.apb_write(JRT_CTX_REG(2, JRT_CREG_EVENT), 0xF, slverr);
      b.command(1, JRT_CMD_ENABLE);
      b.command(2, JRT_CMD_ENABLE);
    }
    b.resume_delay_max = 20;
    for (unsigned i = 0; i < scaled(400, 100); i++) {
      uint32_t ctx = b.rng.below(4);
      b.send(b.rng.below(kPorts), make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kMixed, i);
    }
    b.wait_all_done();
    b.check_quiet(false);
  }
  return b.finish();
}

// Stale, duplicated and mismatched resumes are dropped and counted (DR05)
int test_resume(uint64_t seed) {
  Bench b("top-resume", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {kStandard[1], kStandard[0]};
  specs[0].mixed = specs[1].mixed = true;
  if (bring_up(b, worlds, specs)) {
    b.abuse.duplicate_pct = 30;
    b.abuse.stale_pct = 40;
    b.abuse.wrong_tag_pct = 15;
    b.abuse.wrong_ctx_pct = 15;
    b.abuse.reserved_pct = 15;
    unsigned count = scaled(1200, 200);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = b.rng.below(2);
      RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
      ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      b.send(b.rng.below(kPorts), ray, b.rng.below(2) ? kMixed : kIgnoreAll, i / 2);
    }
    b.wait_all_done();
    b.check_quiet(true);
    b.abuse = ResumeAbuse();

    // Parked rays aborted by a context reset, then the same tags parked again in new rays
    b.resume_delay_max = 4000;
    std::vector<uint32_t> tags;
    for (unsigned i = 0; i < scaled(200, 60); i++) {
      RayRequest ray = make_ray(worlds[0], b.rng, Style::kRandom, 0, false);
      ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      tags.push_back(b.send(i % kPorts, ray, kAcceptAll, i));
    }
    unsigned before = b.anyhits_total;
    b.run_until([&]() { return b.anyhits_total > before + 10; }, 200000, "rays to park");
    b.command(0, JRT_CMD_RESET);
    b.wait_state(0, JRT_STATE_DISABLED, 200000);
    b.run_until([&]() { return b.open_rays() == 0; }, 200000, "the aborted rays");
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), 0xF, slverr);
    b.command(0, JRT_CMD_ENABLE);
    b.resume_delay_max = 20;
    for (uint32_t tag : tags) {
      RayRequest ray = make_ray(worlds[0], b.rng, Style::kRandom, 0, false);
      ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      b.send(tag % kPorts, ray, kMixed, 0, tag);
    }
    b.wait_all_done();
    b.check_quiet(false);
  }
  return b.finish();
}

// Every held slot parks while the resumes are held back, at weights 15 and 1 (210
// and 14 slots), and then all 224 resumes arrive on consecutive cycles. The wait
// checker asserts 511 cycles for every resumed ray from its match to its leaf issue.
int test_resume_burst(uint64_t seed) {
  Bench b("top-resume-burst", seed, g_argc, g_argv);
  std::vector<World> worlds = load_worlds(b, {kStandard[0], kStandard[0]}, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[0].weight = 15;
  setups[1].weight = 1;
  const unsigned slots = 224;
  if (b.configure(setups)) {
    b.watchdog_limit = 100000;
    unsigned rounds = scaled(3, 1), released = 0;
    for (unsigned round = 0; round < rounds && !b.dead(); round++) {
      // Extra rays stand in for any that miss and keep both shares full
      b.resume_hold = true;
      b.resume_delay_max = 0;
      for (unsigned i = 0; i < 264; i++) {
        uint32_t ctx = i < 236 ? 0 : 1;
        RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
        ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
        b.send(i % kPorts, ray, kMixed);
      }
      bool full = b.run_until([&]() { return b.parked_rays(0) + b.parked_rays(1) == slots; }, 400000,
                              "every held slot to park");
      unsigned parked = b.parked_rays(0) + b.parked_rays(1);
      b.expect(full && parked == slots,
               "round " + std::to_string(round) + ": " + std::to_string(parked) + " rays parked, not " +
                   std::to_string(slots));
      released += parked;
      b.resume_hold = false;
      b.wait_all_done();
    }
    b.check_quiet(false);
    std::string checker = b.end_simulation();
    std::smatch m;
    const std::regex resumed("wait-check: resumed max=([0-9]+) issued=([0-9]+)");
    if (!std::regex_search(checker, m, resumed)) {
      b.fail("the wait checker printed no resumed line");
    } else {
      uint64_t largest = std::stoull(m[1].str()), issued = std::stoull(m[2].str());
      printf("  %u rays, %u ANYHIT, %u resumes released in %u rounds, largest resumed wait %" PRIu64 " cycles\n",
             b.checked_rays, b.anyhits_total, released, rounds, largest);
      b.expect(largest <= 511, "a resumed ray waited " + std::to_string(largest) + " cycles, over 511");
      b.expect(issued >= released, "the wait checker timed " + std::to_string(issued) + " resumed issues of " +
                                       std::to_string(released) + " released");
    }
  }
  return b.finish();
}

// Spills and fills of one ray in flight together, depths around one ring, and slots
// handed between contexts while write responses are late and out of order (DR04)
int test_stack(uint64_t seed) {
  Bench b("top-stack", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 60, true, false, 1},
                                  {SceneKind::kDeep, 0, 24, true, false, 1},
                                  {SceneKind::kDeep, 0, 12, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 2}};
  if (bring_up(b, worlds, specs, false)) {
    b.axi.config.write_latency_min = 20;
    b.axi.config.write_latency_max = 250;
    b.axi.config.b_idle_pct = 40;
    b.axi.config.aw_ready_pct = 50;
    b.axi.config.read_latency_max = 120;

    // Full walks, closest hits and first hits, binned by the deepest stack
    const uint32_t flag_sets[3] = {JRT_RAY_FORCE_NON_OPAQUE, 0, JRT_RAY_TERMINATE};
    const uint32_t policies[3] = {kIgnoreAll, kAcceptAll, kAcceptAll};
    unsigned by_depth[4] = {};
    unsigned deep_terminations = 0;
    unsigned count = lengthened(scaled(1600, 640), 4800);
    std::vector<DeepRay> rays;
    while (rays.size() < count) {
      uint32_t ctx = b.rng.below(4);
      unsigned kind = b.rng.below(3);
      DeepRay ray = deep_ray(b, worlds[ctx], ctx, flag_sets[kind], policies[kind]);
      unsigned bin = ray.depth < 8 ? 0 : ray.depth == 8 ? 1 : ray.depth <= 16 ? 2 : 3;
      if (bin == 0 && b.rng.below(4)) continue;
      by_depth[bin]++;
      if (kind == 2 && ray.depth > 8) deep_terminations++;
      rays.push_back(ray);
    }
    for (unsigned i = 0; i < rays.size(); i++) {
      b.send(b.rng.below(kPorts), rays[i].request, rays[i].policy, i / 3 + b.rng.below(8));
    }
    b.wait_all_done();
    b.check_quiet(true);

    const AxiMemStats &st = b.axi.stats;
    printf("  %u rays: %u below 8 entries, %u at 8, %u at 9 to 16, %u above 16, %u first hits past 8\n",
           b.checked_rays, by_depth[0], by_depth[1], by_depth[2], by_depth[3], deep_terminations);
    printf("  %" PRIu64 " spill writes (%" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64
           " by context), %" PRIu64 " answered out of order, %" PRIu64 " fills within 8 cycles of their slot's "
           "last write response, %" PRIu64 " slot handoffs, %" PRIu64 " over an open write\n",
           st.writes, st.writes_by_ctx[0], st.writes_by_ctx[1], st.writes_by_ctx[2], st.writes_by_ctx[3],
           st.write_out_of_order, st.fills_after_write, st.slot_handoffs, st.handoffs_over_open_write);
    for (unsigned c = 0; c < 3; c++) {
      b.expect(st.writes_by_ctx[c] > 0, "context " + std::to_string(c) + " never spilled");
    }
    b.expect(by_depth[1] > 0 && by_depth[2] > 0 && deep_terminations > 0, "depth mix");
    b.expect(st.write_out_of_order > 0, "no write response came back out of order");
    b.expect(st.fills_after_write > 0, "no fill followed its slot's write response closely");
    b.expect(st.slot_handoffs > 0, "no slot passed from one context's spills to another's");
    b.expect(st.handoffs_over_open_write == 0, "a slot spilled for one context while another context's write of it was open");
  }
  return b.finish();
}

// The short run of the stack test on its own, because it fails where the full run passes
int test_stack_brief(uint64_t seed) {
  bool saved = g_short;
  g_short = true;
  int rc = test_stack(seed);
  g_short = saved;
  return rc;
}

// Context 0 at a cap of one with a read out and a spill staged, its cap dropped to zero
// and then RESET, while context 1 keeps spilling and filling (RV04)
int test_capreset(uint64_t seed) {
  Bench b("top-capreset", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 60, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1}};
  worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[0].cap = 1;
  setups[1].cap = 8;
  if (b.configure(setups)) {
    b.axi.config.read_latency_min = 40;
    b.axi.config.read_latency_max = 160;
    b.axi.config.write_latency_min = 20;
    b.axi.config.write_latency_max = 120;
    std::map<uint32_t, RayRequest> sent;
    for (unsigned round = 0; round < lengthened(scaled(4, 2), 12) && !b.dead(); round++) {
      unsigned count = scaled(96, 48);
      for (unsigned i = 0; i < count; i++) {
        uint32_t ctx = i % 2;
        DeepRay ray = deep_ray(b, worlds[ctx], ctx, JRT_RAY_FORCE_NON_OPAQUE, kIgnoreAll);
        sent[b.send(b.rng.below(kPorts), ray.request, ray.policy, i / 4)] = ray.request;
      }

      // Deep enough that context 0 has spills waiting behind its one read
      uint64_t writes_before = b.axi.stats.writes_by_ctx[0];
      bool ready = b.run_until([&]() {
        return b.axi.stats.writes_by_ctx[0] > writes_before && b.axi.outstanding(0) == 1 &&
               b.cycle % 7 == round % 7;
      }, 200000, "context 0 to spill with a read out");
      if (!ready) break;
      bool slverr = false;
      b.apb_write(JRT_CTX_REG(0, JRT_CREG_AXICAP), 0, slverr);
      b.expect(!slverr, "AXICAP of zero refused");
      b.setup[0].cap = 0;
      uint64_t cap_cycle = b.cycle;
      b.command(0, JRT_CMD_RESET);

      // No new transaction of context 0 once the cap has taken effect
      uint64_t late = ~0ull;
      uint64_t issued = 0;
      b.on_cycle = [&]() {
        uint64_t total = b.axi.stats.reads_by_ctx[0] + b.axi.stats.writes_by_ctx[0];
        if (b.cycle <= cap_cycle + 64) issued = total;
        if (total != issued && late == ~0ull) late = b.cycle;
      };
      b.wait_state(0, JRT_STATE_DISABLED, 30000);
      b.on_cycle = nullptr;
      b.expect(late == ~0ull, "context 0 issued a transaction at cycle " + std::to_string(late) +
                                  " with a cap of zero");
      b.wait_all_done();
      uint32_t event = 0;
      b.apb_read(JRT_CTX_REG(0, JRT_CREG_EVENT), event);
      b.expect((event & JRT_EVENT_RESET_DONE) != 0, "RESET_DONE not set");
      b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), event, slverr);
      b.apb_write(JRT_CTX_REG(0, JRT_CREG_AXICAP), 1, slverr);
      b.setup[0].cap = 1;
      b.axi.set_cap(0, 1);
      b.command(0, JRT_CMD_ENABLE);
    }
    // Rays still without a final result, for the failure report
    unsigned shown = 0;
    for (const auto &entry : sent) {
      if (b.final_by_tag.count(entry.first) || shown++ >= 4) continue;
      const RayRequest &r = entry.second;
      printf("  open tag %u context %u org %08x %08x %08x dir %08x %08x %08x: expected one final "
             "result, got none\n",
             entry.first, r.context(), r.org(0), r.org(1), r.org(2), r.dir(0), r.dir(1), r.dir(2));
    }
    printf("  %u rays, %u ABORTED, %u REJECTED, %" PRIu64 " writes and %" PRIu64 " reads of context 1\n",
           b.checked_rays, b.status_count[kAborted], b.status_count[kRejected], b.axi.stats.writes_by_ctx[1],
           b.axi.stats.reads_by_ctx[1]);
    b.check_quiet(false);
  }
  return b.finish();
}

// Box shares of two contexts at weights 15 and 1 on saturated cores, on deep chains that
// spill, over 10,000-cycle windows
int test_deepshare(uint64_t seed) {
  const uint64_t window = 10000;
  const uint32_t weights[2] = {15, 1};
  Bench b("top-deepshare", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1}};
  worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  for (unsigned c = 0; c < 2; c++) {
    setups[c].weight = weights[c];
    setups[c].cap = 8;
  }
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.max_retries = 1000000000u;
  b.axi.config.read_latency_max = 20;
  if (b.configure(setups)) {
    b.saturated = true;
    unsigned deep_rays = 0;
    b.on_cycle = [&]() {
      for (uint32_t p = 0; p < kPorts; p++) {
        for (uint32_t c = 0; c < 2; c++) {
          while (b.waiting(p, c) < 4 && !b.dead()) {
            DeepRay ray = deep_ray(b, worlds[c], c, 0, kAcceptAll);
            if (ray.depth > 8) deep_rays++;
            b.send(p, ray.request, ray.policy);
          }
        }
      }
    };

    // Counters of both contexts read at the same offsets from every window edge
    unsigned windows = lengthened(scaled(4, 2), 12);
    b.run(5000);
    uint64_t first_edge = b.cycle + 16;
    uint64_t idle_before = 0;
    for (unsigned p = 0; p < kPorts; p++) idle_before += b.core_idle_cycles[p];
    std::vector<uint32_t> previous(2), current(2), spills_first(2), spills_last(2);
    double worst = 0;
    uint64_t all_issues = 0;
    for (unsigned k = 0; k <= windows && !b.dead(); k++) {
      while (b.cycle < first_edge + k * window && !b.dead()) b.step();
      for (uint32_t c = 0; c < 2; c++) b.apb_read(JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES), current[c]);
      for (uint32_t c = 0; c < 2; c++) {
        b.apb_read(JRT_CNT_REG(c, JRT_CNT_SPILLS), k == 0 ? spills_first[c] : spills_last[c]);
      }
      if (k > 0) {
        uint32_t sum = (current[0] - previous[0]) + (current[1] - previous[1]);
        all_issues += sum;
        printf("  window %u: %u box issues, shares", k, sum);
        for (uint32_t c = 0; c < 2; c++) {
          double want = double(weights[c]) / 16.0;
          double share = sum ? double(current[c] - previous[c]) / sum : 0.0;
          worst = std::max(worst, std::fabs(share / want - 1));
          printf(" %.4f/%.4f", share, want);
        }
        printf("\n");
      }
      previous = current;
    }
    uint64_t idle = 0;
    for (unsigned p = 0; p < kPorts; p++) idle += b.core_idle_cycles[p];
    idle -= idle_before;
    b.on_cycle = nullptr;
    printf("  worst share deviation %.2f%% of the weight share (target within 5%%), %.3f box issues per "
           "cycle, %u rays past 8 entries, %" PRIu64 " spill writes, %" PRIu64 " port cycles without a ray\n",
           100 * worst, double(all_issues) / double(windows * window), deep_rays, b.axi.stats.writes, idle);

    // Each deep issue stages one spill block, so SPILLS gives the deep issue rate
    for (uint32_t c = 0; c < 2; c++) {
      double rate = double(spills_last[c] - spills_first[c]) / double(windows * window);
      printf("  context %u (weight %u): %.4f deep issues per cycle from SPILLS, one per %.1f cycles\n", c, weights[c],
             rate, rate > 0 ? 1 / rate : 0.0);
    }
    b.expect(idle == 0, "a port had no ray to offer, so the cores were not saturated");
    b.expect(all_issues > 0, "no box issues counted");
    b.expect(worst <= 0.05, "a box share is more than 5% away from its weight share");
    b.wait_all_done(4000000);
    b.check_quiet(true);
  }
  return b.finish();
}

// Counts of one context taken from the ports
struct PortCounts {
  uint64_t misses = 0, spills = 0, fills = 0, anyhits = 0, outstanding = 0;
};

// Escalation age of the counters test's second round
constexpr uint32_t kShortEscalationAge = 12;

// ESCALATIONS since the start of the run against the wait checker's escalation lines,
// one per pipeline and context that escalated. Every pipeline must have escalated, or
// its part of the register was not compared.
void check_escalations(Bench &b, const std::string &checker, const uint64_t *registered, unsigned contexts) {
  const std::regex total("wait-check: escalations=([0-9]+)");
  const std::regex line("wait-check: escalations pipe=([a-z]+) ctx=([0-9]+) count=([0-9]+)");
  std::smatch m;
  if (!std::regex_search(checker, m, total)) {
    b.fail("the wait checker printed no escalation count");
    return;
  }
  std::map<std::string, uint64_t> by_pipeline;
  std::vector<uint64_t> counted(kContexts, 0);
  for (std::sregex_iterator it(checker.begin(), checker.end(), line), end; it != end; ++it) {
    unsigned ctx = unsigned(std::stoul((*it)[2].str()));
    uint64_t count = std::stoull((*it)[3].str());
    by_pipeline[(*it)[1].str()] += count;
    if (ctx < kContexts) counted[ctx] += count;
  }
  for (const char *pipeline : {"setup", "box", "leaf"}) {
    b.expect(by_pipeline[pipeline] > 0, std::string("no escalation in the ") + pipeline +
                                            " pipeline, so ESCALATIONS was not compared for it");
  }
  for (unsigned c = 0; c < kContexts; c++) {
    uint64_t want = counted[c];
    uint64_t got = c < contexts ? registered[c] : 0;
    b.expect(got == want, "ESCALATIONS of context " + std::to_string(c) + " is " + std::to_string(got) +
                              " over the run, the wait checker counted " + std::to_string(want));
  }
  printf("  escalations by pipeline (wait checker): setup %" PRIu64 ", box %" PRIu64 ", leaf %" PRIu64
         "; ESCALATIONS over the run:",
         by_pipeline["setup"], by_pipeline["box"], by_pipeline["leaf"]);
  for (unsigned c = 0; c < contexts; c++) printf(" %u:%" PRIu64, c, registered[c]);
  printf("\n");
}

// Per-context counters and occupancy registers against the ports, read under traffic so
// that many reads fall in a cycle with an update, then cleared by a context reset.
// AXI_OUTSTANDING must equal the address handshakes less the last responses seen on
// the ports before the read's access cycle. With short_ages the second round runs at
// short escalation ages.
int counters_run(const char *name, uint64_t seed, bool short_ages) {
  Bench b(name, seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1}, kStandard[0], kStandard[1]};
  specs[1].mixed = specs[2].mixed = true;
  if (bring_up(b, worlds, specs, false)) {
    const unsigned contexts = 3;
    uint64_t anyhits[kContexts] = {};
    b.on_result_beat0 = [&](uint32_t, const uint32_t beat0[4]) {
      if ((beat0[1] & 0xF) == kAnyHit) anyhits[(beat0[1] >> 4) & 0xF]++;
    };

    // Port counts at the start of each recent cycle, so a read sees what came before its access cycle
    std::map<uint64_t, std::vector<PortCounts>> at_cycle;
    b.on_cycle = [&]() {
      std::vector<PortCounts> now(contexts);
      for (unsigned c = 0; c < contexts; c++) {
        now[c].misses = b.axi.stats.node_reads_by_ctx[c];
        now[c].spills = b.axi.stats.writes_by_ctx[c];
        now[c].fills = b.axi.stats.fill_reads_by_ctx[c];
        now[c].anyhits = anyhits[c];
        now[c].outstanding = b.axi.outstanding(c);
      }
      at_cycle[b.cycle] = now;
      while (!at_cycle.empty() && at_cycle.begin()->first + 64 < b.cycle) at_cycle.erase(at_cycle.begin());
    };
    std::vector<PortCounts> base(contexts);

    const char *names[4] = {"CACHE_MISSES", "SPILLS", "FILLS", "ANYHITS"};
    const uint32_t offsets[4] = {JRT_CNT_CACHE_MISSES, JRT_CNT_SPILLS, JRT_CNT_FILLS, JRT_CNT_ANYHITS};
    unsigned reads = 0, same_cycle = 0, busy_occupancy = 0, outstanding_reads = 0;
    auto field = [](const PortCounts &p, unsigned i) {
      return i == 0 ? p.misses : i == 1 ? p.spills : i == 2 ? p.fills : p.anyhits;
    };
    auto live = [&](uint32_t c, unsigned i) {
      return i == 0 ? b.axi.stats.node_reads_by_ctx[c]
                    : i == 1 ? b.axi.stats.writes_by_ctx[c] : i == 2 ? b.axi.stats.fill_reads_by_ctx[c] : anyhits[c];
    };
    auto check_context = [&](uint32_t c) {
      for (unsigned i = 0; i < 4 && !b.dead(); i++) {
        uint32_t value = 0;
        if (!b.apb_read(JRT_CNT_REG(c, offsets[i]), value)) return;
        uint64_t access = b.cycle - 1;
        if (!at_cycle.count(access)) {
          b.fail("no port counts kept for cycle " + std::to_string(access));
          return;
        }
        uint64_t want = field(at_cycle[access][c], i) - field(base[c], i);
        if (live(c, i) != field(at_cycle[access][c], i)) same_cycle++;
        reads++;
        b.expect(value == uint32_t(want), std::string(names[i]) + " of context " + std::to_string(c) + " read in cycle " +
                                              std::to_string(access) + ": expected " + std::to_string(want) +
                                              ", got " + std::to_string(value));
      }
      uint32_t held = 0, outstanding = 0;
      if (!b.apb_read(JRT_OCC_REG(c, JRT_OCC_MSHRS_HELD), held)) return;
      b.expect(held <= b.setup[c].cap, "MSHRS_HELD of context " + std::to_string(c) + " is " + std::to_string(held) +
                                           " over its cap " + std::to_string(b.setup[c].cap));
      if (!b.apb_read(JRT_OCC_REG(c, JRT_OCC_AXI_OUTSTANDING), outstanding)) return;
      uint64_t access = b.cycle - 1;
      if (!at_cycle.count(access)) return;
      uint64_t on_bus = at_cycle[access][c].outstanding;
      if (outstanding > 0 || held > 0) busy_occupancy++;
      if (on_bus > 0) outstanding_reads++;
      b.expect(outstanding == on_bus, "seed " + std::to_string(b.seed) + ", AXI_OUTSTANDING of context " +
                                          std::to_string(c) + " read in cycle " + std::to_string(access) +
                                          ": expected " + std::to_string(on_bus) + " (address handshakes less last "
                                          "responses), got " + std::to_string(outstanding));
    };

    // ESCALATIONS of each context cleared by its context resets
    uint64_t escalations_cleared[kContexts] = {};

    for (unsigned round = 0; round < 2 && !b.dead(); round++) {
      // Short escalation ages, so that every scheduler escalates
      if (short_ages && round == 1) {
        bool slverr = false;
        for (uint32_t address : {JRT_REG_ESC_AGE_SETUP, JRT_REG_ESC_AGE_BOX, JRT_REG_ESC_AGE_LEAF}) {
          b.apb_write(address, kShortEscalationAge, slverr);
          b.expect(!slverr, "escalation age of " + std::to_string(kShortEscalationAge) + " refused");
        }
      }
      unsigned count = lengthened(scaled(600, 150), 2400);
      for (unsigned i = 0; i < count; i++) {
        uint32_t ctx = i % contexts;
        if (ctx == 0) {
          DeepRay ray = deep_ray(b, worlds[0], 0, JRT_RAY_FORCE_NON_OPAQUE, kMixed);
          b.send(b.rng.below(kPorts), ray.request, ray.policy, i / 2);
        } else {
          b.send(b.rng.below(kPorts), make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kMixed, i / 2);
        }
      }
      while (!b.all_done() && !b.dead()) {
        for (uint32_t c = 0; c < contexts; c++) check_context(c);
      }
      b.check_quiet(true);
      for (uint32_t c = 0; c < contexts; c++) check_context(c);

      // A context reset clears every counter of its context and no other
      uint32_t cleared = 0;
      if (short_ages && b.apb_read(JRT_CNT_REG(1, JRT_CNT_ESCALATIONS), cleared)) escalations_cleared[1] += cleared;
      b.command(1, JRT_CMD_RESET);
      b.wait_state(1, JRT_STATE_DISABLED, 50000);
      b.run(2);
      base[1] = at_cycle[b.cycle - 1][1];
      b.rays_done[1] = 0;
      for (unsigned i = 0; i < 4; i++) {
        uint32_t value = 0;
        b.apb_read(JRT_CNT_REG(1, offsets[i]), value);
        b.expect(value == 0, std::string(names[i]) + " of context 1 is " + std::to_string(value) + " after its reset");
      }
      for (uint32_t c = 0; c < contexts; c++) check_context(c);
      b.command(1, JRT_CMD_ENABLE);
    }
    b.on_cycle = nullptr;
    b.on_result_beat0 = nullptr;
    printf("  %u counter reads, %u of them in a cycle with an update, %u occupancy reads while busy, %u "
           "AXI_OUTSTANDING reads with transactions on the bus; %" PRIu64 " spills, %" PRIu64 " fills, %u ANYHIT\n",
           reads, same_cycle, busy_occupancy, outstanding_reads, b.axi.stats.writes, b.axi.stats.fill_reads_by_ctx[0],
           b.anyhits_total);
    b.expect(same_cycle > 0, "no counter read fell in a cycle with an update");
    b.expect(busy_occupancy > 0, "no occupancy register read while the context was busy");
    b.expect(outstanding_reads > 0, "no AXI_OUTSTANDING read while a transaction was on the bus");

    // ESCALATIONS against the wait checker, which counts the escalated issues of the
    // setup, box and leaf schedulers and of the reissue and held-record paths beside them
    uint64_t registered[kContexts] = {};
    for (uint32_t c = 0; c < contexts && short_ages && !b.dead(); c++) {
      uint32_t value = 0;
      if (b.apb_read(JRT_CNT_REG(c, JRT_CNT_ESCALATIONS), value)) registered[c] = value + escalations_cleared[c];
    }
    if (!b.dead() && short_ages) check_escalations(b, b.end_simulation(), registered, contexts);
  }
  return b.finish();
}

int test_counters(uint64_t seed) { return counters_run("top-counters", seed, true); }

// The same run on its own seed, in CI at full length, at the reset escalation ages
int test_outstanding(uint64_t seed) { return counters_run("top-outstanding", seed, false); }

// Context 1 (weight 15) holds its weighted 210 slots beside context 0 (weight 1) on
// saturated cores. A drain, and later a weight decrease to 1, must never let the
// slots held by both pass 224, nor context 0 pass its share while context 1 still
// holds slots in DRAINING (RV08). The wait checker asserts the bound throughout.
int test_drainweight(uint64_t seed) {
  Bench b("top-drainweight", seed, g_argc, g_argv);
  std::vector<World> worlds = load_worlds(b, {kStandard[0], kStandard[0]}, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[0].weight = 1;
  setups[1].weight = 15;
  setups[0].cap = 4;
  setups[1].cap = 14;
  setups[0].waymask = 0x0F;
  setups[1].waymask = 0xF0;
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.max_retries = 1000000000u;
  b.axi.config.read_latency_min = 60;
  b.axi.config.read_latency_max = 120;
  const uint32_t share0 = (223 * 1 + 15) / 16, fill_to = 200;
  if (b.configure(setups)) {
    b.saturated = true;
    bool feed[2] = {true, true};
    b.on_cycle = [&]() {
      for (uint32_t p = 0; p < kPorts; p++) {
        for (uint32_t c = 0; c < 2; c++) {
          while (feed[c] && b.waiting(p, c) < 4 && !b.dead()) {
            b.send(p, make_ray(worlds[c], b.rng, Style::kRandom, c, false), kAcceptAll);
          }
        }
      }
    };

    uint32_t held[2] = {}, most_held = 0, most_first = 0;
    auto read_held = [&]() {
      bool ok = b.apb_read(JRT_CTX_REG(0, JRT_CREG_IN_FLIGHT), held[0]) &&
                b.apb_read(JRT_CTX_REG(1, JRT_CREG_IN_FLIGHT), held[1]);
      most_held = std::max(most_held, held[0] + held[1]);
      return ok;
    };
    auto fill_context1 = [&](const char *what) {
      uint64_t start = b.cycle;
      while (!b.dead() && read_held() && held[1] < fill_to && b.cycle < start + 100000) b.run(64);
      printf("  %s: context 1 holds %u slots and context 0 %u after %" PRIu64 " cycles\n", what, held[1], held[0],
             b.cycle - start);
      b.expect(held[1] >= fill_to, "context 1 never came to hold " + std::to_string(fill_to) + " slots");
    };

    // Drain of the weight-15 context
    fill_context1("before the drain");
    feed[1] = false;
    b.command(1, JRT_CMD_DRAIN);
    uint64_t start = b.cycle;
    unsigned over = 0;
    std::string first_over;
    while (!b.dead() && read_held() && held[1] > 0 && b.cycle < start + 200000) {
      most_first = std::max(most_first, held[0]);
      if (held[0] > share0 && over++ == 0) {
        first_over = "seed " + std::to_string(seed) + ", cycle " + std::to_string(b.cycle) + ": context 0 holds " +
                     std::to_string(held[0]) + " slots while context 1 drains with " + std::to_string(held[1]) +
                     ", expected at most " + std::to_string(share0);
      }
      b.run(16);
    }
    b.expect(over == 0, first_over + " (" + std::to_string(over) + " such reads)");
    b.wait_state(1, JRT_STATE_DISABLED, 200000);
    printf("  drain: context 1 empty after %" PRIu64 " cycles, context 0 held at most %u slots meanwhile\n",
           b.cycle - start, most_first);
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), 0xF, slverr);
    b.command(1, JRT_CMD_ENABLE);
    feed[1] = true;

    // Weight decrease of the same context while it holds its share
    b.run(2000);
    fill_context1("before the weight decrease");
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_WEIGHT), 1, slverr);
    b.expect(!slverr, "WEIGHT write refused");
    start = b.cycle;
    while (!b.dead() && read_held() && b.cycle < start + lengthened(scaled(40000, 10000), 160000)) b.run(16);
    printf("  weight decrease: context 1 holds %u slots and context 0 %u after %" PRIu64 " cycles\n", held[1],
           held[0], b.cycle - start);

    feed[0] = feed[1] = false;
    b.wait_all_done(2000000);
    b.on_cycle = nullptr;
    printf("  at most %u slots held by both contexts at a read (limit 224), %u rays\n", most_held, b.checked_rays);
    b.expect(most_held <= 224, "seed " + std::to_string(seed) + ": both contexts held " + std::to_string(most_held) +
                                   " slots, expected at most 224");
    b.check_quiet(true);
  }
  return b.finish();
}

// Model prediction of one ray of a context, resumed as the policy says
Prediction predict_ray(Bench &b, const World &w, uint32_t ctx, const RayRequest &ray, uint32_t policy) {
  ContextConfig config;
  config.root = w.root;
  config.spill_base = spill_base(ctx);
  Model model(b.memory);
  return model.predict(config, ray, [policy](const ResultRecord &, unsigned index) {
    return policy_decision(policy, 0, index);
  });
}

// A ray from below a deep chain pushes every triangle but the first
RayRequest ray_from_below(Bench &b, uint32_t ctx, uint32_t flags) {
  uint32_t org[3] = {bits(b.rng.range(-4, 4)), bits(b.rng.range(-4, 4)), bits(-10.0)};
  uint32_t dir[3] = {bits(b.rng.range(-0.02, 0.02)), bits(b.rng.range(-0.02, 0.02)), bits(1.0)};
  return RayRequest::make(org, dir, 0, kPosInf, 0, ctx, flags, 0xFF);
}

// Stacks of exactly 32 spilled blocks beside stacks that need a 33rd
int test_overflow(uint64_t seed) {
  Bench b("top-overflow", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 265, true, false, 1},
                                  {SceneKind::kDeep, 0, 266, true, false, 1}};
  if (bring_up(b, worlds, specs, false)) {
    b.axi.config.read_latency_max = 12;
    unsigned full[2] = {}, overflows[2] = {};
    const unsigned count = scaled(48, 12), each = count / 2;
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = i % 2;
      uint32_t flags = (i / 2) % 3 == 0 ? JRT_RAY_TERMINATE : (i / 2) % 3 == 1 ? JRT_RAY_FORCE_NON_OPAQUE : 0;
      uint32_t policy = flags == JRT_RAY_FORCE_NON_OPAQUE ? kMixed : kAcceptAll;
      RayRequest ray = ray_from_below(b, ctx, flags);
      Prediction p = predict_ray(b, worlds[ctx], ctx, ray, policy);
      if (p.final.status == kStackOverflow) overflows[ctx]++;
      if (p.final.status != kStackOverflow && p.max_depth == 264) full[ctx]++;
      b.send(i % kPorts, ray, policy, 40 * i);
    }
    b.expect(full[0] == each && overflows[0] == 0, "context 0 rays should fill exactly 32 blocks, " +
                                                        std::to_string(full[0]) + " of " + std::to_string(each) + " do");
    b.expect(overflows[1] == each, "context 1 rays should overflow, " + std::to_string(overflows[1]) + " of " +
                                       std::to_string(each) + " do");
    b.wait_all_done(200000);
    printf("  %u rays, %u STACK_OVERFLOW, %" PRIu64 " and %" PRIu64 " spill writes, %" PRIu64 " fills, %" PRIu64
           " cycles\n",
           b.checked_rays, b.status_count[kStackOverflow], b.axi.stats.writes_by_ctx[0], b.axi.stats.writes_by_ctx[1],
           b.axi.stats.fill_reads_by_ctx[0] + b.axi.stats.fill_reads_by_ctx[1], b.cycle);
    b.check_quiet(true);
  }
  return b.finish();
}

// Rays that finish with their own spill writes open keep their slot until the responses
int test_spillwait(uint64_t seed) {
  Bench b("top-spillwait", seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, {{SceneKind::kDeep, 0, 24, true, false, 1}}, false)) {
    b.axi.config.write_latency_min = 250;
    b.axi.config.write_latency_max = 300;
    b.axi.config.read_latency_max = 12;
    unsigned open_at_final = 0, held_reads = 0;
    for (unsigned i = 0; i < scaled(16, 4) && !b.dead(); i++) {
      // The first hit ends the ray right after its deepest push
      RayRequest ray = ray_from_below(b, 0, JRT_RAY_TERMINATE);
      Prediction p = predict_ray(b, worlds[0], 0, ray, kAcceptAll);
      b.expect(p.max_depth > 16, "ray " + std::to_string(i) + " reaches only " + std::to_string(p.max_depth) +
                                     " entries, so it spills no second block");
      uint32_t tag = b.send(i % kPorts, ray);
      unsigned open = 0;
      b.on_final = [&](uint32_t done, uint32_t, uint64_t) {
        if (done == tag) open = b.axi.open_spill_writes(0);
      };
      b.run_until([&]() { return b.final_by_tag.count(tag) != 0; }, 20000, "the spilling ray");
      b.on_final = nullptr;
      if (open == 0) continue;
      open_at_final++;

      // A read that ends with the write still open was made while the slot was held
      while (b.axi.open_spill_writes(0) > 0 && !b.dead()) {
        uint32_t held = 0, free_slots = 0;
        b.apb_read(JRT_CTX_REG(0, JRT_CREG_IN_FLIGHT), held);
        b.apb_read(JRT_REG_FREE_SLOTS, free_slots);
        if (b.axi.open_spill_writes(0) == 0) break;
        held_reads++;
        b.expect(held == 1 && free_slots == 255, "IN_FLIGHT " + std::to_string(held) + " and FREE_SLOTS " +
                                                     std::to_string(free_slots) +
                                                     " with the finished ray's spill write open, expected 1 and 255");
      }
      b.run(64);
      uint32_t held = 0;
      b.apb_read(JRT_CTX_REG(0, JRT_CREG_IN_FLIGHT), held);
      b.expect(held == 0, "IN_FLIGHT " + std::to_string(held) + " 64 cycles after the last write response");
    }
    printf("  %u rays finished with a spill write open, %u register reads while it was open, %" PRIu64 " cycles\n",
           open_at_final, held_reads, b.cycle);
    b.expect(open_at_final > 0, "no ray finished with its own spill write open");
    b.wait_all_done();
    b.check_quiet(true);
  }
  return b.finish();
}

// A drain while rays of the context wait parked for their any-hit decisions
int test_drainpark(uint64_t seed) {
  Bench b("top-drainpark", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kSoup, 256, 0, false, true, 4}, {SceneKind::kGrid, 0, 0, false, false, 4}};
  if (bring_up(b, worlds, specs, false)) {
    b.resume_delay_max = 800;
    for (unsigned i = 0; i < scaled(192, 64); i++) {
      uint32_t ctx = i % 2;
      RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
      if (ctx == 0) ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      b.send(i % kPorts, ray, kMixed, i / 4);
    }
    unsigned before = b.anyhits_total;
    b.run_until([&]() { return b.anyhits_total >= before + 4; }, 20000, "rays to park");
    b.command(0, JRT_CMD_DRAIN);
    uint32_t state = 0;
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_STATE), state);
    unsigned parked = b.parked_rays(0);
    b.expect(state == JRT_STATE_DRAINING, "context 0 not DRAINING with rays parked");
    b.expect(parked > 0, "no ray of context 0 was parked when it read DRAINING");
    std::vector<Expectation> expect;
    for (unsigned i = 0; i < 4; i++) {
      expect.push_back({b.send(i, make_ray(worlds[0], b.rng, Style::kRandom, 0, false)), kRejected,
                        "ray of a draining context"});
    }
    b.wait_state(0, JRT_STATE_DISABLED, 50000);
    uint32_t event = 0;
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_EVENT), event);
    b.expect((event & JRT_EVENT_DRAINED) != 0, "DRAINED not set after the drain");
    b.wait_all_done();
    check_statuses(b, expect);
    printf("  %u rays, %u ANYHIT, %u parked at the drain, %u ABORTED, %" PRIu64 " cycles\n", b.checked_rays,
           b.anyhits_total, parked, b.status_count[kAborted], b.cycle);
    b.expect(b.status_count[kAborted] == 0, "a drained ray finished with ABORTED");
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), event, slverr);
    b.check_quiet(false);
  }
  return b.finish();
}

// A read error in one context while the box lists of the others hold rays
int test_slverr(uint64_t seed) {
  Bench b("top-slverr", seed, g_argc, g_argv);
  std::vector<World> worlds;
  if (bring_up(b, worlds, {kStandard[0], kStandard[1], kStandard[2]}, false)) {
    b.axi.config.read_latency_max = 60;
    for (unsigned i = 0; i < scaled(288, 96); i++) {
      uint32_t ctx = i % 3;
      b.send(i % kPorts, make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kMixed, i / 2);
    }
    b.run(300);
    b.expect(b.open_rays() > 20, "too few rays in flight when the error is sent");
    b.axi.error_on_read(1, 1, kRespSlvErr);
    b.wait_state(1, JRT_STATE_ERROR, 20000);
    b.wait_all_done();
    uint32_t info = 0;
    b.apb_read(JRT_CTX_REG(1, JRT_CREG_ERR_INFO), info);
    b.expect(info == JRT_ERR_SLVERR, "ERR_INFO " + std::to_string(info) + " after a read SLVERR");
    for (uint32_t c : {0u, 2u}) {
      uint32_t state = 0;
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_STATE), state);
      b.expect(state == JRT_STATE_RUNNING, "context " + std::to_string(c) + " left RUNNING");
    }
    printf("  %u rays, %u MEM_ERROR, %u ABORTED, %" PRIu64 " cycles\n", b.checked_rays, b.status_count[kMemError],
           b.status_count[kAborted], b.cycle);
    b.command(1, JRT_CMD_RESET);
    b.wait_state(1, JRT_STATE_DISABLED, 20000);
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), 0xF, slverr);
    b.check_quiet(false);
  }
  return b.finish();
}

// First internal child of a node, or the node itself when it has none
uint64_t inner_node(Bench &b, uint64_t base, uint64_t node) {
  Record record;
  if (!b.memory.read(node, record)) return node;
  for (int c = 0; c < 4; c++) {
    if ((record[40 + c] & 3) == 1) {
      uint32_t offset = uint32_t(record[48 + 4 * c]) | (uint32_t(record[49 + 4 * c]) << 8) |
                        (uint32_t(record[50 + 4 * c]) << 16) | (uint32_t(record[51 + 4 * c]) << 24);
      return base + 64 * uint64_t(offset);
    }
  }
  return node;
}

// Malformed records end only the rays that reach them, and their contexts keep running
int test_bvherror(uint64_t seed) {
  Bench b("top-bvherror", seed, g_argc, g_argv);
  std::vector<SceneSpec> specs = {{SceneKind::kSoup, 128, 0, false, false, 2},
                                  {SceneKind::kInstanced, 0, 0, false, false, 4},
                                  {SceneKind::kInstanced, 0, 0, false, false, 4}};
  std::vector<World> worlds = load_worlds(b, specs, seed);

  // Bad meta byte under the root of context 0
  std::vector<std::pair<uint64_t, uint32_t>> patches;
  Record record;
  uint64_t node = inner_node(b, worlds[0].root, worlds[0].root);
  if (b.memory.read(node, record)) {
    record[42] |= 0x20;
    b.memory.write(node, record);
    patches.push_back({node, 0});
  }

  // Bad BLAS bases in context 1
  for (uint64_t address : worlds[1].image.node_addresses) {
    if (address < worlds[1].root || !b.memory.read(address, record)) continue;
    for (int c = 0; c < 4; c++) {
      if ((record[40 + c] & 3) != 3) continue;
      uint32_t offset = uint32_t(record[48 + 4 * c]) | (uint32_t(record[49 + 4 * c]) << 8) |
                        (uint32_t(record[50 + 4 * c]) << 16) | (uint32_t(record[51 + 4 * c]) << 24);
      uint64_t instance = worlds[1].root + 64 * uint64_t(offset);
      Record inst;
      if (!b.memory.read(instance, inst) || (inst[48] & 1)) continue;
      inst[48] |= 1;
      b.memory.write(instance, inst);
      patches.push_back({instance, 1});
    }
  }

  // Instance child in a BLAS root of context 2
  if (!worlds[2].image.blas_bases.empty() && b.memory.read(worlds[2].image.blas_bases[0], record)) {
    for (int c = 0; c < 4; c++) {
      if ((record[40 + c] & 3) == 0) continue;
      record[40 + c] = uint8_t((record[40 + c] & 0x1C) | 3);
      break;
    }
    b.memory.write(worlds[2].image.blas_bases[0], record);
    patches.push_back({worlds[2].image.blas_bases[0], 2});
  }
  for (const auto &patch : patches) {
    Memory one;
    b.memory.read(patch.first, record);
    one.write(patch.first, record);
    b.axi.load(one, 1u << patch.second);
  }

  b.global_reset(10);
  if (b.configure(context_setups(b, worlds, false))) {
    std::vector<uint32_t> tags[3];
    for (unsigned i = 0; i < scaled(720, 180); i++) {
      uint32_t ctx = i % 3;
      tags[ctx].push_back(b.send(i % kPorts, make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false), kMixed, i / 3));
    }
    b.wait_all_done();
    for (uint32_t c = 0; c < 3 && !b.dead(); c++) {
      unsigned errors = 0;
      for (uint32_t tag : tags[c]) errors += b.final_by_tag.count(tag) && b.final_by_tag[tag] == kBvhError;
      uint32_t state = 0, event = 0;
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_STATE), state);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_EVENT), event);
      printf("  context %u: %u of %zu rays BVH_ERROR\n", c, errors, tags[c].size());
      b.expect(errors > 0 && errors < tags[c].size(), "context " + std::to_string(c) + " had " +
                                                          std::to_string(errors) + " BVH_ERROR rays, expected some");
      b.expect(state == JRT_STATE_RUNNING && event == 0,
               "context " + std::to_string(c) + " left RUNNING or set an event after BVH_ERROR");
    }
    printf("  %" PRIu64 " cycles\n", b.cycle);
    b.check_quiet(true);
  }
  return b.finish();
}

// A context reset while its deep rays wait for staging blocks behind its own slow spill
// writes, beside a context that keeps spilling
int test_deepreset(uint64_t seed) {
  Bench b("top-deepreset", seed, g_argc, g_argv);
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1}};
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[0].weight = 15;
  setups[1].weight = 1;
  setups[1].cap = 1;
  if (b.configure(setups)) {
    b.axi.config.write_latency_min = 300;
    b.axi.config.write_latency_max = 400;
    b.axi.config.read_latency_max = 20;
    unsigned deep[2] = {}, sent[2] = {};
    for (unsigned i = 0; i < scaled(144, 48); i++) {
      uint32_t ctx = i % 3 == 0 ? 0 : 1;
      RayRequest ray = ray_from_below(b, ctx, 0);
      if (predict_ray(b, worlds[ctx], ctx, ray, kAcceptAll).max_depth > 8) deep[ctx]++;
      sent[ctx]++;
      b.send(i % kPorts, ray, kAcceptAll, i / 4);
    }
    b.expect(deep[1] == sent[1], "only " + std::to_string(deep[1]) + " of context 1's " + std::to_string(sent[1]) +
                                     " rays spill");

    // Context 1 may hold two blocks and writes one at a time, so its other deep rays wait
    b.run_until([&]() { return b.axi.stats.writes_by_ctx[1] >= 2; }, 20000, "context 1 to spill twice");
    b.run(200);
    unsigned open_before = b.open_rays();
    b.command(1, JRT_CMD_RESET);
    b.wait_state(1, JRT_STATE_DISABLED, 20000);
    uint32_t event = 0;
    b.apb_read(JRT_CTX_REG(1, JRT_CREG_EVENT), event);
    b.expect((event & JRT_EVENT_RESET_DONE) != 0, "RESET_DONE not set");
    b.wait_all_done();
    printf("  %u rays open at the reset, %u ABORTED, %u REJECTED, %" PRIu64 " and %" PRIu64 " spill writes, %" PRIu64
           " cycles\n",
           open_before, b.status_count[kAborted], b.status_count[kRejected], b.axi.stats.writes_by_ctx[0],
           b.axi.stats.writes_by_ctx[1], b.cycle);
    b.expect(b.status_count[kAborted] > 0, "the reset aborted no ray");

    // Context 1 runs again after its reset
    bool slverr = false;
    b.axi.config.write_latency_min = 1;
    b.axi.config.write_latency_max = 30;
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), event, slverr);
    b.command(1, JRT_CMD_ENABLE);
    for (unsigned i = 0; i < 4; i++) b.send(i % kPorts, ray_from_below(b, 1, 0), kAcceptAll, i);
    b.wait_all_done();
    b.check_quiet(false);
  }
  return b.finish();
}

// Every kind of dropped resume, with its count and RSM_MISMATCH event per named context
int test_resumedrop(uint64_t seed) {
  Bench b("top-resumedrop", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kSoup, 192, 0, false, true, 4}, kStandard[2], kStandard[2]};
  if (bring_up(b, worlds, specs, false)) {
    // Context 1 is disabled again, so it only ever appears in resumes
    b.command(1, JRT_CMD_DRAIN);
    b.wait_state(1, JRT_STATE_DISABLED, 5000);
    bool slverr = false;
    b.apb_write(JRT_CTX_REG(1, JRT_CREG_EVENT), 0xF, slverr);
    b.setup[1].active = false;

    b.abuse.duplicate_pct = 100;
    b.abuse.stale_pct = 100;
    b.abuse.wrong_tag_pct = 100;
    b.abuse.wrong_ctx_pct = 100;
    b.abuse.reserved_pct = 100;
    b.resume_delay_max = 2;
    for (unsigned i = 0; i < scaled(144, 48); i++) {
      uint32_t ctx = i % 3 == 2 ? 2 : 0;
      RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
      if (ctx == 0) ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      b.send(i % kPorts, ray, ctx == 0 ? kMixed : kAcceptAll, i);
    }

    // Unmatched words for a context that was never enabled
    const uint64_t unmatched[] = {0, (0x12345639ull << 32) | (3ull << 20) | 0x7F,
                                  (0xFFFFFFFFull << 32) | (0x3FFull << 22) | (1ull << 20) | 0xFF00};
    for (uint64_t word : unmatched) b.queue_bad_resume(word | (9ull << 16));
    b.wait_all_done(200000);
    b.abuse = ResumeAbuse();
    b.check_quiet(true);

    uint32_t drops[3] = {};
    for (uint32_t c : {0u, 1u, 2u, 9u}) {
      uint32_t event = 0, value = 0;
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_EVENT), event);
      b.apb_read(JRT_CTX_REG(c, JRT_CREG_RESUME_DROPS), value);
      if (c < 3) drops[c] = value;
      std::string who = "context " + std::to_string(c);
      bool named = b.drops_min[c] > 0;
      b.expect(((event & JRT_EVENT_RSM_MISMATCH) != 0) == named,
               who + " EVENT " + std::to_string(event) + " with " + std::to_string(b.drops_min[c]) + " drops expected");
      b.expect(value >= b.drops_min[c] && value <= b.drops_max[c],
               who + " RESUME_DROPS " + std::to_string(value) + ", expected " + std::to_string(b.drops_min[c]) +
                   " to " + std::to_string(b.drops_max[c]));
    }
    printf("  %u rays, %u ANYHIT, RESUME_DROPS %u %u %u, %" PRIu64 " cycles\n", b.checked_rays, b.anyhits_total,
           drops[0], drops[1], drops[2], b.cycle);
    b.expect(b.anyhits_total >= 8, "only " + std::to_string(b.anyhits_total) + " ANYHIT records");

    // The event clears on write-one, the count stays until a global reset
    b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), JRT_EVENT_RSM_MISMATCH, slverr);
    uint32_t event = 0, value = 0;
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_EVENT), event);
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_RESUME_DROPS), value);
    b.expect((event & JRT_EVENT_RSM_MISMATCH) == 0, "RSM_MISMATCH of context 0 did not clear");
    b.expect(value == drops[0], "RESUME_DROPS of context 0 changed when its event was cleared");
    b.command(0, JRT_CMD_RESET);
    b.wait_state(0, JRT_STATE_DISABLED, 20000);
    b.apb_read(JRT_CTX_REG(0, JRT_CREG_RESUME_DROPS), value);
    b.expect(value == drops[0], "RESUME_DROPS of context 0 changed at its context reset");
    b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), 0xF, slverr);
  }
  return b.finish();
}

// Context resets, an error and a drain at swept offsets into a burst, so that the
// stop meets rays on the box and leaf paths and rays parked or being resumed
int test_stopsweep(uint64_t seed) {
  Bench b("top-stopsweep", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kGrid, 0, 0, false, true, 4}, kStandard[0]};
  if (bring_up(b, worlds, specs, false)) {
    b.axi.config.read_latency_max = 40;
    b.resume_delay_max = 60;
    unsigned rounds = scaled(12, 7);
    unsigned aborted_by_reset = 0, aborted_in_drain = 0, parked_at_drain = 0;
    for (unsigned round = 0; round < rounds && !b.dead(); round++) {
      bool drain = round % 4 == 3;
      bool error = round == 4;
      for (unsigned i = 0; i < 40; i++) {
        uint32_t ctx = i % 4 == 3 ? 1 : 0;
        RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
        if (ctx == 0 && i % 4) ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
        b.send(i % kPorts, ray, kMixed, i / 4);
      }
      if (error) b.axi.error_on_read(0, 6, kRespSlvErr);

      // Every other round stops as soon as a ray is parked, the rest at a swept offset
      if (round % 2) {
        b.run_until([&]() { return b.parked_rays(0) > 0 || b.all_done(); }, 20000, "a parked ray");
      } else {
        b.run(30 + 47 * round);
      }
      unsigned aborted = b.status_count[kAborted];
      if (error) {
        b.wait_state(0, JRT_STATE_ERROR, 20000);
        b.command(0, JRT_CMD_RESET);
      } else if (drain) {
        parked_at_drain += b.parked_rays(0);
        b.command(0, JRT_CMD_DRAIN);
      } else {
        b.command(0, JRT_CMD_RESET);
      }
      b.wait_state(0, JRT_STATE_DISABLED, 50000);
      b.wait_all_done(100000);
      (drain ? aborted_in_drain : aborted_by_reset) += b.status_count[kAborted] - aborted;
      bool slverr = false;
      b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), 0xF, slverr);
      b.command(0, JRT_CMD_ENABLE);
    }
    printf("  %u rays, %u ANYHIT, %u ABORTED by resets, %u parked at drains, %u MEM_ERROR, %" PRIu64 " cycles\n",
           b.checked_rays, b.anyhits_total, aborted_by_reset, parked_at_drain, b.status_count[kMemError], b.cycle);
    b.expect(aborted_by_reset > 0, "no ray was aborted by a context reset");
    b.expect(aborted_in_drain == 0, "a drain aborted " + std::to_string(aborted_in_drain) + " rays");
    b.check_quiet(false);
  }
  return b.finish();
}

// Instances skipped by the ray's mask and one malformed instance beside instances that are entered
int test_instmask(uint64_t seed) {
  Bench b("top-instmask", seed, g_argc, g_argv);
  std::vector<World> worlds = load_worlds(b, {{SceneKind::kInstanced, 0, 0, false, false, 4}}, seed);
  World &w = worlds[0];

  // The last instance record under the root gets a BLAS base with bit 0 set
  Record record;
  uint64_t bad = 0;
  for (uint64_t address : w.image.node_addresses) {
    if (address < w.root || !b.memory.read(address, record)) continue;
    for (int c = 0; c < 4; c++) {
      if ((record[40 + c] & 3) != 3) continue;
      uint32_t offset = uint32_t(record[48 + 4 * c]) | (uint32_t(record[49 + 4 * c]) << 8) |
                        (uint32_t(record[50 + 4 * c]) << 16) | (uint32_t(record[51 + 4 * c]) << 24);
      bad = w.root + 64 * uint64_t(offset);
    }
  }
  if (bad && b.memory.read(bad, record)) {
    record[48] |= 1;
    b.memory.write(bad, record);
    Memory one;
    one.write(bad, record);
    b.axi.load(one, 1u);
  }
  b.expect(bad != 0, "no instance record to break");

  b.global_reset(10);
  if (b.configure(context_setups(b, worlds, false))) {
    const uint32_t masks[6] = {0xFF, 0x00, 0x01, 0x80, 0x7E, 0xFF};
    unsigned changed = 0, entered = 0, errors = 0;
    for (unsigned i = 0; i < lengthened(96, 384); i++) {
      RayRequest ray = make_ray(w, b.rng, Style::kRandom, 0, false);
      uint32_t mask = masks[i % 6];
      ray.beat1[1] = (ray.beat1[1] & ~(0xFFu << 16)) | (mask << 16);
      Prediction p = predict_ray(b, w, 0, ray, kAcceptAll);
      RayRequest open = ray;
      open.beat1[1] |= 0xFFu << 16;
      Prediction all = predict_ray(b, w, 0, open, kAcceptAll);
      if (!(p.final == all.final)) changed++;
      if (p.final.status == kBvhError) errors++;
      if (p.final.status == kHit && p.final.instance != 0xFFFFFFFFu) entered++;
      b.send(i % kPorts, ray, kAcceptAll, i / 2);
    }
    printf("  predicted: %u results changed by the mask, %u BVH_ERROR, %u hits in an instance\n", changed, errors,
           entered);
    b.expect(changed > 0 && errors > 0 && entered > 0, "the rays do not skip, break and enter instances together");
    b.wait_all_done();
    printf("  %u rays, %u BVH_ERROR, %u HIT, %" PRIu64 " cycles\n", b.checked_rays, b.status_count[kBvhError],
           b.status_count[kHit], b.cycle);
    b.check_quiet(true);
  }
  return b.finish();
}

// A cap of zero while deep rays hold staged spills, raised again in one round and
// followed by a context reset in the other
int test_capzero(uint64_t seed) {
  Bench b("top-capzero", seed, g_argc, g_argv);
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1}, kStandard[2]};
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  if (b.configure(context_setups(b, worlds, false))) {
    b.axi.config.write_latency_min = 40;
    b.axi.config.write_latency_max = 80;
    b.axi.config.read_latency_max = 20;
    for (unsigned round = 0; round < scaled(6, 2) && !b.dead(); round++) {
      std::vector<uint32_t> others;
      uint64_t writes = b.axi.stats.writes_by_ctx[0];
      for (unsigned i = 0; i < 32; i++) {
        if (i % 4 == 3) {
          others.push_back(b.send(i % kPorts, make_ray(worlds[1], b.rng, Style::kRandom, 1, false), kAcceptAll, i));
        } else {
          b.send(i % kPorts, ray_from_below(b, 0, 0), kAcceptAll, i / 4);
        }
      }
      b.run_until([&]() { return b.axi.stats.writes_by_ctx[0] >= writes + 1; }, 20000, "context 0 to spill");
      bool slverr = false;
      b.apb_write(JRT_CTX_REG(0, JRT_CREG_AXICAP), 0, slverr);
      b.expect(!slverr, "AXICAP of zero refused");

      // Context 1 finishes while context 0 is held for longer than the age counters reach
      uint64_t held_from = b.cycle;
      b.run_until([&]() {
        for (uint32_t tag : others) {
          if (!b.final_by_tag.count(tag)) return false;
        }
        return true;
      }, 20000, "context 1's rays");
      b.run(held_from + 2400 > b.cycle ? held_from + 2400 - b.cycle : 1);
      uint32_t outstanding = 0;
      b.apb_read(JRT_OCC_REG(0, JRT_OCC_AXI_OUTSTANDING), outstanding);
      b.expect(outstanding == 0, "context 0 has " + std::to_string(outstanding) + " transactions at a cap of zero");
      b.expect(b.open_rays() > 0, "no ray of context 0 was held by the cap of zero");
      printf("  round %u: %u rays held %" PRIu64 " cycles at a cap of zero\n", round, b.open_rays(),
             b.cycle - held_from);

      if (round % 2 == 0) {
        b.apb_write(JRT_CTX_REG(0, JRT_CREG_AXICAP), 2, slverr);
      } else {
        unsigned aborted = b.status_count[kAborted];
        b.command(0, JRT_CMD_RESET);
        b.wait_state(0, JRT_STATE_DISABLED, 20000);
        b.wait_all_done(50000);
        b.expect(b.status_count[kAborted] > aborted, "the reset at a cap of zero aborted no ray");
        b.apb_write(JRT_CTX_REG(0, JRT_CREG_EVENT), 0xF, slverr);
        b.apb_write(JRT_CTX_REG(0, JRT_CREG_AXICAP), 2, slverr);
        b.command(0, JRT_CMD_ENABLE);
        for (unsigned i = 0; i < 4; i++) b.send(i, ray_from_below(b, 0, 0), kAcceptAll, i);
      }
      b.wait_all_done(100000);
    }
    printf("  %u rays, %u ABORTED, %" PRIu64 " spill writes, %" PRIu64 " cycles\n", b.checked_rays,
           b.status_count[kAborted], b.axi.stats.writes_by_ctx[0], b.cycle);
    b.check_quiet(false);
  }
  return b.finish();
}

// A dense burst of instanced rays beside world rays, with quick resumes, so that
// setup, instance and leaf queues fill and resumes meet finishes
int test_instburst(uint64_t seed) {
  Bench b("top-instburst", seed, g_argc, g_argv);
  std::vector<World> worlds;
  std::vector<SceneSpec> specs = {{SceneKind::kInstanced, 0, 0, false, true, 4}, kStandard[0], kStandard[2]};
  if (bring_up(b, worlds, specs, false)) {
    b.gap_max = 0;
    b.resume_delay_max = 1;
    for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
    unsigned count = scaled(480, 240);
    for (unsigned i = 0; i < count; i++) {
      uint32_t ctx = i % 4 == 3 ? 1 + (i / 4) % 2 : 0;
      RayRequest ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
      if (i % 3 == 0) ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
      b.send(i % kPorts, ray, kMixed, i / 16);
    }
    b.wait_all_done();
    printf("  %u rays, %u ANYHIT, %u RETRY, %" PRIu64 " cycles\n", b.checked_rays, b.anyhits_total,
           b.status_count[kRetry], b.cycle);
    b.expect(b.anyhits_total > 0, "no ANYHIT in the burst");
    b.check_quiet(true);
  }
  return b.finish();
}

// One figure of a checker's end-of-run line, for example "max=" of "wait-check: deep "
bool checker_figure(const std::string &text, const std::string &line, const std::string &key, uint64_t &value) {
  size_t at = text.find(line);
  if (at == std::string::npos) return false;
  size_t end = text.find('\n', at);
  std::string found = text.substr(at, end == std::string::npos ? std::string::npos : end - at);
  size_t place = found.find(key);
  if (place == std::string::npos) return false;
  value = strtoull(found.c_str() + place + key.size(), nullptr, 10);
  return true;
}

constexpr uint64_t kWaitBound = 511;

// Ends the simulation and judges the checkers' figures: no wait violation, commit's
// divide list within the bound, and the named wait line with at least the given issues.
// The tests that call this run with the stated bounds on, so the checkers assert as
// well, and a missing line fails because that wait was not judged.
void judge_waits(Bench &b, const std::string &line, uint64_t min_issued) {
  std::string text = b.end_simulation();
  uint64_t violations = 0, finish = 0, anyhit = 0, length = 0;
  if (!checker_figure(text, "wait-check: violations=", "violations=", violations)) {
    b.fail("the wait checker printed no violation count, so no wait was judged");
  } else {
    b.expect(violations == 0, "the wait checker counted " + std::to_string(violations) + " waits past the bound");
  }
  if (!checker_figure(text, "commit-list:", "finish max=", finish) ||
      !checker_figure(text, "commit-list:", "anyhit max=", anyhit)) {
    b.fail("no commit-list line, so commit's divide list was not judged");
  } else {
    checker_figure(text, "commit-list:", "length max=", length);
    b.expect(finish <= kWaitBound, "a finish waited " + std::to_string(finish) + " cycles on commit's divide list (" +
                                       std::to_string(length) + " jobs at most), bound 511");
    b.expect(anyhit <= kWaitBound, "an any-hit job waited " + std::to_string(anyhit) +
                                       " cycles on commit's divide list (" + std::to_string(length) +
                                       " jobs at most), bound 511");
  }
  if (line.empty()) return;
  uint64_t largest = 0, issued = 0;
  if (!checker_figure(text, line, "max=", largest) || !checker_figure(text, line, "issued=", issued)) {
    b.fail("the wait checker printed no '" + line + "' line");
    return;
  }
  b.expect(issued >= min_issued, "the wait checker counted " + std::to_string(issued) + " issues on '" + line +
                                     "', expected at least " + std::to_string(min_issued));
  b.expect(largest <= kWaitBound, "'" + line + "' waited " + std::to_string(largest) + " cycles, bound 511");
}

// Counts the transactions of a context once a cap of zero has had 64 cycles to act
struct CapWatch {
  uint64_t from = ~0ull;
  uint64_t issued = 0;
  uint64_t late = ~0ull;
  void step(Bench &b, uint32_t ctx) {
    if (from == ~0ull) return;
    uint64_t total = b.axi.stats.reads_by_ctx[ctx] + b.axi.stats.writes_by_ctx[ctx];
    if (b.cycle <= from + 64) issued = total;
    if (total != issued && late == ~0ull) late = b.cycle;
  }
};

// One context at an AXI cap of zero holds its staged spill blocks while another context's
// deep rays keep spilling beside it, once with the held context at weight 1 and once at
// weight 15. The deep rays of the other context must be counted by the wait checker and
// stay within the bound (RV11).
int test_capzero_deep(uint64_t seed) {
  Bench b("top-capzero-deep", seed, g_argc, g_argv);
  printf("top-capzero-deep: seed %" PRIu64 "\n", seed);
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1}};
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[0].cap = 4;
  setups[1].cap = 8;
  uint64_t deep_writes = 0;
  if (b.configure(setups)) {
    b.axi.config.write_latency_min = 40;
    b.axi.config.write_latency_max = 160;
    b.axi.config.read_latency_max = 20;
    bool slverr = false;
    for (unsigned round = 0; round < lengthened(2, 6) && !b.dead(); round++) {
      const uint32_t held = round % 2, deep = 1 - held;
      const uint32_t held_weight = (round + round / 2) % 2 ? 15 : 1;
      b.apb_write(JRT_CTX_REG(held, JRT_CREG_WEIGHT), held_weight, slverr);
      b.expect(!slverr, "WEIGHT write refused");
      b.apb_write(JRT_CTX_REG(deep, JRT_CREG_WEIGHT), 16 - held_weight, slverr);
      b.expect(!slverr, "WEIGHT write refused");
      b.setup[held].weight = held_weight;
      b.setup[deep].weight = 16 - held_weight;

      // The held context spills, then its cap drops to zero with its blocks staged
      std::vector<uint32_t> held_tags, deep_tags;
      uint64_t writes = b.axi.stats.writes_by_ctx[held];
      for (unsigned i = 0; i < 64; i++) {
        held_tags.push_back(b.send(i % kPorts, ray_from_below(b, held, 0), kAcceptAll, i / 4));
      }
      b.run_until([&]() { return b.axi.stats.writes_by_ctx[held] >= writes + 2; }, 20000, "the held context to spill");
      b.run(150);
      b.apb_write(JRT_CTX_REG(held, JRT_CREG_AXICAP), 0, slverr);
      b.expect(!slverr, "AXICAP of zero refused");
      CapWatch watch;
      watch.from = b.cycle;
      b.on_cycle = [&]() { watch.step(b, held); };

      // Deep rays of the other context, spread over the hold
      uint64_t deep_before = b.axi.stats.writes_by_ctx[deep];
      unsigned count = 160;
      for (unsigned i = 0; i < count; i++) {
        deep_tags.push_back(b.send(i % kPorts, ray_from_below(b, deep, 0), kAcceptAll, 8 * i));
      }
      uint64_t hold_start = b.cycle;
      printf("  round %u: cap of context %u at zero from cycle %" PRIu64 "\n", round, held, hold_start);
      b.run_until([&]() {
        for (uint32_t tag : deep_tags) {
          if (!b.final_by_tag.count(tag)) return false;
        }
        return true;
      }, 200000, "the deep context's rays");
      unsigned held_open = 0;
      for (uint32_t tag : held_tags) held_open += b.final_by_tag.count(tag) ? 0 : 1;
      uint32_t outstanding = 0;
      b.apb_read(JRT_OCC_REG(held, JRT_OCC_AXI_OUTSTANDING), outstanding);
      b.expect(outstanding == 0, "context " + std::to_string(held) + " has " + std::to_string(outstanding) +
                                     " transactions at a cap of zero");
      b.expect(held_open > 0, "no ray of context " + std::to_string(held) + " was held by its cap of zero");
      b.expect(watch.late == ~0ull, "context " + std::to_string(held) + " issued a transaction at cycle " +
                                        std::to_string(watch.late) + " with a cap of zero");
      deep_writes += b.axi.stats.writes_by_ctx[deep] - deep_before;
      printf("  round %u: context %u at weight %u and cap 0 holds %u rays for %" PRIu64
             " cycles, context %u at weight %u finished %u deep rays with %" PRIu64 " spill writes\n",
             round, held, held_weight, held_open, b.cycle - hold_start, deep, 16 - held_weight, count,
             b.axi.stats.writes_by_ctx[deep] - deep_before);
      b.expect(b.axi.stats.writes_by_ctx[deep] > deep_before, "the deep context did not spill");

      // The cap comes back and the held rays finish
      b.on_cycle = nullptr;
      b.apb_write(JRT_CTX_REG(held, JRT_CREG_AXICAP), setups[held].cap, slverr);
      uint64_t raised = b.cycle;
      b.wait_all_done(200000);
      printf("  round %u: cap of context %u raised at cycle %" PRIu64 ", every ray done at cycle %" PRIu64 "\n", round,
             held, raised, b.cycle);
    }
    printf("  %u rays, %" PRIu64 " spill writes of the deep contexts while the other was held, %" PRIu64 " cycles\n",
           b.checked_rays, deep_writes, b.cycle);
    b.check_quiet(true);
  }
  judge_waits(b, "wait-check: deep ", deep_writes);
  return b.finish();
}

// Context A (weight 15) writes slowly and fills the staging pool beside context B
// (weight 1), and then context C is enabled at weight 15. C's share grows only from
// free blocks, so its first deep rays wait on A's writes, a wait on memory of the mode
// change. Every other wait must stay within the bound (RV13).
int test_enable_share(uint64_t seed) {
  Bench b("top-enable-share", seed, g_argc, g_argv);
  printf("top-enable-share: seed %" PRIu64 "\n", seed);
  const uint32_t a = 0, bctx = 1, c = 2;
  std::vector<SceneSpec> specs = {{SceneKind::kDeep, 0, 40, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1},
                                  {SceneKind::kDeep, 0, 40, true, false, 1}};
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  setups[a].weight = 15;
  setups[bctx].weight = 1;
  setups[c].weight = 15;
  setups[a].cap = 4;
  setups[bctx].cap = 6;
  setups[c].cap = 6;
  if (b.configure(setups)) {
    bool slverr = false;
    b.command(c, JRT_CMD_DRAIN);
    b.wait_state(c, JRT_STATE_DISABLED, 5000);
    b.apb_write(JRT_CTX_REG(c, JRT_CREG_EVENT), 0xF, slverr);
    b.axi.config.write_latency_min = 10;
    b.axi.config.write_latency_max = 60;
    b.axi.config.read_latency_max = 20;
    b.axi.config.write_delay_by_ctx[a] = lengthened(600, 1000);

    // A fills its share and its loans with staged blocks behind its slow writes
    unsigned a_count = 40, b_count = lengthened(160, 320), c_count = lengthened(96, 192);
    // Each context has ports of its own, so B's refused rays never hold A's back
    for (unsigned i = 0; i < a_count; i++) b.send(i % 2, ray_from_below(b, a, 0), kAcceptAll, i / 2);
    for (unsigned i = 0; i < b_count; i++) b.send(2, ray_from_below(b, bctx, 0), kAcceptAll, 16 * i);
    b.run_until([&]() { return b.axi.stats.writes_by_ctx[a] >= 2; }, 20000, "context A to spill");
    b.run(1500);
    unsigned a_open = b.accepted(a);
    uint64_t a_writes = b.axi.stats.writes_by_ctx[a];
    unsigned a_open_writes = b.axi.open_spill_writes(a);
    b.expect(a_open_writes > 0, "context A has no spill write open, so its writes are not slow");
    b.expect(a_open > 0, "context A holds no ray at the enable");

    // C is enabled while the pool is full
    b.command(c, JRT_CMD_ENABLE);
    uint64_t enabled = b.cycle;
    std::vector<uint32_t> c_tags;
    for (unsigned i = 0; i < c_count; i++) c_tags.push_back(b.send(3, ray_from_below(b, c, 0), kAcceptAll, i / 2));
    uint64_t c_first_write = 0;
    b.on_cycle = [&]() {
      if (!c_first_write && b.axi.stats.writes_by_ctx[c] > 0) c_first_write = b.cycle;
    };
    b.run_until([&]() {
      for (uint32_t tag : c_tags) {
        if (!b.final_by_tag.count(tag)) return false;
      }
      return true;
    }, 400000, "context C's rays");
    uint64_t c_done = b.cycle;
    b.on_cycle = nullptr;
    b.wait_all_done(400000);
    printf("  at the enable (cycle %" PRIu64 ") A held %u rays with %" PRIu64 " writes done and %u open; C's first "
           "spill write came %" PRIu64 " cycles later and its %u rays finished after %" PRIu64 " cycles\n",
           enabled, a_open, a_writes, a_open_writes, c_first_write ? c_first_write - enabled : 0,
           c_count, c_done - enabled);
    printf("  %u rays, spill writes A %" PRIu64 " B %" PRIu64 " C %" PRIu64 ", %" PRIu64 " cycles\n", b.checked_rays,
           b.axi.stats.writes_by_ctx[a], b.axi.stats.writes_by_ctx[bctx], b.axi.stats.writes_by_ctx[c], b.cycle);
    b.expect(b.axi.stats.writes_by_ctx[c] > 0, "context C never spilled");
    b.check_quiet(true);
  }
  judge_waits(b, "wait-check: deep ", 1);
  return b.finish();
}

// Every held slot parks and all of them are resumed at once. Every hit is non-opaque
// and enough rays are sent to hold all 224 slots, the resumes are held back until every
// held slot is parked, and then 224 resumes go in on consecutive cycles. The wait
// checker times each resumed ray from its match against the bound.
int test_resume_all(uint64_t seed) {
  Bench b("top-resume-all", seed, g_argc, g_argv);
  printf("top-resume-all: seed %" PRIu64 "\n", seed);
  std::vector<SceneSpec> specs(4, {SceneKind::kSoup, 192, 0, false, true, 4});
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  // Slot limits of 23, 67, 45 and 89 (221 slots shared at W = 10), which add up to 224
  const uint32_t weights[4] = {1, 3, 2, 4};
  uint32_t limits[4];
  for (unsigned c = 0; c < 4; c++) {
    setups[c].weight = weights[c];
    limits[c] = (221 * weights[c] + 9) / 10;
  }
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.max_retries = 100000;
  uint64_t released = 0;
  if (b.configure(setups)) {
    b.axi.config.read_latency_max = 30;
    const uint32_t policies[2] = {kIgnoreAll, kMixed};
    for (unsigned round = 0; round < lengthened(2, 4) && !b.dead(); round++) {
      b.resume_hold_until = ~0ull;
      // Each context gets 16 rays more than its weighted limit
      unsigned sent = 0;
      for (unsigned i = 0; i < limits[3] + 16; i++) {
        for (uint32_t ctx = 0; ctx < 4; ctx++) {
          if (i >= limits[ctx] + 16) continue;
          RayRequest ray;
          do {
            ray = make_ray(worlds[ctx], b.rng, Style::kRandom, ctx, false);
            ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
          } while (predict_ray(b, worlds[ctx], ctx, ray, kIgnoreAll).anyhits.empty());
          b.send(sent % kPorts, ray, policies[round % 2], sent / 8);
          sent++;
        }
      }
      auto parked = [&]() {
        unsigned total = 0;
        for (uint32_t c = 0; c < 4; c++) total += b.parked_rays(c);
        return total;
      };
      bool full = b.run_until([&]() { return parked() >= 224; }, 100000, "every held slot to park");
      uint32_t free_slots = 0;
      b.apb_read(JRT_REG_FREE_SLOTS, free_slots);
      printf("  round %u: %u rays parked at cycle %" PRIu64 ", FREE_SLOTS %u\n", round, parked(), b.cycle, free_slots);
      b.expect(full && parked() == 224, "round " + std::to_string(round) + ": " + std::to_string(parked()) +
                                           " rays parked, expected all 224 held slots");
      b.expect(free_slots == 32, "FREE_SLOTS " + std::to_string(free_slots) + " with every held slot parked");

      // Every resume goes in at once, one per cycle
      b.resume_hold_until = 0;
      b.resume_delay_max = 4;
      released += parked();
      b.wait_all_done(400000);
    }
    printf("  %u rays, %u ANYHIT, %" PRIu64 " resumes released at once, %" PRIu64 " RETRY, %" PRIu64 " cycles\n",
           b.checked_rays, b.anyhits_total, released, b.retries_total, b.cycle);
    b.check_quiet(true);
  }
  judge_waits(b, "wait-check: resumed ", released);
  return b.finish();
}

// One result port is held not ready for 5,000 cycles while the other three ports keep
// sending and finishing rays as saturated cores, each port with a context of its own at
// weights 15, 15, 15 and 1. Commit's divide list is judged against the bound, the other
// ports must finish rays in every 1,000 cycles of the stall, and the stalled port's
// results must all arrive once it takes results again.
int test_result_stall(uint64_t seed) {
  Bench b("top-result-stall", seed, g_argc, g_argv);
  printf("top-result-stall: seed %" PRIu64 "\n", seed);
  std::vector<SceneSpec> specs(4, {SceneKind::kSoup, 96, 0, false, true, 2});
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  const uint32_t weights[4] = {15, 15, 15, 1};
  for (unsigned c = 0; c < 4; c++) setups[c].weight = weights[c];
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.max_retries = 1000000000u;
  const uint64_t stall = 5000;
  if (b.configure(setups)) {
    b.axi.config.read_latency_max = 40;
    b.saturated = true;
    bool feeding = true;
    const uint32_t flag_sets[4] = {0, JRT_RAY_TERMINATE, JRT_RAY_FORCE_NON_OPAQUE, 0};
    b.on_cycle = [&]() {
      for (uint32_t p = 0; p < kPorts && feeding; p++) {
        while (b.waiting(p, p) < 4 && !b.dead()) {
          RayRequest ray = make_ray(worlds[p], b.rng, Style::kRandom, p, false);
          uint32_t flags = flag_sets[b.rng.below(4)];
          if (flags) ray.beat1[1] |= flags << 8;
          b.send(p, ray, flags == JRT_RAY_FORCE_NON_OPAQUE ? kMixed : kAcceptAll);
        }
      }
    };
    for (unsigned round = 0; round < lengthened(2, 4) && !b.dead(); round++) {
      const uint32_t stalled = round % 2 ? 3 : 1;
      b.run(3000);
      unsigned before[kPorts], during[kPorts] = {}, quiet[kPorts] = {};
      uint64_t start = b.cycle;
      b.sink_stall_until[stalled] = start + stall;
      for (uint64_t part = 0; part < stall / 1000; part++) {
        for (unsigned p = 0; p < kPorts; p++) before[p] = b.results_by_port[p];
        b.run(1000);
        for (unsigned p = 0; p < kPorts; p++) {
          during[p] += b.results_by_port[p] - before[p];
          if (b.results_by_port[p] == before[p]) quiet[p]++;
        }
      }
      printf("  round %u: port %u (context %u, weight %u) stalled from cycle %" PRIu64
             ", final results during the stall on ports 0 to 3: %u %u %u %u\n",
             round, stalled, stalled, weights[stalled], start, during[0], during[1], during[2], during[3]);
      b.expect(during[stalled] == 0, "the stalled port took " + std::to_string(during[stalled]) + " results");
      for (unsigned p = 0; p < kPorts; p++) {
        if (p == stalled) continue;
        b.expect(quiet[p] == 0, "port " + std::to_string(p) + " finished no ray in " + std::to_string(quiet[p]) +
                                    " of the five 1,000-cycle parts of port " + std::to_string(stalled) + "'s stall");
      }
      b.expect(b.open_on_port(stalled) > 0, "the stalled port had nothing pending");
      b.run(2000);
    }
    feeding = false;
    b.on_cycle = nullptr;
    b.wait_all_done(400000);
    printf("  %u rays, %u ANYHIT, %" PRIu64 " RETRY, %" PRIu64 " AXI reads, %" PRIu64 " cycles\n", b.checked_rays,
           b.anyhits_total, b.retries_total, b.axi.stats.reads, b.cycle);
    b.check_quiet(true);
  }
  judge_waits(b, "", 0);
  return b.finish();
}

// Resumes with a guessed handle, the next park sequence of a slot, sent from the match
// of a ray's first resume until its second ANYHIT record reaches the port. Until that
// record has left commit the ray is not parked, so each guess is dropped as a mismatch
// and the ray goes on as the real resumes say. The first phase runs beside one busy
// port, the second beside three, which keeps commit's divide list long (RV15).
int test_guessed_resume(uint64_t seed) {
  Bench b("top-guessed-resume", seed, g_argc, g_argv);
  printf("top-guessed-resume: seed %" PRIu64 "\n", seed);
  std::vector<SceneSpec> specs(4, {SceneKind::kSoup, 96, 0, false, true, 2});
  std::vector<World> worlds = load_worlds(b, specs, seed);
  b.global_reset(10);
  std::vector<ContextSetup> setups = context_setups(b, worlds, false);
  const uint32_t weights[4] = {1, 15, 15, 15};
  for (unsigned c = 0; c < 4; c++) setups[c].weight = weights[c];
  struct Target {
    uint32_t slot = 0, sequence = 0;
    unsigned records = 0;
    bool guessing = false;
    uint64_t resumed = 0, second = 0, last_guess = 0;
    unsigned queued = 0;
    std::vector<uint64_t> taken;
  };
  std::map<uint32_t, Target> targets;
  if (b.configure(setups)) {
    b.axi.config.read_latency_max = 30;
    b.resume_delay_max = 8;
    b.saturated = true;
    b.gap_max = 0;
    b.max_retries = 1000000000u;
    for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;

    // Saturated cores of hitting rays on the busy ports, and rays of context 0 on port 0
    // that park at least twice when every candidate is ignored, four open at a time
    unsigned target_count = 0, targets_open = 0, busy_ports = 0;
    const uint32_t flag_sets[4] = {0, JRT_RAY_TERMINATE, JRT_RAY_FORCE_NON_OPAQUE, JRT_RAY_TERMINATE};
    b.on_cycle = [&]() {
      for (uint32_t p = 1; p <= busy_ports && targets.size() < target_count; p++) {
        while (b.waiting(p, p) < 4 && !b.dead()) {
          RayRequest ray = make_ray(worlds[p], b.rng, Style::kRandom, p, false);
          uint32_t flags = flag_sets[b.rng.below(4)];
          if (flags) ray.beat1[1] |= flags << 8;
          b.send(p, ray, flags == JRT_RAY_FORCE_NON_OPAQUE ? kMixed : kAcceptAll);
        }
      }
      while (targets_open < 4 && targets.size() < target_count && !b.dead()) {
        RayRequest ray = make_ray(worlds[0], b.rng, Style::kRandom, 0, false);
        ray.beat1[1] |= JRT_RAY_FORCE_NON_OPAQUE << 8;
        if (predict_ray(b, worlds[0], 0, ray, kIgnoreAll).anyhits.size() < 2) continue;
        targets[b.send(0, ray, kIgnoreAll)] = Target();
        targets_open++;
      }
      for (auto &entry : targets) {
        Target &t = entry.second;
        if (!t.guessing || t.queued >= 256 || b.cycle < t.last_guess + 8) continue;
        uint64_t handle = t.slot | (uint64_t((t.sequence + 1) & 0xFF) << 8);
        b.queue_bad_resume(handle | (uint64_t(JRT_DECISION_IGNORE) << 20) | (uint64_t(entry.first) << 32));
        t.last_guess = b.cycle;
        t.queued++;
      }
    };
    b.on_result_beat0 = [&](uint32_t, const uint32_t beat0[4]) {
      auto found = targets.find(beat0[0]);
      if (found == targets.end() || (beat0[1] & 15) != kAnyHit) return;
      Target &t = found->second;
      if (++t.records == 1) {
        t.slot = (beat0[1] >> 16) & 0xFF;
        t.sequence = beat0[1] >> 24;
      } else if (t.records == 2) {
        t.second = b.cycle;
        t.guessing = false;
      }
    };
    b.on_resume_taken = [&](uint64_t word, bool real) {
      auto found = targets.find(uint32_t(word >> 32));
      if (found == targets.end()) return;
      Target &t = found->second;
      if (real && t.records == 1 && !t.resumed) {
        t.resumed = b.cycle;
        t.guessing = true;
      } else if (!real) {
        t.taken.push_back(b.cycle);
      }
    };
    b.on_final = [&](uint32_t tag, uint32_t status, uint64_t) {
      auto found = targets.find(tag);
      if (found == targets.end() || status == kRetry) return;
      found->second.guessing = false;
      targets_open--;
    };

    for (unsigned phase = 0; phase < 2 && !b.dead(); phase++) {
      busy_ports = phase == 0 ? 1 : 3;
      target_count += lengthened(24, 80);
      b.run(2000);
      b.run_until([&]() { return targets.size() == target_count; }, 400000, "the target rays to be sent");
      b.wait_all_done(1000000);

      // The ports cannot show when the second park happened. A guess taken in the 64
      // cycles before the second record reached its idle port, and at least 8 cycles
      // before it, most likely met the ray's job inside commit.
      unsigned guesses = 0, near = 0, twice = 0;
      std::vector<uint64_t> spans;
      for (const auto &entry : targets) {
        const Target &t = entry.second;
        guesses += unsigned(t.taken.size());
        if (t.records < 2) continue;
        twice++;
        spans.push_back(t.second - t.resumed);
        for (uint64_t at : t.taken) near += at + 64 >= t.second && at + 8 < t.second ? 1 : 0;
      }
      std::sort(spans.begin(), spans.end());
      printf("  phase %u, %u busy ports: %zu target rays, %u parked twice, %u guessed resumes taken, %u of them 8 "
             "to 64 cycles before the second ANYHIT record, median %" PRIu64 " cycles from the first resume to that "
             "record, %u rays, %" PRIu64 " cycles\n",
             phase, busy_ports, targets.size(), twice, guesses, near, spans.empty() ? 0 : spans[spans.size() / 2],
             b.checked_rays, b.cycle);
      b.expect(twice > 0, "no target ray parked a second time");
      b.expect(near > 0, "no guessed resume was taken in the 64 cycles before a second ANYHIT record");

      // RESUME_DROPS of context 0 must count every guess, whichever of a park's guesses
      // and real resume matched
      uint32_t event = 0;
      b.apb_read(JRT_CTX_REG(0, JRT_CREG_EVENT), event);
      b.expect((event & JRT_EVENT_RSM_MISMATCH) != 0, "RSM_MISMATCH of context 0 not set by the guessed resumes");
      b.check_quiet(true);
    }
    b.on_cycle = nullptr;
    b.on_result_beat0 = nullptr;
    b.on_resume_taken = nullptr;
    b.on_final = nullptr;
    printf("  %u rays, %u ANYHIT, %" PRIu64 " cycles\n", b.checked_rays, b.anyhits_total, b.cycle);
  }
  judge_waits(b, "", 0);
  return b.finish();
}

// A test listed as known failing runs only under its own target, so it does not hide the others
struct Test {
  const char *name;
  int (*run)(uint64_t);
  uint64_t seed;
  bool in_all = true;
};

const Test kTests[] = {
    {"random", test_random, 11},         {"watertight", test_watertight, 12},
    {"axis", test_axis, 13},             {"origins", test_origins, 14},
    {"admission", test_admission, 15},   {"backpressure", test_backpressure, 16},
    {"errors", test_errors, 17},         {"reset", test_reset, 18},
    {"registers", test_registers, 19},   {"drain", test_drain, 20},
    {"resume", test_resume, 21},         {"stack", test_stack, 22, false},
    {"stack-brief", test_stack_brief, 22, false},
    {"capreset", test_capreset, 23, false},
    {"deepshare", test_deepshare, 24, false},
    {"counters", test_counters, 25},
    {"overflow", test_overflow, 26},     {"spillwait", test_spillwait, 27},
    {"spill-backpressure", [](uint64_t s) { return jrt_spill_test("spill-backpressure", s, g_argc, g_argv); }, 51, false},
    {"spill-backpressure-two", [](uint64_t s) { return jrt_spill_test("spill-backpressure-two", s, g_argc, g_argv); }, 52, false},
    {"spill-order", [](uint64_t s) { return jrt_spill_test("spill-order", s, g_argc, g_argv); }, 53, false},
    {"fill-turn", [](uint64_t s) { return jrt_spill_test("fill-turn", s, g_argc, g_argv); }, 54, false},
    {"drainpark", test_drainpark, 28},   {"slverr", test_slverr, 29},
    {"bvherror", test_bvherror, 30},     {"deepreset", test_deepreset, 31},
    {"resumedrop", test_resumedrop, 32}, {"stopsweep", test_stopsweep, 33},
    {"instmask", test_instmask, 34, false},
    {"capzero", test_capzero, 35},
    {"instburst", test_instburst, 36},
    {"outstanding", test_outstanding, 37, false},
    {"drainweight", test_drainweight, 38, false},
    {"capzero-deep", test_capzero_deep, 39, false},
    {"enable-share", test_enable_share, 40, false},
    {"resume-all", test_resume_all, 41, false},
    {"result-stall", test_result_stall, 42, false},
    {"guessed-resume", test_guessed_resume, 43, false},
    {"resume-burst", test_resume_burst, 44, false},
    {"staging-one", [](uint64_t seed) { return jrt_deep_test("staging-one", seed, g_argc, g_argv); }, 3, false},
    {"staging-twelve", [](uint64_t seed) { return jrt_deep_test("staging-twelve", seed, g_argc, g_argv); }, 2, false},
    {"landing-gap", [](uint64_t seed) { return jrt_deep_test("landing-gap", seed, g_argc, g_argv); }, 5, false},
};

}  // namespace

int jrt_top_tests_main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::string which = "all";
  uint64_t seed = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) which = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+short") g_short = true;
    if (arg == "+long") g_long = true;
  }

  int passed = 0, failed = 0;
  bool known = false;
  for (const auto &t : kTests) {
    if (which != "all" && which != t.name) continue;
    if (which == "all" && !t.in_all) continue;
    known = true;
    int rc = t.run(seed ? seed : t.seed);
    (rc == 0 ? passed : failed)++;
  }
  if (!known) {
    printf("unknown test %s\n", which.c_str());
    return 2;
  }
  if (which == "all") printf("top: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
