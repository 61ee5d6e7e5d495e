// Top-level tests of the spilled stack blocks: their data and their order at the write port
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

constexpr unsigned kChainNodes = 30;
constexpr unsigned kLeaves = 3 * kChainNodes + 1;
constexpr double kNearZ = 1000.0;
constexpr double kFarZ = 2500.0;

uint64_t chain_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

void store32(Record &record, unsigned at, uint32_t value) {
  for (unsigned i = 0; i < 4; i++) record[at + i] = uint8_t(value >> (8 * i));
}

struct Bounds {
  double lo[3] = {INFINITY, INFINITY, INFINITY};
  double hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  void grow(const Bounds &other) {
    for (int a = 0; a < 3; a++) {
      lo[a] = std::min(lo[a], other.lo[a]);
      hi[a] = std::max(hi[a], other.hi[a]);
    }
  }
};

// Every node uses one frame: x and y from -48 in steps of 0.5, z from 992 in steps of 8
const double kFrameOrigin[3] = {-48.0, -48.0, 992.0};
const int kFrameExponent[3] = {-1, -1, 3};

void quantize(const Bounds &box, uint8_t qlo[3], uint8_t qhi[3]) {
  for (int a = 0; a < 3; a++) {
    double step = std::ldexp(1.0, kFrameExponent[a]);
    double low = std::floor((box.lo[a] - kFrameOrigin[a]) / step);
    double high = std::ceil((box.hi[a] - kFrameOrigin[a]) / step);
    qlo[a] = uint8_t(std::max(0.0, std::min(255.0, low)));
    qhi[a] = uint8_t(std::max(0.0, std::min(255.0, high)));
  }
}

// A chain of 30 nodes along z. Node i holds node i + 1 as child 0 and the three
// farthest leaves that are left, and the last node holds the four nearest leaves,
// so a ray going up +z pushes three entries at every node. Leaves have one to three
// wide opaque triangles between z 1,000 and 2,500.
Memory spill_chain(uint64_t base, Random &rng) {
  Memory memory;
  std::vector<Bounds> leaf_box(kLeaves);
  std::vector<unsigned> leaf_first(kLeaves), leaf_count(kLeaves);

  // Triangles, nearest leaf first
  uint32_t offset = kChainNodes;
  for (unsigned j = 0; j < kLeaves; j++) {
    leaf_first[j] = offset;
    leaf_count[j] = 1 + rng.below(3);
    double z = kNearZ + (kFarZ - kNearZ) * j / (kLeaves - 1);
    for (unsigned k = 0; k < leaf_count[j]; k++) {
      const double v[3][3] = {{-40.0, -40.0, z + 2.0 * k}, {40.0, -40.0, z + 2.0 * k + 0.25},
                              {0.0, 40.0, z + 2.0 * k + 0.5}};
      Record tri{};
      for (int p = 0; p < 3; p++) {
        for (int a = 0; a < 3; a++) {
          store32(tri, 12 * p + 4 * a, fp_bits(float(v[p][a])));
          leaf_box[j].lo[a] = std::min(leaf_box[j].lo[a], v[p][a]);
          leaf_box[j].hi[a] = std::max(leaf_box[j].hi[a], v[p][a]);
        }
      }
      store32(tri, 36, offset - kChainNodes);
      tri[40] = 1;
      memory.write(base + 64ull * offset, tri);
      offset++;
    }
  }

  // Nodes from the last one up, each child box built from what lies below it
  Bounds below;
  for (int i = kChainNodes - 1; i >= 0; i--) {
    unsigned leaves = i == int(kChainNodes) - 1 ? 4 : 3;
    unsigned nearest = i == int(kChainNodes) - 1 ? 0 : kLeaves - 3 * unsigned(i) - 3;
    Record node{};
    for (int a = 0; a < 3; a++) {
      store32(node, 4 * a, fp_bits(float(kFrameOrigin[a])));
      node[12 + a] = uint8_t(127 + kFrameExponent[a]);
    }
    Bounds all = below;
    for (unsigned c = 0; c < 4; c++) {
      Bounds box;
      uint8_t meta = 0;
      uint32_t child = 0;
      if (c == 0 && leaves == 3) {
        box = below;
        meta = 1;
        child = uint32_t(i + 1);
      } else {
        unsigned j = nearest + (leaves == 3 ? c - 1 : c);
        box = leaf_box[j];
        meta = uint8_t(2 | ((leaf_count[j] - 1) << 2));
        child = leaf_first[j];
        all.grow(box);
      }
      uint8_t qlo[3], qhi[3];
      quantize(box, qlo, qhi);
      for (int a = 0; a < 3; a++) {
        node[16 + 6 * c + a] = qlo[a];
        node[16 + 6 * c + 3 + a] = qhi[a];
      }
      node[40 + c] = meta;
      store32(node, 48 + 4 * c, child);
    }
    memory.write(base + 64ull * unsigned(i), node);
    below = all;
  }
  return memory;
}

