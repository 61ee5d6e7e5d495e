// Top-level tests of deep rays at small staging limits and of stack fills landing
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"
#include "verilated.h"

using namespace jrt;

namespace {

constexpr unsigned kStagingBlocks = 40;
constexpr unsigned kStagingShare = 24;

uint64_t chain_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t chain_spill(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

void put32(Record &record, unsigned at, uint32_t value) {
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

// Smallest scale whose 255 steps from a representable origin cover every used child
bool quantize(const Bounds *boxes, const bool *used, int axis, float &origin, int &exponent, uint8_t qlo[4],
              uint8_t qhi[4]) {
  double lo = INFINITY, hi = -INFINITY;
  for (int c = 0; c < 4; c++) {
    if (!used[c]) continue;
    lo = std::min(lo, boxes[c].lo[axis]);
    hi = std::max(hi, boxes[c].hi[axis]);
  }
  for (int e = 1; e <= 254; e++) {
    double step = std::ldexp(1.0, e - 127);
    double base = std::floor(lo / step) * step;
    if (base + 255 * step < hi || double(float(base)) != base) continue;
    for (int c = 0; c < 4; c++) {
      qlo[c] = used[c] ? uint8_t(std::floor((boxes[c].lo[axis] - base) / step)) : 0;
      qhi[c] = used[c] ? uint8_t(std::ceil((boxes[c].hi[axis] - base) / step)) : 0;
    }
    origin = float(base);
    exponent = e;
    return true;
  }
  return false;
}

// A chain along z: every node holds the next node as child 0 and three leaves of one to
// most_triangles opaque triangles. Leaves lie farther along z the nearer they are to the
// root, so a ray along +z enters the next node first and pushes all three leaves at every
// node.
struct Chain {
  Memory memory;
  uint64_t root = 0;
};

bool build_chain(unsigned nodes, uint64_t base, Random &rng, Chain &chain, std::string &error,
                 unsigned most_triangles = 3) {
  const unsigned leaves = 3 * nodes;
  const double spacing = 1500.0 / leaves;
  std::vector<Record> triangles;
  std::vector<uint32_t> leaf_first(leaves), leaf_count(leaves);
  std::vector<Bounds> leaf_box(leaves);

  // Triangles, nearest the root first
  for (unsigned leaf = 0; leaf < leaves; leaf++) {
    double z = 2500.0 - spacing * leaf;
    leaf_first[leaf] = uint32_t(nodes + triangles.size());
    leaf_count[leaf] = 1 + rng.below(most_triangles);
    for (unsigned t = 0; t < leaf_count[leaf]; t++) {
      float depth = float(z + 0.25 * spacing * t);
      float vertices[3][3] = {{-60.0f, -40.0f, depth}, {60.0f, -40.0f, depth}, {0.0f, 60.0f, depth + 0.5f}};
      Record record;
      record.fill(0);
      for (int v = 0; v < 3; v++) {
        for (int a = 0; a < 3; a++) {
          put32(record, 12 * v + 4 * a, fp_bits(vertices[v][a]));
          leaf_box[leaf].lo[a] = std::min(leaf_box[leaf].lo[a], double(vertices[v][a]));
          leaf_box[leaf].hi[a] = std::max(leaf_box[leaf].hi[a], double(vertices[v][a]));
        }
      }
      put32(record, 36, uint32_t(triangles.size()));
      record[40] = 1;
      triangles.push_back(record);
    }
  }

  // Nodes from the bottom up, so each knows the box below it
  Bounds below;
  for (unsigned n = nodes; n-- > 0;) {
    Bounds boxes[4];
    bool used[4] = {n + 1 < nodes, true, true, true};
    uint8_t meta[4] = {1, 0, 0, 0};
    uint32_t offset[4] = {n + 1, 0, 0, 0};
    boxes[0] = below;
    for (unsigned k = 0; k < 3; k++) {
      unsigned leaf = 3 * n + k;
      boxes[1 + k] = leaf_box[leaf];
      meta[1 + k] = uint8_t(2 | ((leaf_count[leaf] - 1) << 2));
      offset[1 + k] = leaf_first[leaf];
    }
    Record record;
    record.fill(0);
    for (int a = 0; a < 3; a++) {
      float origin = 0;
      int exponent = 0;
      uint8_t qlo[4], qhi[4];
      if (!quantize(boxes, used, a, origin, exponent, qlo, qhi)) {
        error = "no quantization for node " + std::to_string(n) + " axis " + std::to_string(a);
        return false;
      }
      put32(record, 4 * a, fp_bits(origin));
      record[12 + a] = uint8_t(exponent);
      for (int c = 0; c < 4; c++) {
        record[16 + 6 * c + a] = qlo[c];
        record[19 + 6 * c + a] = qhi[c];
      }
    }
    for (int c = 0; c < 4; c++) {
      record[40 + c] = used[c] ? meta[c] : 0;
      put32(record, 48 + 4 * c, used[c] ? offset[c] : 0);
    }
    chain.memory.write(base + 64ull * n, record);
    for (int c = 0; c < 4; c++) {
      if (used[c]) below.grow(boxes[c]);
    }
  }
  for (size_t t = 0; t < triangles.size(); t++) chain.memory.write(base + 64ull * (nodes + t), triangles[t]);
  chain.root = base;
  return true;
}

// Staging limits by the share rule: share floor(24 w / W) + 1, and the idle blocks lent
// by floor(idle w / W) with the rest going to the largest remainders, lower context first
std::vector<unsigned> staging_limits(const std::vector<unsigned> &weights) {
  unsigned total = 0, shares = 0;
  for (unsigned w : weights) total += w;
  std::vector<unsigned> limits(weights.size(), 0);
  for (size_t c = 0; c < weights.size(); c++) {
    if (!weights[c]) continue;
    limits[c] = kStagingShare * weights[c] / total + 1;
    shares += limits[c];
  }
  unsigned idle = kStagingBlocks - shares, lent = 0;
  for (size_t c = 0; c < weights.size(); c++) {
    limits[c] += idle * weights[c] / total;
    lent += idle * weights[c] / total;
  }
  std::vector<size_t> order;
  for (size_t c = 0; c < weights.size(); c++) {
    if (weights[c]) order.push_back(c);
  }
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    return idle * weights[a] % total > idle * weights[b] % total;
  });
  for (size_t i = 0; i < order.size() && lent < idle; i++, lent++) limits[order[i]]++;
  return limits;
}

struct DeepContext {
  unsigned ctx;
  unsigned weight;
  unsigned cap;
  unsigned nodes;
};

struct DeepLoad {
  std::vector<DeepContext> contexts;
  unsigned rays = 0;
  // Rays of the first context in every three, the rest spread over the others
  bool first_one_in_three = true;
  // Some context must have a staging limit of exactly one block
  bool one_block = true;
};

// Near the axis along +z from below the chain, so every ray walks the whole chain
RayRequest chain_ray(Bench &b, uint32_t ctx) {
  uint32_t org[3] = {fp_bits(float(b.rng.range(-4, 4))), fp_bits(float(b.rng.range(-4, 4))), fp_bits(0.0f)};
  uint32_t dir[3] = {fp_bits(float(b.rng.range(-0.002, 0.002))), fp_bits(float(b.rng.range(-0.002, 0.002))),
                     kOne};
  return RayRequest::make(org, dir, 0, kPosInf, 0, ctx, 0, 0xFF);
}

// A figure of the checkers' end-of-run lines: the value after key on the line that starts with line
bool checker_value(const std::string &text, const std::string &line, const std::string &key, uint64_t &value) {
  size_t at = text.find(line);
  if (at == std::string::npos) return false;
  size_t end = text.find('\n', at);
  size_t place = text.find(key, at);
  if (place == std::string::npos || place > end) return false;
  value = strtoull(text.c_str() + place + key.size(), nullptr, 10);
  return true;
}

// Loads the chains, enables the contexts and sends every ray; the harness checks each
// result against the model. The checkers' figures are printed and judged at the end.
int run_deep_load(const std::string &name, uint64_t seed, int argc, char **argv, const DeepLoad &load) {
  Bench b(name, seed, argc, argv);
  printf("%s: seed %" PRIu64 "\n", name.c_str(), seed);

  // Chains and contexts
  std::vector<ContextSetup> setups(kContexts);
  std::vector<unsigned> weights(kContexts, 0);
  for (const DeepContext &d : load.contexts) {
    Chain chain;
    std::string error;
    if (!build_chain(d.nodes, chain_base(d.ctx), b.rng, chain, error)) {
      b.fail("chain of context " + std::to_string(d.ctx) + ": " + error);
      return b.finish();
    }
    for (const auto &item : chain.memory.records()) b.memory.write(item.first, item.second);
    b.axi.load(chain.memory, 1u << d.ctx);
    ContextSetup &s = setups[d.ctx];
    s.active = true;
    s.root = chain.root;
    s.spill = chain_spill(d.ctx);
    s.weight = d.weight;
    s.cap = d.cap;
    weights[d.ctx] = d.weight;
  }
  std::vector<unsigned> limits = staging_limits(weights);
  unsigned single_block = 0;
  for (const DeepContext &d : load.contexts) {
    printf("  context %u: weight %u, AXICAP %u, %u-node chain, staging limit %u\n", d.ctx, d.weight, d.cap, d.nodes,
           limits[d.ctx]);
    if (limits[d.ctx] == 1) single_block++;
  }

  b.global_reset(10);
  if (b.configure(setups)) {
    b.axi.config.write_latency_min = 15;
    b.axi.config.write_latency_max = 70;
    b.axi.config.aw_ready_pct = 75;

    // Every ray must spill, checked on the model before it is sent
    std::vector<uint64_t> shallow(kContexts, 0), sent(kContexts, 0);
    const unsigned others = unsigned(load.contexts.size()) - (load.first_one_in_three ? 1 : 0);
    for (unsigned i = 0; i < load.rays; i++) {
      const DeepContext &d = load.first_one_in_three && i % 3 == 0
                                 ? load.contexts[0]
                                 : load.contexts[(load.first_one_in_three ? 1 : 0) + b.rng.below(others)];
      RayRequest ray = chain_ray(b, d.ctx);
      ContextConfig config;
      config.root = setups[d.ctx].root;
      config.spill_base = setups[d.ctx].spill;
      Model model(b.memory);
      if (model.predict(config, ray).max_depth < 3 * d.nodes - 1) shallow[d.ctx]++;
      sent[d.ctx]++;
      b.send(i % kPorts, ray, kAcceptAll, i / kPorts);
    }
    for (const DeepContext &d : load.contexts) {
      b.expect(shallow[d.ctx] == 0, std::to_string(shallow[d.ctx]) + " rays of context " + std::to_string(d.ctx) +
                                        " do not walk the whole chain");
    }
    b.wait_all_done(400000);
    b.check_quiet(true);

    printf("  %u rays in %" PRIu64 " cycles\n", b.checked_rays, b.cycle);
    for (const DeepContext &d : load.contexts) {
      printf("  context %u: %" PRIu64 " rays, %" PRIu64 " spill writes, %" PRIu64 " fills\n", d.ctx, sent[d.ctx],
             b.axi.stats.writes_by_ctx[d.ctx], b.axi.stats.fill_reads_by_ctx[d.ctx]);
      b.expect(b.axi.stats.writes_by_ctx[d.ctx] > 0 && b.axi.stats.fill_reads_by_ctx[d.ctx] > 0,
               "context " + std::to_string(d.ctx) + " did not spill and fill");
    }
  }
  b.expect(single_block > 0 || !load.one_block, "no context has a staging limit of one block");

  // The pauses and the fill landing are asserted as they happen, and their largest
  // values are judged again here in case the checker only reported them
  std::string text = b.end_simulation();
  struct Figure {
    const char *line;
    const char *key;
    uint64_t bound;
    const char *what;
  };
  const Figure figures[] = {
      {"bound-check: box gaps per wait", "staging pause max=", 26, "deep head kept out by reserved staging"},
      {"bound-check: deep row staging pause", "max=", 26, "staging pause cycles in one deep wait"},
      {"bound-check: staging release", "fill landing max=", 26, "stack fill landing after its last beat"},
      {"bound-check: box gaps per wait", "max=", 16, "landing gaps in one box wait"},
      {"wait-check: deep", "max=", 511, "deep wait"},
      {"wait-check: violations=", "violations=", 0, "waits past the bound"},
  };
  for (const Figure &f : figures) {
    uint64_t value = 0;
    if (!checker_value(text, f.line, f.key, value)) {
      b.fail(std::string("the checkers printed no figure for ") + f.what);
      continue;
    }
    printf("  %s: %" PRIu64 " (bound %" PRIu64 ")\n", f.what, value, f.bound);
    b.expect(value <= f.bound, std::string(f.what) + " reached " + std::to_string(value) + ", bound " +
                                   std::to_string(f.bound));
  }
  return b.finish();
}

// Sixteen contexts at weights 1 to 15 and 15 on saturated ports, every ray walking a chain
// of its context's own, with reads answered 300 to 500 cycles late
constexpr unsigned kRoomWaiting = 4;

uint64_t room_base(unsigned ctx) { return 0x20000000ull + 0x10000ull * ctx + (ctx >= 8 ? 0x800 : 0); }

// Context of every slot by its last spill write. A run stopped by an assertion prints it,
// because the checkers name the slot of a late ray but not its context.
struct SlotOwners {
  uint64_t cycle = 0;
  std::vector<int> ctx = std::vector<int>(256, -1);
};

SlotOwners g_owners;

void print_owners(void *) {
  if (g_owners.cycle == 0) {
    printf("  no spill write yet, and no slot with a known context\n");
    fflush(stdout);
    return;
  }
  printf("  slots by the context of their last spill write, at cycle %" PRIu64 ":\n", g_owners.cycle);
  for (unsigned c = 0; c < kContexts; c++) {
    std::string text;
    for (unsigned slot = 0; slot < g_owners.ctx.size(); slot++) {
      if (g_owners.ctx[slot] == int(c)) text += " " + std::to_string(slot);
    }
    if (!text.empty()) printf("    context %u:%s\n", c, text.c_str());
  }
  fflush(stdout);
}

// Just below the lowest leaf and along +z near the axis
RayRequest room_ray(Bench &b, uint32_t ctx) {
  uint32_t org[3] = {fp_bits(float(b.rng.range(-4, 4))), fp_bits(float(b.rng.range(-4, 4))),
                     fp_bits(float(b.rng.range(990, 1000)))};
  uint32_t dir[3] = {fp_bits(float(b.rng.range(-0.002, 0.002))), fp_bits(float(b.rng.range(-0.002, 0.002))),
                     kOne};
  return RayRequest::make(org, dir, 0, kPosInf, 0, ctx, 0, 0xFF);
}

int run_deep_room(const std::string &name, uint64_t seed, int argc, char **argv, bool window_bound) {
  Bench b(name, seed, argc, argv);
  bool long_form = false;
  for (int i = 1; i < argc; i++) long_form = long_form || std::string(argv[i]) == "+long";
  const uint64_t feed_cycles = long_form ? 400000 : 40000;
  printf("%s: seed %" PRIu64 ", %" PRIu64 " cycles of saturated ports\n", name.c_str(), seed, feed_cycles);

  // Chains and contexts
  std::vector<ContextSetup> setups(kContexts);
  std::vector<unsigned> nodes(kContexts);
  for (unsigned c = 0; c < kContexts; c++) {
    nodes[c] = 30 + b.rng.below(20);
    Chain chain;
    std::string error;
    if (!build_chain(nodes[c], room_base(c), b.rng, chain, error, 2)) {
      b.fail("chain of context " + std::to_string(c) + ": " + error);
      return b.finish();
    }
    for (const auto &item : chain.memory.records()) b.memory.write(item.first, item.second);
    b.axi.load(chain.memory, 1u << c);
    ContextSetup &s = setups[c];
    s.active = true;
    s.root = chain.root;
    s.spill = chain_spill(c);
    s.weight = c < 15 ? c + 1 : 15;
    s.cap = 2;
    s.waymask = 1u << (c % 8);
    printf("  context %u: weight %u, way mask %02x, %u-node chain at %010" PRIx64 "\n", c, s.weight, s.waymask,
           nodes[c], room_base(c));
  }

  g_owners = SlotOwners();
  b.axi.on_spill_write = [&b](const AxiSpillWrite &write) {
    g_owners.ctx[write.slot & 255] = int(write.ctx);
    g_owners.cycle = b.cycle;
  };
  Verilated::addExitCb(print_owners, nullptr);

  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.max_retries = 1000000000u;
  b.watchdog_limit = 200000;
  b.axi.config.read_latency_min = 300;
  b.axi.config.read_latency_max = 500;
  b.axi.config.r_idle_pct = 0;
  b.axi.config.write_latency_min = 15;
  b.axi.config.write_latency_max = 70;
  b.axi.config.aw_ready_pct = 75;
  b.global_reset(10);
  if (b.configure(setups)) {
    // Every port keeps four rays of every context waiting, and a refused ray goes to the
    // back of its context's queue on that port
    b.saturated = true;
    std::vector<uint64_t> shallow(kContexts, 0), sent(kContexts, 0);
    b.on_cycle = [&]() {
      for (uint32_t p = 0; p < kPorts; p++) {
        for (uint32_t c = 0; c < kContexts && !b.dead(); c++) {
          while (b.waiting(p, c) < kRoomWaiting && !b.dead()) {
            RayRequest ray = room_ray(b, c);
            ContextConfig config;
            config.root = setups[c].root;
            config.spill_base = setups[c].spill;
            Model model(b.memory);
            if (model.predict(config, ray).max_depth < 3 * nodes[c] - 1) shallow[c]++;
            sent[c]++;
            b.send(p, ray);
          }
        }
      }
    };
    const uint64_t until = b.cycle + feed_cycles;
    b.run_until([&b, until]() { return b.cycle >= until; }, feed_cycles + 1000, "the end of the saturated run");
    b.on_cycle = nullptr;
    printf("  cycle %" PRIu64 ": %u rays finished, %u open\n", b.cycle, b.checked_rays, b.open_rays());
    b.wait_all_done(4000000);
    b.check_quiet(true);

    printf("  %u rays checked against the model in %" PRIu64 " cycles, %" PRIu64 " RETRY\n", b.checked_rays,
           b.cycle, b.retries_total);
    for (unsigned c = 0; c < kContexts; c++) {
      printf("  context %u: %" PRIu64 " rays, %" PRIu64 " spill writes, %" PRIu64 " fills\n", c, sent[c],
             b.axi.stats.writes_by_ctx[c], b.axi.stats.fill_reads_by_ctx[c]);
      b.expect(shallow[c] == 0,
               std::to_string(shallow[c]) + " rays of context " + std::to_string(c) + " do not walk the whole chain");
      b.expect(b.axi.stats.writes_by_ctx[c] > 0 && b.axi.stats.fill_reads_by_ctx[c] > 0,
               "context " + std::to_string(c) + " did not spill and fill");
    }
    b.expect(b.retries_total > 0, "admission never answered RETRY, so the ports were not saturated");
  }
  b.axi.on_spill_write = nullptr;

  // The bounds are asserted as they happen, and their largest values are judged again
  // here in case the checker only reported them
  std::string text = b.end_simulation();
  Verilated::removeExitCb(print_owners, nullptr);
  struct Figure {
    const char *line;
    const char *key;
    uint64_t bound;
    const char *what;
  };
  const Figure figures[] = {
      {"bound-check: box gaps per wait", "staging pause max=", 26, "deep head kept out by reserved staging"},
      {"bound-check: deep row staging pause", "max=", 26, "staging pause cycles in one deep wait"},
      {"bound-check: staging release", "fill landing max=", 26, "stack fill landing after its last beat"},
      {"bound-check: box gaps per wait", "max=", 16, "landing gaps in one box wait"},
      {"bound-check: deep head cycles lost", "in a row max=", 1, "deep head cycles lost to reissues in a row"},
      {"wait-check: list=box", "max=", 511, "box wait"},
      {"wait-check: deep", "max=", 511, "deep wait"},
      {"wait-check: violations=", "violations=", 0, "waits past the bound"},
  };
  for (const Figure &f : figures) {
    // The wait form leaves out the staging pause of the deep rows, which also
    // counts the reservation windows of the context's own older deep rays
    if (!window_bound && std::string(f.line) == "bound-check: deep row staging pause") continue;
    uint64_t value = 0;
    if (!checker_value(text, f.line, f.key, value)) {
      b.fail(std::string("the checkers printed no figure for ") + f.what);
      continue;
    }
    printf("  %s: %" PRIu64 " (bound %" PRIu64 ")\n", f.what, value, f.bound);
    b.expect(value <= f.bound, std::string(f.what) + " reached " + std::to_string(value) + ", bound " +
                                   std::to_string(f.bound));
  }
  uint64_t deep_issued = 0;
  if (!checker_value(text, "wait-check: deep", "issued=", deep_issued)) {
    b.fail("the wait checker printed no count of deep issues");
  } else {
    b.expect(deep_issued > 0, "the wait checker timed no deep ray");
  }
  return b.finish();
}

}  // namespace

