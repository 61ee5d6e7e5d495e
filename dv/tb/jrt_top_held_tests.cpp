// Top-level tests of held instance records on chains of instances
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

constexpr unsigned kWaiting = 4;
constexpr unsigned kSetupShare = 16;
constexpr uint64_t kResetAgeLeaf = 280;
constexpr uint64_t kHeldRecordCycles = 6;
constexpr uint64_t kWaitBound = 511;
// The checker's held-record row, that of sixteen contexts at 1 to 15 and 15
constexpr unsigned kCheckerAhead = 23;

uint64_t top_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t blas_base(unsigned ctx) { return top_base(ctx) + 0x100000; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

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

// A child beside a node's inner child: a triangle leaf or an instance
struct Leaf {
  uint8_t meta = 0;
  uint32_t offset = 0;
  Bounds box;
};

// One BVH laid out as a chain: node n sits at offset n and holds node n + 1 as its
// first child, and the records its leaves name follow the nodes
class ChainWriter {
 public:
  ChainWriter(Memory &memory, uint64_t base, unsigned nodes) : memory_(memory), base_(base), next_(nodes) {}

  // One opaque triangle across the z axis at depth z
  Leaf triangle(double z) {
    float vertices[3][3] = {{-60.0f, -40.0f, float(z)}, {60.0f, -40.0f, float(z)}, {0.0f, 60.0f, float(z + 0.5)}};
    Record record;
    record.fill(0);
    Leaf leaf;
    for (int v = 0; v < 3; v++) {
      for (int a = 0; a < 3; a++) {
        put32(record, 12 * v + 4 * a, fp_bits(vertices[v][a]));
        leaf.box.lo[a] = std::min(leaf.box.lo[a], double(vertices[v][a]));
        leaf.box.hi[a] = std::max(leaf.box.hi[a], double(vertices[v][a]));
      }
    }
    put32(record, 36, primitive_++);
    record[40] = 1;
    leaf.meta = 2;
    leaf.offset = put(record);
    return leaf;
  }

  // An instance of the BLAS at blas, moved by shift along -z in world space. Its box
  // reaches down to floor_z, below every instance of the chain, so a hit in one
  // instance never culls the box of another one.
  Leaf instance(uint64_t blas, const Bounds &object, double shift, double floor_z, uint32_t id) {
    Record record;
    record.fill(0);
    for (int r = 0; r < 3; r++) put32(record, 4 * (4 * r + r), kOne);
    put32(record, 4 * 11, fp_bits(float(shift)));
    put32(record, 48, uint32_t(blas));
    put32(record, 52, uint32_t(blas >> 32));
    put32(record, 56, id);
    record[60] = 0xFF;
    Leaf leaf;
    leaf.box = object;
    leaf.box.lo[2] = floor_z;
    leaf.box.hi[2] = object.hi[2] - shift;
    leaf.meta = 3;
    leaf.offset = put(record);
    return leaf;
  }

  // The nodes from the bottom up, so each knows the box below it
  bool write(const std::vector<std::vector<Leaf>> &levels, Bounds &all, std::string &error) {
    Bounds below;
    const unsigned nodes = unsigned(levels.size());
    for (unsigned n = nodes; n-- > 0;) {
      Bounds boxes[4];
      bool used[4] = {false, false, false, false};
      uint8_t meta[4] = {0, 0, 0, 0};
      uint32_t offset[4] = {0, 0, 0, 0};
      unsigned k = 0;
      if (n + 1 < nodes) {
        boxes[k] = below;
        meta[k] = 1;
        offset[k] = n + 1;
        used[k++] = true;
      }
      for (const Leaf &leaf : levels[n]) {
        if (k == 4) {
          error = "node " + std::to_string(n) + " has more than four children";
          return false;
        }
        boxes[k] = leaf.box;
        meta[k] = leaf.meta;
        offset[k] = leaf.offset;
        used[k++] = true;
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
        record[40 + c] = meta[c];
        put32(record, 48 + 4 * c, offset[c]);
      }
      memory_.write(base_ + 64ull * n, record);
      Bounds node;
      for (int c = 0; c < 4; c++) {
        if (used[c]) node.grow(boxes[c]);
      }
      below = node;
    }
    all = below;
    return true;
  }

 private:
  uint32_t put(const Record &record) {
    memory_.write(base_ + 64ull * next_, record);
    return next_++;
  }

  Memory &memory_;
  uint64_t base_;
  uint32_t next_;
  uint32_t primitive_ = 0;
};

// Two or three leaves of one triangle per node, as many as fit beside the inner child
// and the instance, spread from far (the root) to near along z
std::vector<std::vector<Leaf>> triangle_levels(ChainWriter &writer, unsigned nodes, unsigned reserved, double near,
                                               double far, Random &rng) {
  std::vector<unsigned> counts(nodes);
  unsigned total = 0;
  for (unsigned n = 0; n < nodes; n++) {
    unsigned room = 4 - (n + 1 < nodes ? 1 : 0) - reserved;
    counts[n] = std::min(room, 2 + rng.below(2));
    total += counts[n];
  }
  std::vector<std::vector<Leaf>> levels(nodes);
  const double spacing = (far - near) / total;
  unsigned index = 0;
  for (unsigned n = 0; n < nodes; n++) {
    for (unsigned k = 0; k < counts[n]; k++) levels[n].push_back(writer.triangle(far - spacing * index++));
  }
  return levels;
}

struct Lane {
  unsigned ctx = 3;
  uint32_t weight = 1;
  unsigned top_nodes = 5;
  unsigned blas_nodes = 12;   // 0 for a chain of triangle leaves alone
};

struct Chain {
  uint64_t root = 0;
  unsigned entries = 0;   // instance leaves that every ray passes
};

// The top chain holds an instance leaf at every node, all of one BLAS shifted by 0 to 3
// along z, with its own triangles farther along z than the BLAS
bool build_lane(Bench &b, const Lane &lane, Chain &chain, std::string &error) {
  Memory memory;
  Bounds object;
  std::vector<double> shifts;
  if (lane.blas_nodes) {
    ChainWriter blas(memory, blas_base(lane.ctx), lane.blas_nodes);
    std::vector<std::vector<Leaf>> levels = triangle_levels(blas, lane.blas_nodes, 0, 1000.0, 2500.0, b.rng);
    if (!blas.write(levels, object, error)) return false;
  }
  ChainWriter top(memory, top_base(lane.ctx), lane.top_nodes);
  const unsigned reserved = lane.blas_nodes ? 1 : 0;
  std::vector<std::vector<Leaf>> levels = triangle_levels(top, lane.top_nodes, reserved, 3000.0, 4500.0, b.rng);
  if (lane.blas_nodes) {
    for (unsigned n = 0; n < lane.top_nodes; n++) {
      double shift = double(b.rng.below(4));
      shifts.push_back(shift);
      levels[n].insert(levels[n].begin(), top.instance(blas_base(lane.ctx), object, shift, 0.0, 0x100 + n));
    }
  }
  Bounds all;
  if (!top.write(levels, all, error)) return false;
  for (const auto &item : memory.records()) b.memory.write(item.first, item.second);
  b.axi.load(memory, 1u << lane.ctx);
  chain.root = top_base(lane.ctx);
  chain.entries = lane.blas_nodes ? lane.top_nodes : 0;

  std::string text;
  for (double s : shifts) text += (text.empty() ? "" : " ") + std::to_string(int(s));
  if (lane.blas_nodes) {
    printf("  context %u: weight %u, %u-node top chain, %u-node BLAS, shifts %s\n", lane.ctx, lane.weight,
           lane.top_nodes, lane.blas_nodes, text.c_str());
  } else {
    printf("  context %u: weight %u, %u-node chain of triangle leaves\n", lane.ctx, lane.weight, lane.top_nodes);
  }
  return true;
}

// Near the z axis from just below the chain, along +z
RayRequest chain_ray(Random &rng, unsigned ctx) {
  uint32_t org[3] = {fp_bits(float(rng.range(-4, 4))), fp_bits(float(rng.range(-4, 4))),
                     fp_bits(float(rng.range(-4, -0.5)))};
  uint32_t dir[3] = {fp_bits(float(rng.range(-0.002, 0.002))), fp_bits(float(rng.range(-0.002, 0.002))), kOne};
  return RayRequest::make(org, dir, 0, kPosInf, 0, ctx, 0, 0xFF);
}

// The most rays of a context that the setup limit lets wait at once:
// setup(c) == 0 or setup(c) * W < 16 * w(c) before each admission
unsigned setup_rays(uint32_t weight, uint32_t total) { return (kSetupShare * weight - 1) / total + 1; }

struct Load {
  std::vector<Lane> lanes;
  unsigned read_latency_max = 60;
  uint64_t cycles = 40000;
};

bool checker_value(const std::string &text, const std::string &line, const std::string &key, uint64_t &value) {
  size_t at = text.find(line);
  if (at == std::string::npos) return false;
  size_t end = text.find('\n', at);
  size_t place = text.find(key, at);
  if (place == std::string::npos || place > end) return false;
  value = strtoull(text.c_str() + place + key.size(), nullptr, 10);
  return true;
}

int run_load(const std::string &name, uint64_t seed, int argc, char **argv, const Load &load) {
  Bench b(name, seed, argc, argv);
  printf("%s: seed %" PRIu64 ", %" PRIu64 " cycles of saturated ports, reads 1 to %u cycles late\n", name.c_str(),
         seed, load.cycles, load.read_latency_max);

  // Scenes and contexts at their reset caps, quotas and way masks
  std::vector<ContextSetup> setups(kContexts);
  std::vector<Chain> chains(load.lanes.size());
  uint32_t total = 0;
  for (size_t i = 0; i < load.lanes.size(); i++) {
    const Lane &lane = load.lanes[i];
    std::string error;
    if (!build_lane(b, lane, chains[i], error)) {
      b.fail("chain of context " + std::to_string(lane.ctx) + ": " + error);
      return b.finish();
    }
    ContextSetup &s = setups[lane.ctx];
    s.active = true;
    s.root = chains[i].root;
    s.spill = spill_base(lane.ctx);
    s.weight = lane.weight;
    total += lane.weight;
  }

  // Rows of the wait budget for this weight set: every context's setup limit
  // gives the records that can be ahead of a held record
  unsigned ahead = 0;
  for (const Lane &lane : load.lanes) ahead += setup_rays(lane.weight, total);
  ahead -= 1;
  const uint64_t held_row = kResetAgeLeaf + kHeldRecordCycles * ahead;
  printf("  W %u, at most %u records ahead of a held record, held-record row %" PRIu64 "\n", total, ahead, held_row);

  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.max_retries = 1000000000u;
  // With 224 rays sharing the box pipe, each of them over a hundred box steps long,
  // the first rays finish some 20,000 cycles after the start
  b.watchdog_limit = 200000;
  b.axi.config.read_latency_min = 1;
  b.axi.config.read_latency_max = load.read_latency_max;
  b.axi.config.r_idle_pct = 0;
  b.global_reset(10);
  if (b.configure(setups)) {
    // Every port keeps four rays of every context waiting, and a refused ray goes to
    // the back of its context's queue on that port
    b.saturated = true;
    uint64_t sent = 0, missed = 0;
    b.on_cycle = [&]() {
      for (size_t i = 0; i < load.lanes.size(); i++) {
        const Lane &lane = load.lanes[i];
        for (uint32_t p = 0; p < kPorts && !b.dead(); p++) {
          while (b.waiting(p, lane.ctx) < kWaiting && !b.dead()) {
            RayRequest ray = chain_ray(b.rng, lane.ctx);
            ContextConfig config;
            config.root = chains[i].root;
            config.spill_base = spill_base(lane.ctx);
            Model model(b.memory);
            if (model.predict(config, ray).instance_entries != chains[i].entries) missed++;
            sent++;
            b.send(p, ray);
          }
        }
      }
    };
    const uint64_t until = b.cycle + load.cycles;
    b.run_until([&b, until]() { return b.cycle >= until; }, load.cycles + 1000, "the end of the saturated run");
    b.on_cycle = nullptr;
    printf("  cycle %" PRIu64 ": %u rays finished, %u open\n", b.cycle, b.checked_rays, b.open_rays());
    b.wait_all_done(400000);
    b.check_quiet(true);

    printf("  %u rays checked against the model in %" PRIu64 " cycles, %" PRIu64 " RETRY\n", b.checked_rays, b.cycle,
           b.retries_total);
    printf("  %" PRIu64 " rays sent, %" PRIu64 " of them missing an instance leaf of their chain in the model\n", sent,
           missed);
    b.expect(missed == 0, std::to_string(missed) + " of " + std::to_string(sent) +
                              " rays do not pass every instance leaf of their chain");
    b.expect(b.retries_total > 0, "admission never answered RETRY, so the ports were not saturated");
  }

  // The waits are asserted as they happen, and their largest values are judged
  // again here against the rows of this weight set
  std::string text = b.end_simulation();
  struct Figure {
    const char *line;
    const char *key;
    uint64_t bound;
    const char *what;
  };
  const Figure figures[] = {
      {"bound-check: held record", "max=", held_row, "held record wait"},
      {"wait-check: path=held ", "max=", kWaitBound, "held record path wait"},
      {"wait-check: path=object ", "max=", kWaitBound, "object-space queue wait"},
      {"wait-check: path=box-reissue ", "max=", kWaitBound, "box reissue wait"},
      {"wait-check: path=leaf-reissue ", "max=", kWaitBound, "leaf reissue wait"},
      {"wait-check: path=commit ", "max=", kWaitBound, "divide list wait"},
      {"wait-check: list=setup ", "max=", kWaitBound, "setup list wait"},
      {"wait-check: list=box ", "max=", kWaitBound, "box list wait"},
      {"wait-check: list=leaf ", "max=", kWaitBound, "leaf list wait"},
      {"wait-check: deep ", "max=", kWaitBound, "deep wait"},
      {"wait-check: resumed ", "max=", kWaitBound, "resumed wait"},
      {"wait-check: violations=", "violations=", 0, "waits past 511 cycles"},
  };
  for (const Figure &f : figures) {
    uint64_t value = 0;
    if (!checker_value(text, f.line, f.key, value)) {
      b.fail(std::string("the checkers printed no figure for the ") + f.what);
      continue;
    }
    printf("  %s: %" PRIu64 " (bound %" PRIu64 ")\n", f.what, value, f.bound);
    b.expect(value <= f.bound, std::string(f.what) + " reached " + std::to_string(value) + ", bound " +
                                   std::to_string(f.bound));
  }
  uint64_t pause = 0;
  if (checker_value(text, "bound-check: held record", "instance step pause max=", pause)) {
    printf("  instance step pause: %" PRIu64 " (asserted by the checker)\n", pause);
  } else {
    b.fail("the checkers printed no figure for the instance step pause");
  }

  // The load reached what the test is about
  uint64_t held = 0, object = 0;
  if (!checker_value(text, "wait-check: path=held ", "issued=", held) ||
      !checker_value(text, "wait-check: path=object ", "issued=", object)) {
    b.fail("the wait checker printed no held or object path line");
  }
  printf("  %" PRIu64 " held record issues, %" PRIu64 " object-space setups\n", held, object);
  b.expect(object > 0, "no object-space setup was issued");
  b.expect(held > 0, "no instance record was held");
  return b.finish();
}

bool has_arg(int argc, char **argv, const char *arg) {
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], arg) == 0) return true;
  }
  return false;
}

}  // namespace