std::string entries_text(const uint64_t entries[8]) {
  std::string text;
  char word[24];
  for (unsigned i = 0; i < 8; i++) {
    snprintf(word, sizeof word, "%s%016" PRIx64, i ? " " : "", entries[i]);
    text += word;
  }
  return text;
}

// Spill writes against the model's blocks. A write is matched to its ray by its
// content, because slots are the block's own choice, and the slot then stays
// bound to that ray until every block the model spills for it has been written.
class SpillCheck {
 public:
  SpillCheck(Bench &bench, bool check_order) : b_(bench), check_order_(check_order) {}

  void expect_ray(uint32_t tag, uint32_t ctx, const Prediction &prediction) {
    Ray &ray = rays_[tag];
    ray.tag = tag;
    ray.ctx = ctx;
    ray.status = prediction.final.status;
    ray.spills = prediction.spills;
    ray.seen.assign(prediction.spills.size(), false);
  }

  void observe(const AxiSpillWrite &write) {
    writes_++;
    uint64_t entries[8];
    for (unsigned i = 0; i < 8; i++) entries[i] = write.data[2 * i] | (uint64_t(write.data[2 * i + 1]) << 32);
    std::string where = "context " + std::to_string(write.ctx) + " slot " + std::to_string(write.slot) +
                        " block " + std::to_string(write.block) + " (AW at cycle " +
                        std::to_string(write.address_cycle) + ")";

    // The ray of the slot, or a new one whose block this is
    uint32_t key = write.ctx * 256 + write.slot;
    Ray *ray = nullptr;
    auto bound = slot_ray_.find(key);
    if (bound != slot_ray_.end()) {
      ray = &rays_[bound->second];
      if (ray->complete()) {
        slot_ray_.erase(bound);
        ray = nullptr;
      }
    }
    if (!ray) {
      for (auto &item : rays_) {
        Ray &r = item.second;
        if (r.ctx != write.ctx || r.slot >= 0 || r.find(write.block, entries) < 0) continue;
        ray = &r;
        break;
      }
      if (!ray) {
        no_ray(write, entries, where);
        return;
      }
      ray->slot = int(write.slot);
      slot_ray_[key] = ray->tag;
    }

    // Data of the block, then its place among the ray's own blocks
    where = "tag " + std::to_string(ray->tag) + " " + where;
    int index = ray->find(write.block, entries);
    if (index >= 0) matched_++;
    if (index < 0) {
      int next = ray->next_of_block(write.block);
      if (next < 0) {
        report(where + ": the model spills block " + std::to_string(write.block) + " of this ray only " +
               std::to_string(ray->count_of_block(write.block)) + " times, got another write: " +
               entries_text(entries));
        return;
      }
      report(where + ": expected " + entries_text(ray->spills[next].entries) + ", got " + entries_text(entries));
      index = next;
    }
    // One report for each block that is passed, and a note when it leaves
    int first_open = ray->first_open();
    if (check_order_ && index != first_open && first_open != ray->passed) {
      ray->passed = first_open;
      overtaken_++;
      report(where + " written ahead of block " + std::to_string(ray->spills[first_open].block) +
             ", which the ray staged before it (spill " + std::to_string(first_open) + " of " +
             std::to_string(ray->spills.size()) + ", this one is spill " + std::to_string(index) + ")");
    }
    if (check_order_ && index == ray->passed && reported_ <= kReports) {
      unsigned ahead = 0;
      for (size_t i = size_t(index) + 1; i < ray->seen.size(); i++) ahead += ray->seen[i] ? 1 : 0;
      printf("  %s left after %u later blocks of its ray\n", where.c_str(), ahead);
    }
    ray->seen[index] = true;
  }