int jrt_deep_test(const char *which, uint64_t seed, int argc, char **argv) {
  DeepLoad load;
  std::string name = std::string("top-") + which;
  std::string test = which;
  if (test == "staging-one") {
    // W = 61, so context 1 has a share of one block and no loan
    load.contexts = {{1, 1, 3, 50}, {2, 15, 4, 40}, {3, 15, 4, 40}, {4, 15, 4, 40}, {5, 15, 4, 40}};
    load.rays = 480;
  } else if (test == "staging-twelve") {
    Random weights(seed * 7 + 3);
    for (unsigned c = 0; c < 12; c++) {
      load.contexts.push_back({c, 1 + weights.below(15), c < 4 ? 3u : 2u, 40});
    }
    load.first_one_in_three = false;
    load.rays = 480;
  } else if (test == "landing-gap") {
    load.contexts = {{1, 1, 3, 50}, {2, 15, 4, 40}};
    load.one_block = false;
    load.rays = 240;
  } else {
    printf("unknown deep test %s\n", which);
    return 2;
  }
  return run_deep_load(name, seed, argc, argv, load);
}

int jrt_deep_room_test(const std::string &which, uint64_t seed, int argc, char **argv) {
  if (which != "deep-room-one" && which != "deep-room-wait") {
    printf("unknown deep room test %s\n", which.c_str());
    return 2;
  }
  return run_deep_room("top-" + which, seed, argc, argv, which == "deep-room-one");
}