extern const char *const kHeldTests[];
const char *const kHeldTests[] = {"inst-alone", "inst-alone-deep", "inst-mix", nullptr};

int jrt_held_test(const char *which, uint64_t seed, int argc, char **argv) {
  const std::string test = which;
  Load load;
  if (test == "inst-alone") {
    load.lanes = {{3, 1, 5, 12}};
    seed = seed ? seed : 71;
  } else if (test == "inst-alone-deep") {
    load.lanes = {{3, 1, 7, 19}};
    load.read_latency_max = 100;
    seed = seed ? seed : 72;
  } else if (test == "inst-mix") {
    // A weight-1 context on an instanced chain and one to five more at weights drawn
    // from the seed, one in four of them on a chain without instances. A weight set
    // whose setup limits put more than the checker's 23 records ahead of a held
    // record is drawn again.
    seed = seed ? seed : 6;
    Random draw(seed * 1000003 + 29);
    for (unsigned tries = 0; tries < 1000; tries++) {
      std::vector<unsigned> all(kContexts);
      for (unsigned c = 0; c < kContexts; c++) all[c] = c;
      const unsigned count = 2 + draw.below(5);
      for (unsigned i = 0; i < count; i++) std::swap(all[i], all[i + draw.below(kContexts - i)]);
      load.lanes.clear();
      uint32_t total = 0;
      for (unsigned i = 0; i < count; i++) {
        Lane lane;
        lane.ctx = all[i];
        lane.weight = i == 0 ? 1 : 1 + draw.below(15);
        lane.top_nodes = 5 + draw.below(3);
        lane.blas_nodes = i == 0 || draw.below(4) ? 12 + draw.below(8) : 0;
        if (!lane.blas_nodes) lane.top_nodes = 8 + draw.below(8);
        total += lane.weight;
        load.lanes.push_back(lane);
      }
      unsigned rays = 0;
      for (const Lane &lane : load.lanes) rays += setup_rays(lane.weight, total);
      if (rays <= kCheckerAhead + 1) break;
      load.lanes.clear();
    }
    if (load.lanes.empty()) {
      printf("top-%s: seed %" PRIu64 " gives no weight set within the checker's row\n", which, seed);
      return 1;
    }
  } else {
    printf("unknown held-record test %s\n", which);
    return 2;
  }
  if (has_arg(argc, argv, "+long")) load.cycles *= 10;
  return run_load("top-" + test, seed, argc, argv, load);
}