  // Every block the model spills must have been written by the rays that
  // finished as the model says; the others have failed already
  void finish() {
    unsigned spilling = 0;
    for (const auto &item : rays_) {
      const Ray &ray = item.second;
      if (!ray.spills.empty()) spilling++;
      int open = ray.first_open();
      auto final = b_.final_by_tag.find(ray.tag);
      if (open < 0 || final == b_.final_by_tag.end() || final->second != ray.status) continue;
      unsigned missing = 0;
      for (bool seen : ray.seen) missing += seen ? 0 : 1;
      report("tag " + std::to_string(ray.tag) + " context " + std::to_string(ray.ctx) + ": " +
             std::to_string(missing) + " of the model's " + std::to_string(ray.spills.size()) +
             " spill blocks never written, the first is block " + std::to_string(ray.spills[open].block) + ": " +
             entries_text(ray.spills[open].entries));
    }
    if (reported_ > kReports) b_.fail(std::to_string(reported_ - kReports) + " further spill checks failed");
    printf("  %u rays, %u of them spilling, %" PRIu64 " spill writes, %" PRIu64 " matched the model\n",
           unsigned(rays_.size()), spilling, writes_, matched_);
    if (check_order_) printf("  %u blocks overtaken by a later block of their ray\n", overtaken_);
    b_.expect(spilling > 0 && matched_ > 0, "no spill write was checked");
  }

 private:
  struct Ray {
    uint32_t tag = 0, ctx = 0, status = 0;
    int slot = -1;
    int passed = -1;
    std::vector<SpillBlock> spills;
    std::vector<bool> seen;

    bool complete() const { return first_open() < 0; }
    int first_open() const {
      for (size_t i = 0; i < seen.size(); i++) {
        if (!seen[i]) return int(i);
      }
      return -1;
    }
    int next_of_block(unsigned block) const {
      for (size_t i = 0; i < spills.size(); i++) {
        if (!seen[i] && spills[i].block == block) return int(i);
      }
      return -1;
    }
    unsigned count_of_block(unsigned block) const {
      unsigned count = 0;
      for (const auto &s : spills) count += s.block == block ? 1 : 0;
      return count;
    }
    // The block's next open spill, if it carries these entries
    int find(unsigned block, const uint64_t entries[8]) const {
      int next = next_of_block(block);
      if (next < 0) return -1;
      for (unsigned i = 0; i < 8; i++) {
        if (spills[next].entries[i] != entries[i]) return -1;
      }
      return next;
    }
  };

  // A write that fits no unbound ray: name the ray it belongs to, or the closest one
  void no_ray(const AxiSpillWrite &write, const uint64_t entries[8], const std::string &where) {
    const Ray *closest = nullptr;
    unsigned best = 0;
    int best_index = -1;
    for (const auto &item : rays_) {
      const Ray &r = item.second;
      if (r.ctx != write.ctx) continue;
      for (size_t i = 0; i < r.spills.size(); i++) {
        if (r.spills[i].block != write.block) continue;
        unsigned equal = 0;
        for (unsigned k = 0; k < 8; k++) equal += r.spills[i].entries[k] == entries[k] ? 1 : 0;
        if (equal > best) {
          best = equal;
          closest = &r;
          best_index = int(i);
        }
      }
    }
    if (closest && best == 8) {
      report(where + " carries a block of tag " + std::to_string(closest->tag) + ", which spilled in slot " +
             std::to_string(closest->slot) + ": " + entries_text(entries));
    } else if (closest) {
      report(where + " is no stack block of any ray; closest is tag " + std::to_string(closest->tag) +
             " with " + std::to_string(best) + " of 8 entries equal: expected " +
             entries_text(closest->spills[best_index].entries) + ", got " + entries_text(entries));
    } else {
      const Ray *open = nullptr;
      unsigned count = 0;
      for (const auto &item : rays_) {
        const Ray &r = item.second;
        if (r.ctx != write.ctx || r.slot >= 0 || r.next_of_block(write.block) < 0) continue;
        if (!open) open = &r;
        count++;
      }
      std::string expected;
      if (open) {
        const SpillBlock &block = open->spills[open->next_of_block(write.block)];
        expected = "; " + std::to_string(count) + " rays have this block open, such as tag " +
                   std::to_string(open->tag) + ": " + entries_text(block.entries);
      }
      report(where + " is no stack block of any ray: got " + entries_text(entries) + expected);
    }
  }

  // The first reports in full, so that the bench's own failures still show
  void report(const std::string &text) {
    if (reported_++ < kReports) {
      b_.fail(text);
    }
  }

  static constexpr unsigned kReports = 10;
  Bench &b_;
  bool check_order_;
  unsigned reported_ = 0;
  std::map<uint32_t, Ray> rays_;
  std::map<uint32_t, uint32_t> slot_ray_;
  uint64_t writes_ = 0, matched_ = 0;
  unsigned overtaken_ = 0;
};

struct SpillLoad {
  unsigned contexts = 1;
  uint32_t weights[2] = {1, 3};
  unsigned rays_per_context = 96;
  unsigned in_flight = 16;
  unsigned write_latency_min = 8;
  unsigned write_latency_max = 30;
  unsigned b_idle_pct = 10;
  bool check_order = false;
  // Every n-th ray FORCE_NON_OPAQUE with every candidate ignored, so that it
  // tests every leaf that comes back from a fill
  unsigned non_opaque_every = 0;
};

int spill_run(const std::string &name, uint64_t seed, int argc, char **argv, const SpillLoad &load) {
  Bench b("top-" + name, seed, argc, argv);
  for (unsigned c = 0; c < load.contexts; c++) {
    Memory chain = spill_chain(chain_base(c), b.rng);
    for (const auto &item : chain.records()) b.memory.write(item.first, item.second);
    b.axi.load(chain, 1u << c);
  }
  b.global_reset(10);
  std::vector<ContextSetup> setups(load.contexts);
  for (unsigned c = 0; c < load.contexts; c++) {
    setups[c].active = true;
    setups[c].root = chain_base(c);
    setups[c].spill = spill_base(c);
    setups[c].weight = load.weights[c];
    setups[c].cap = 2;
  }
  if (!b.configure(setups)) return b.finish();

  // Memory with AW and W held back part of the time
  b.axi.config.read_latency_min = 8;
  b.axi.config.read_latency_max = 30;
  b.axi.config.write_latency_min = load.write_latency_min;
  b.axi.config.write_latency_max = load.write_latency_max;
  b.axi.config.b_idle_pct = load.b_idle_pct;
  b.axi.config.aw_ready_pct = 40;
  b.axi.config.w_ready_pct = 50;

  // Rays up +z near the axis, each with blocks no other ray spills
  Model model(b.memory);
  std::vector<std::vector<RayRequest>> rays(load.contexts);
  std::vector<std::vector<Prediction>> predictions(load.contexts);
  std::vector<std::vector<uint32_t>> policies(load.contexts);
  std::set<std::vector<uint64_t>> blocks_seen;
  unsigned tries = 0;
  for (unsigned c = 0; c < load.contexts; c++) {
    ContextConfig config;
    config.root = chain_base(c);
    config.spill_base = spill_base(c);
    while (rays[c].size() < load.rays_per_context && tries++ < 100 * load.rays_per_context) {
      uint32_t org[3] = {fp_bits(float(b.rng.range(-2, 2))), fp_bits(float(b.rng.range(-2, 2))),
                         fp_bits(float(b.rng.range(-300, 0)))};
      uint32_t dir[3] = {fp_bits(float(b.rng.range(-0.002, 0.002))), fp_bits(float(b.rng.range(-0.002, 0.002))),
                         kOne};
      unsigned every = load.non_opaque_every;
      bool non_opaque = every && rays[c].size() % every == every - 1;
      uint32_t policy = non_opaque ? kIgnoreAll : kAcceptAll;
      RayRequest ray = RayRequest::make(org, dir, 0, kPosInf, 0, c, non_opaque ? JRT_RAY_FORCE_NON_OPAQUE : 0, 0xFF);
      Prediction p = model.predict(config, ray, [policy](const ResultRecord &, unsigned index) {
        return policy_decision(policy, 0, index);
      });
      bool unique = !p.spills.empty();
      std::vector<std::vector<uint64_t>> keys;
      for (const SpillBlock &s : p.spills) {
        std::vector<uint64_t> key(s.entries, s.entries + 8);
        key.push_back(c);
        key.push_back(s.block);
        unique = unique && !blocks_seen.count(key);
        keys.push_back(key);
      }
      if (!unique) continue;
      blocks_seen.insert(keys.begin(), keys.end());
      rays[c].push_back(ray);
      predictions[c].push_back(p);
      policies[c].push_back(policy);
    }
    b.expect(rays[c].size() == load.rays_per_context,
             "only " + std::to_string(rays[c].size()) + " rays of context " + std::to_string(c) +
                 " spill blocks of their own");
    b.expect(predictions[c].empty() || (predictions[c][0].spills.size() >= 8 && predictions[c][0].final.status == kHit),
             "context " + std::to_string(c) + " rays should hit after spilling at least 8 blocks");
  }
  printf("  %u contexts, %u rays each, %zu spill blocks per ray, %u in flight per context\n", load.contexts,
         load.rays_per_context, predictions[0].empty() ? size_t(0) : predictions[0][0].spills.size(), load.in_flight);

  // A ray goes out for every one that finishes, so each context keeps its rays in flight
  SpillCheck check(b, load.check_order);
  b.axi.on_spill_write = [&check](const AxiSpillWrite &write) { check.observe(write); };
  std::vector<unsigned> sent(load.contexts, 0);
  std::map<uint32_t, unsigned> context_of;
  unsigned port = 0;
  auto send_next = [&](unsigned c) {
    if (sent[c] >= rays[c].size()) return;
    unsigned i = sent[c]++;
    uint32_t tag = b.send(port++ % kPorts, rays[c][i], policies[c][i]);
    context_of[tag] = c;
    check.expect_ray(tag, c, predictions[c][i]);
  };
  for (unsigned c = 0; c < load.contexts; c++) {
    for (unsigned i = 0; i < load.in_flight; i++) send_next(c);
  }
  b.on_final = [&](uint32_t tag, uint32_t, uint64_t) { send_next(context_of[tag]); };
  b.wait_all_done(4000000);
  b.on_final = nullptr;
  b.check_quiet(true);
  b.axi.on_spill_write = nullptr;

  check.finish();
  const AxiMemStats &stats = b.axi.stats;
  printf("  %" PRIu64 " cycles, %" PRIu64 " writes, %" PRIu64 " AW and %" PRIu64 " W cycles held back, %" PRIu64
         " responses out of order, %u ANYHIT records\n",
         b.cycle, stats.writes, stats.aw_stalls, stats.w_stalls, stats.write_out_of_order, b.anyhits_total);
  b.expect(b.axi.error_log.empty(), std::to_string(b.axi.error_log.size()) + " AXI error responses");
  b.expect(stats.aw_stalls > 0 && stats.w_stalls > 0, "no AW or W backpressure");
  return b.finish();
}

// The AXI master's turns with spills and fills running on two chain contexts
// while two more contexts walk 8,192 triangles through one cache way each, so
// nearly every lookup of theirs misses. ARREADY is high one cycle in three,
// AWREADY and WREADY always, and write responses come 10 cycles late. The
// requests are taken in round-robin order, so no request that could be taken
// is passed over more than twice.
int fill_turn_run(const std::string &name, uint64_t seed, int argc, char **argv) {
  Bench b("top-" + name, seed, argc, argv);
  const unsigned chain_contexts = 2, miss_contexts = 2;
  const unsigned chain_rays = 120;
  for (unsigned c = 0; c < chain_contexts; c++) {
    Memory chain = spill_chain(chain_base(c), b.rng);
    for (const auto &item : chain.records()) b.memory.write(item.first, item.second);
    b.axi.load(chain, 1u << c);
  }
  std::vector<Scene> scenes;
  std::vector<uint64_t> roots;
  for (unsigned i = 0; i < miss_contexts; i++) {
    SceneOptions options;
    options.kind = SceneKind::kSoup;
    options.seed = seed + i;
    options.triangles = 8192;
    scenes.push_back(make_scene(options));
    roots.push_back(b.load_scene(scenes.back(), BuildOptions(), chain_base(chain_contexts + i),
                                 1u << (chain_contexts + i)));
  }
  b.global_reset(10);
  std::vector<ContextSetup> setups(chain_contexts + miss_contexts);
  for (unsigned c = 0; c < setups.size(); c++) {
    setups[c].active = true;
    setups[c].spill = spill_base(c);
    setups[c].cap = 5;
    setups[c].root = c < chain_contexts ? chain_base(c) : roots[c - chain_contexts];
    if (c >= chain_contexts) setups[c].waymask = 1u << c;
  }
  if (!b.configure(setups)) return b.finish();

  b.axi.config.ar_ready_period = 3;
  b.axi.config.aw_ready_pct = 100;
  b.axi.config.w_ready_pct = 100;
  b.axi.config.read_latency_min = 8;
  b.axi.config.read_latency_max = 30;
  b.axi.config.write_latency_min = 10;
  b.axi.config.write_latency_max = 10;
  b.axi.config.b_idle_pct = 0;

  // Chain rays go up +z near the axis and spill at least 8 blocks each
  auto chain_ray = [&b](unsigned c) {
    uint32_t org[3] = {fp_bits(float(b.rng.range(-2, 2))), fp_bits(float(b.rng.range(-2, 2))),
                       fp_bits(float(b.rng.range(-300, 0)))};
    uint32_t dir[3] = {fp_bits(float(b.rng.range(-0.002, 0.002))), fp_bits(float(b.rng.range(-0.002, 0.002))),
                       kOne};
    return RayRequest::make(org, dir, 0, kPosInf, 0, c, 0, 0xFF);
  };

  // Miss rays start outside the soup and aim at a point of a random triangle
  auto miss_ray = [&b, &scenes](unsigned i) {
    const Scene &scene = scenes[i];
    double radius = 1.5 * scene.extent() + 1;
    const Triangle &t = scene.world[b.rng.below(uint32_t(scene.world.size()))];
    double u = b.rng.unit(), v = b.rng.unit();
    if (u + v > 1) {
      u = 1 - u;
      v = 1 - v;
    }
    uint32_t org[3], dir[3];
    for (int a = 0; a < 3; a++) {
      double from = b.rng.range(-radius, radius);
      double to = (1 - u - v) * t.v[0][a] + u * t.v[1][a] + v * t.v[2][a];
      org[a] = fp_bits(float(from));
      dir[a] = fp_bits(float(to - from));
    }
    return RayRequest::make(org, dir, 0, kPosInf, 0, chain_contexts + i, 0, 0xFF);
  };

  // Each context keeps its rays in flight, and the miss contexts stop once
  // every chain ray has been sent
  std::vector<unsigned> sent(setups.size(), 0);
  std::map<uint32_t, unsigned> context_of;
  unsigned port = 0;
  auto send_next = [&](unsigned c) {
    if (c < chain_contexts && sent[c] >= chain_rays) return;
    if (c >= chain_contexts && sent[0] >= chain_rays && sent[1] >= chain_rays) return;
    RayRequest ray = c < chain_contexts ? chain_ray(c) : miss_ray(c - chain_contexts);
    sent[c]++;
    context_of[b.send(port++ % kPorts, ray)] = c;
  };
  for (unsigned c = 0; c < setups.size(); c++) {
    for (unsigned i = 0; i < (c < chain_contexts ? 16u : 48u); i++) send_next(c);
  }
  b.on_final = [&](uint32_t tag, uint32_t, uint64_t) { send_next(context_of[tag]); };
  b.wait_all_done(4000000);
  b.on_final = nullptr;
  b.check_quiet(true);

  const AxiMemStats &stats = b.axi.stats;
  uint64_t node_reads = 0, fill_reads = 0;
  for (unsigned c = 0; c < setups.size(); c++) {
    node_reads += stats.node_reads_by_ctx[c];
    fill_reads += stats.fill_reads_by_ctx[c];
  }
  printf("  %" PRIu64 " cycles, %" PRIu64 " node reads, %" PRIu64 " fill reads, %" PRIu64 " spill writes, %" PRIu64
         " AR cycles held back\n",
         b.cycle, node_reads, fill_reads, stats.writes, stats.ar_stalls);
  b.expect(fill_reads > 0 && stats.writes > 0 && node_reads > fill_reads, "the load had too few misses or spills");

  // The AXI master's checker reports the longest waits at the end
  std::string text = b.end_simulation();
  size_t at = text.find("axi-turns:");
  b.expect(at != std::string::npos, "no axi-turns line from the AXI master's checker");
  if (at != std::string::npos) {
    size_t key = text.find("most passes ", at);
    unsigned passes[3] = {3, 3, 3};
    bool parsed = key != std::string::npos &&
                  sscanf(text.c_str() + key, "most passes %u %u %u", &passes[0], &passes[1], &passes[2]) == 3;
    b.expect(parsed, "the axi-turns line could not be read");
    for (unsigned k = 0; k < 3 && parsed; k++) {
      b.expect(passes[k] <= 2, std::string(k == 0 ? "a node read" : k == 1 ? "a fill" : "a spill write") +
                                   " was passed over " + std::to_string(passes[k]) + " times");
    }
  }
  return b.finish();
}

}  // namespace

int jrt_spill_test(const std::string &name, uint64_t seed, int argc, char **argv) {
  SpillLoad load;
  load.non_opaque_every = 4;
  if (name == "spill-backpressure") return spill_run(name, seed, argc, argv, load);
  if (name == "spill-backpressure-two") {
    load.contexts = 2;
    return spill_run(name, seed, argc, argv, load);
  }
  if (name == "spill-order") {
    load.non_opaque_every = 0;
    load.write_latency_min = 40;
    load.write_latency_max = 200;
    load.b_idle_pct = 40;
    load.check_order = true;
    return spill_run(name, seed, argc, argv, load);
  }
  if (name == "fill-turn") return fill_turn_run(name, seed, argc, argv);
  printf("unknown spill test %s\n", name.c_str());
  return 2;
}
