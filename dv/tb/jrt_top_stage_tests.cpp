// Top-level tests of deep rays under the worst staging and stack fill loads
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

constexpr unsigned kPoolBlocks = 40;
constexpr unsigned kShareBlocks = 24;
constexpr unsigned kCapSum = 32;

uint64_t scene_base(unsigned ctx) { return 0x2000000000ull + 0x100000000ull * ctx; }
uint64_t spill_area(unsigned ctx) { return 0xA000000000ull + 0x1000000ull * ctx; }

// Staging limits of the specification's pool rule, from the effective weights (0 for a
// context that is not counted): a share of floor(24 w / W) + 1, then the idle blocks split
// by floor(idle w / W), and the blocks left over one each to the largest remainders
// idle w mod W, the lower context first on a tie
std::vector<unsigned> pool_limits(const std::vector<unsigned> &weights) {
  unsigned total = 0;
  for (unsigned w : weights) total += w;
  std::vector<unsigned> limits(weights.size(), 0);
  if (total == 0) return limits;
  unsigned shares = 0;
  for (size_t c = 0; c < weights.size(); c++) {
    if (!weights[c]) continue;
    limits[c] = kShareBlocks * weights[c] / total + 1;
    shares += limits[c];
  }
  unsigned idle = shares < kPoolBlocks ? kPoolBlocks - shares : 0;
  unsigned parts = 0;
  std::vector<std::pair<unsigned, size_t>> remainders;
  for (size_t c = 0; c < weights.size(); c++) {
    if (!weights[c]) continue;
    limits[c] += idle * weights[c] / total;
    parts += idle * weights[c] / total;
    remainders.push_back({idle * weights[c] % total, c});
  }
  std::sort(remainders.begin(), remainders.end(), [](const std::pair<unsigned, size_t> &a,
                                                     const std::pair<unsigned, size_t> &b) {
    return a.first != b.first ? a.first > b.first : a.second < b.second;
  });
  for (size_t i = 0; i < remainders.size() && parts < idle; i++, parts++) limits[remainders[i].second]++;
  return limits;
}

// A random weight set over the given contexts with W from 25 to 61, in which the first
// context has weight 1 and a staging limit of exactly one block
std::vector<unsigned> one_block_weights(Random &rng, const std::vector<unsigned> &contexts, unsigned max_weight) {
  std::vector<unsigned> weights(kContexts, 0);
  for (unsigned tries = 0; tries < 100000; tries++) {
    std::fill(weights.begin(), weights.end(), 0);
    unsigned total = 0;
    for (size_t i = 0; i < contexts.size(); i++) {
      weights[contexts[i]] = i == 0 ? 1 : 1 + rng.below(max_weight);
      total += weights[contexts[i]];
    }
    if (total < 25 || total > 61) continue;
    std::vector<unsigned> limits = pool_limits(weights);
    if (limits[contexts[0]] == 1) return weights;
  }
  return std::vector<unsigned>(kContexts, 0);
}

// Wide opaque triangles stacked along z. The chain build makes the three farthest of
// each node its leaves and the rest its inner child, so a ray going up z enters the
// inner child first and pushes three leaves at every node.
Scene chain_scene(unsigned triangles, Random &rng) {
  Scene scene;
  scene.name = "stage-chain";
  double z = 1000.0;
  for (unsigned i = 0; i < triangles; i++) {
    z += 4.0 + rng.range(0.0, 8.0);
    Triangle t;
    const float corners[3][3] = {{-70.0f, -60.0f, float(z)},
                                 {70.0f, -60.0f, float(z + rng.range(0.0, 0.5))},
                                 {float(rng.range(-10.0, 10.0)), 70.0f, float(z + 0.5)}};
    for (int v = 0; v < 3; v++) {
      for (int a = 0; a < 3; a++) t.v[v][a] = corners[v][a];
    }
    t.primitive = i;
    t.opaque = true;
    scene.world.push_back(t);
  }
  return scene;
}

// Near the z axis from below the chain, so the ray walks every node of it
RayRequest deep_ray(Random &rng, unsigned ctx) {
  uint32_t org[3] = {fp_bits(float(rng.range(-4.0, 4.0))), fp_bits(float(rng.range(-4.0, 4.0))),
                     fp_bits(float(rng.range(-300.0, 0.0)))};
  uint32_t dir[3] = {fp_bits(float(rng.range(-0.002, 0.002))), fp_bits(float(rng.range(-0.002, 0.002))), kOne};
  return RayRequest::make(org, dir, 0, kPosInf, 0, ctx, 0, 0xFF);
}

std::string block_text(const uint64_t entries[8]) {
  std::string text;
  char word[24];
  for (unsigned i = 0; i < 8; i++) {
    snprintf(word, sizeof word, "%s%016" PRIx64, i ? " " : "", entries[i]);
    text += word;
  }
  return text;
}

// Spill writes against the model. Each ray's blocks are unique to it, so a write names
// its ray by context, block number and content. The ray's blocks must leave in the
// order it staged them, all from one slot.
class BlockCheck {
 public:
  explicit BlockCheck(Bench &bench) : b_(bench) {}

  // Claims the blocks of a candidate ray; false, with nothing claimed, when one of
  // them is already another ray's or the ray stages one block twice
  bool claim(uint32_t ctx, const Prediction &prediction) {
    std::set<std::vector<uint64_t>> own;
    for (const SpillBlock &s : prediction.spills) {
      std::vector<uint64_t> k = key(ctx, s.block, s.entries);
      if (claimed_.count(k) || !own.insert(k).second) return false;
    }
    claimed_.insert(own.begin(), own.end());
    return true;
  }

  void expect_ray(uint32_t tag, uint32_t ctx, const Prediction &prediction) {
    Ray &ray = rays_[tag];
    ray.ctx = ctx;
    ray.status = prediction.final.status;
    ray.spills = prediction.spills;
    ray.seen.assign(prediction.spills.size(), false);
    for (size_t i = 0; i < prediction.spills.size(); i++) {
      const SpillBlock &s = prediction.spills[i];
      owner_[key(ctx, s.block, s.entries)] = {tag, unsigned(i)};
    }
  }

  void observe(const AxiSpillWrite &write) {
    writes_++;
    uint64_t entries[8];
    for (unsigned i = 0; i < 8; i++) entries[i] = write.data[2 * i] | (uint64_t(write.data[2 * i + 1]) << 32);
    std::string where = "spill write of context " + std::to_string(write.ctx) + " slot " +
                        std::to_string(write.slot) + " block " + std::to_string(write.block) + " (AW at cycle " +
                        std::to_string(write.address_cycle) + ")";
    auto found = owner_.find(key(write.ctx, write.block, entries));
    if (found == owner_.end()) {
      report(where + " is no block the model stages for any ray of the context: got " + block_text(entries));
      return;
    }
    uint32_t tag = found->second.first;
    unsigned index = found->second.second;
    Ray &ray = rays_[tag];
    where = "tag " + std::to_string(tag) + " " + where;
    if (ray.seen[index]) {
      report(where + " is written a second time (spill " + std::to_string(index) + " of " +
             std::to_string(ray.spills.size()) + ")");
      return;
    }
    if (ray.slot < 0) ray.slot = int(write.slot);
    if (ray.slot != int(write.slot)) {
      report(where + " comes from another slot than the ray's earlier blocks (slot " + std::to_string(ray.slot) +
             ")");
    }
    int open = ray.first_open();
    if (open >= 0 && unsigned(open) != index) {
      overtaken_++;
      report(where + " leaves ahead of block " + std::to_string(ray.spills[open].block) +
             ", which the ray staged before it: expected spill " + std::to_string(open) + ", got spill " +
             std::to_string(index) + " of " + std::to_string(ray.spills.size()));
    }
    ray.seen[index] = true;
    matched_++;
  }

  // Every block of a ray that finished as the model says must have been written
  void finish() {
    unsigned spilling = 0;
    for (const auto &item : rays_) {
      const Ray &ray = item.second;
      if (!ray.spills.empty()) spilling++;
      int open = ray.first_open();
      auto final = b_.final_by_tag.find(item.first);
      if (open < 0 || final == b_.final_by_tag.end() || final->second != ray.status) continue;
      unsigned missing = 0;
      for (bool seen : ray.seen) missing += seen ? 0 : 1;
      report("tag " + std::to_string(item.first) + " of context " + std::to_string(ray.ctx) + ": " +
             std::to_string(missing) + " of its " + std::to_string(ray.spills.size()) +
             " spill blocks never written, the first is block " + std::to_string(ray.spills[open].block) + ": " +
             block_text(ray.spills[open].entries));
    }
    if (reported_ > kReports) b_.fail(std::to_string(reported_ - kReports) + " further spill checks failed");
    printf("  %zu rays, %u of them spilling, %" PRIu64 " spill writes, %" PRIu64 " matched the model, %u out of "
           "order\n",
           rays_.size(), spilling, writes_, matched_, overtaken_);
    b_.expect(spilling == rays_.size(), std::to_string(rays_.size() - spilling) + " rays do not spill");
    b_.expect(matched_ > 0, "no spill write was checked");
  }

 private:
  struct Ray {
    uint32_t ctx = 0, status = 0;
    int slot = -1;
    std::vector<SpillBlock> spills;
    std::vector<bool> seen;
    int first_open() const {
      for (size_t i = 0; i < seen.size(); i++) {
        if (!seen[i]) return int(i);
      }
      return -1;
    }
  };

  static std::vector<uint64_t> key(uint32_t ctx, unsigned block, const uint64_t entries[8]) {
    std::vector<uint64_t> k(entries, entries + 8);
    k.push_back(ctx);
    k.push_back(block);
    return k;
  }

  void report(const std::string &text) {
    if (reported_++ < kReports) b_.fail(text);
  }

  static constexpr unsigned kReports = 10;
  Bench &b_;
  std::map<uint32_t, Ray> rays_;
  std::map<std::vector<uint64_t>, std::pair<uint32_t, unsigned>> owner_;
  std::set<std::vector<uint64_t>> claimed_;
  unsigned reported_ = 0;
  uint64_t writes_ = 0, matched_ = 0;
  unsigned overtaken_ = 0;
};

struct StageContext {
  unsigned ctx = 0;
  unsigned weight = 1;
  unsigned cap = 2;
  unsigned triangles = 120;
  uint32_t waymask = 0xFF;
  unsigned rays = 0;
  // Rays the context keeps open, or all of them at once when 0
  unsigned in_flight = 0;
  // First cycle in which its rays are sent, counted from the start of the load
  uint64_t start = 0;
};

struct StageLoad {
  std::vector<StageContext> contexts;
  unsigned read_latency_min = 2;
  unsigned read_latency_max = 40;
  unsigned write_latency_min = 60;
  unsigned write_latency_max = 240;
  unsigned aw_ready_pct = 20;
  unsigned w_ready_pct = 50;
  unsigned b_idle_pct = 20;
  // Mid-run changes: every change_every cycles a new weight set, and with drains a
  // context is drained and enabled again at another weight
  uint64_t change_every = 0;
  bool drains = false;
  bool cap_changes = false;
  // Weights set in turn at the changes instead of drawn, by context
  std::vector<std::map<unsigned, unsigned>> weight_steps;
};

// A figure of the checkers' end-of-run lines: the number after key on the line that
// starts with line
bool figure(const std::string &text, const std::string &line, const std::string &key, uint64_t &value) {
  size_t at = text.find(line);
  if (at == std::string::npos) return false;
  size_t end = text.find('\n', at);
  size_t place = text.find(key, at);
  if (place == std::string::npos || (end != std::string::npos && place > end)) return false;
  value = strtoull(text.c_str() + place + key.size(), nullptr, 10);
  return true;
}

class StageRun {
 public:
  StageRun(const std::string &name, uint64_t seed, int argc, char **argv, const std::vector<StageLoad> &rounds)
      : b_(name, seed, argc, argv), rounds_(rounds), check_(b_), model_(b_.memory) {}

  int run() {
    printf("%s: seed %" PRIu64 "\n", b_.name.c_str(), b_.seed);

    // The specification's example of the pool rule
    std::vector<unsigned> example(kContexts, 0);
    example[0] = 15;
    example[1] = 1;
    std::vector<unsigned> limits = pool_limits(example);
    b_.expect(limits[0] == 37 && limits[1] == 3, "the pool rule gives limits " + std::to_string(limits[0]) + " and " +
                                                     std::to_string(limits[1]) + " for weights 15 and 1, not 37 and 3");

    for (size_t r = 0; r < rounds_.size() && !b_.dead(); r++) {
      load_ = rounds_[r];
      if (!bring_up(unsigned(r))) break;
      make_rays();
      if (!b_.dead()) drive();
      if (!b_.dead()) b_.check_quiet(true);
      if (!b_.dead()) summary();
      if (r + 1 < rounds_.size()) retire();
    }
    b_.axi.on_spill_write = nullptr;
    if (!b_.dead()) check_.finish();
    judge();
    return b_.finish();
  }

 private:
  struct Lane {
    StageContext config;
    std::vector<RayRequest> rays;
    std::vector<unsigned> predicted;
    unsigned sent = 0;
    unsigned open = 0;
    bool running = true;
    uint64_t first_spill = 0;
    uint64_t writes = 0, fills = 0;
  };

  // Each round loads new chains at addresses of its own, so its contexts start from a
  // cold cache, and the first round starts from reset
  bool bring_up(unsigned round) {
    lanes_.clear();
    std::vector<ContextSetup> setups(kContexts);
    std::vector<unsigned> weights(kContexts, 0);
    unsigned caps = 0;
    for (const StageContext &c : load_.contexts) {
      Scene scene = chain_scene(c.triangles, b_.rng);
      BuildOptions build;
      build.chain = true;
      build.max_leaf = 1;
      ContextSetup &s = setups[c.ctx];
      s.active = true;
      s.root = b_.load_scene(scene, build, scene_base(c.ctx) + 0x10000000ull * round, 1u << c.ctx);
      s.spill = spill_area(c.ctx);
      s.weight = c.weight;
      s.cap = c.cap;
      s.waymask = c.waymask;
      weights[c.ctx] = c.weight;
      caps += c.cap;
      Lane &lane = lanes_[c.ctx];
      lane.config = c;
      lane.writes = b_.axi.stats.writes_by_ctx[c.ctx];
      lane.fills = b_.axi.stats.fill_reads_by_ctx[c.ctx];
    }
    caps += kContexts - unsigned(load_.contexts.size());
    b_.expect(caps <= kCapSum, "the caps add up to " + std::to_string(caps) + ", over 32");
    printf("  round %u\n", round);
    report_limits(weights);
    if (round == 0) b_.global_reset(10);
    if (!b_.configure(setups)) return false;
    b_.axi.config.read_latency_min = load_.read_latency_min;
    b_.axi.config.read_latency_max = load_.read_latency_max;
    b_.axi.config.write_latency_min = load_.write_latency_min;
    b_.axi.config.write_latency_max = load_.write_latency_max;
    b_.axi.config.aw_ready_pct = load_.aw_ready_pct;
    b_.axi.config.w_ready_pct = load_.w_ready_pct;
    b_.axi.config.b_idle_pct = load_.b_idle_pct;
    b_.axi.on_spill_write = [this](const AxiSpillWrite &write) {
      check_.observe(write);
      auto found = lanes_.find(write.ctx & 15);
      if (found != lanes_.end() && !found->second.first_spill) found->second.first_spill = b_.cycle;
    };
    return !b_.dead();
  }

  // Drains every context of the round, so the next round may point it at a new chain
  void retire() {
    for (auto &item : lanes_) b_.command(item.first, JRT_CMD_DRAIN);
    for (auto &item : lanes_) {
      if (!b_.wait_state(item.first, JRT_STATE_DISABLED, 20000)) return;
    }
  }

  // Prints the limits of a weight set and notes whether one of them is one block
  void report_limits(const std::vector<unsigned> &weights) {
    std::vector<unsigned> limits = pool_limits(weights);
    unsigned total = 0;
    std::string text;
    for (unsigned c = 0; c < kContexts; c++) {
      if (!weights[c]) continue;
      total += weights[c];
      text += " " + std::to_string(c) + ":" + std::to_string(weights[c]) + "/" + std::to_string(limits[c]);
      if (limits[c] == 1) one_block_sets_++;
    }
    printf("  cycle %" PRIu64 ": programmed W %u, context:weight/limit%s\n", b_.cycle, total, text.c_str());
  }

  // Every ray walks the whole chain and spills blocks that no other ray writes
  void make_rays() {
    unsigned rejected = 0;
    for (auto &item : lanes_) {
      Lane &lane = item.second;
      const unsigned ctx = lane.config.ctx;
      ContextConfig config;
      config.root = b_.setup[ctx].root;
      config.spill_base = b_.setup[ctx].spill;
      unsigned tries = 0;
      while (lane.rays.size() < lane.config.rays && tries++ < 20 * lane.config.rays + 100) {
        RayRequest ray = deep_ray(b_.rng, ctx);
        Prediction p = model_.predict(config, ray);
        if (p.spills.empty() || p.max_depth + 3 < lane.config.triangles || !check_.claim(ctx, p)) {
          rejected++;
          continue;
        }
        lane.rays.push_back(ray);
        predictions_.push_back(p);
        lane.predicted.push_back(unsigned(predictions_.size() - 1));
      }
      b_.expect(lane.rays.size() == lane.config.rays,
                "only " + std::to_string(lane.rays.size()) + " of " + std::to_string(lane.config.rays) +
                    " rays of context " + std::to_string(ctx) + " are deep with blocks of their own");
    }
    printf("  %u candidate rays left out as shallow or sharing a block\n", rejected);
  }

  void send_one(Lane &lane, uint64_t delay) {
    if (!lane.running || lane.sent >= lane.rays.size() || b_.dead()) return;
    unsigned index = lane.sent++;
    const Prediction &p = predictions_[lane.predicted[index]];
    uint32_t tag = b_.send(port_++ % kPorts, lane.rays[index], kAcceptAll, delay);
    check_.expect_ray(tag, lane.config.ctx, p);
    lane_of_[tag] = lane.config.ctx;
    lane.open++;
  }

  // Queues what each context may send now: all its rays at once, or up to its number
  // in flight once its start has come
  void top_up(uint64_t origin) {
    for (auto &item : lanes_) {
      Lane &lane = item.second;
      if (b_.cycle < origin + lane.config.start) continue;
      if (lane.config.in_flight == 0) {
        unsigned queued = 0;
        while (lane.running && lane.sent < lane.rays.size()) send_one(lane, queued++ / kPorts);
      } else {
        while (lane.running && lane.open < lane.config.in_flight && lane.sent < lane.rays.size()) send_one(lane, 0);
      }
    }
  }

  bool finished() const {
    for (const auto &item : lanes_) {
      if (item.second.sent < item.second.rays.size() || item.second.open) return false;
    }
    return true;
  }

  void drive() {
    const uint64_t origin = b_.cycle;
    b_.on_final = [this](uint32_t tag, uint32_t, uint64_t) {
      auto found = lane_of_.find(tag);
      if (found != lane_of_.end()) lanes_[found->second].open--;
    };
    uint64_t next_change = origin + load_.change_every;
    unsigned changes = 0;
    int drained = -1;
    while (!b_.dead() && !finished()) {
      top_up(origin);
      uint64_t mark = b_.cycle + 16;
      if (!b_.run_until([&]() { return finished() || b_.cycle >= mark; }, 1000000, "the staging load")) break;
      if (b_.cycle - origin > 2000000) {
        b_.fail("the staging load did not finish in 2,000,000 cycles");
        break;
      }
      if (!load_.change_every || b_.cycle < next_change || finished()) continue;
      next_change = b_.cycle + load_.change_every;
      if (change(changes, drained)) changes++;
    }
    b_.on_final = nullptr;
    b_.wait_all_done(400000);
    printf("  %u changes of weights, caps or states\n", changes);
  }

  // One mid-run change: a drained context comes back at a new weight, or the weights of
  // the running contexts are drawn again with a one-block context among them, and on
  // every third change a running context is drained
  bool change(unsigned number, int &drained) {
    bool slverr = false;
    if (drained >= 0) {
      Lane &lane = lanes_[unsigned(drained)];
      uint32_t state = 0;
      if (!b_.apb_read(JRT_CTX_REG(drained, JRT_CREG_STATE), state) || (state & 7) != JRT_STATE_DISABLED) return false;
      b_.set_belief(unsigned(drained), JRT_STATE_DISABLED);
      unsigned weight = 1 + b_.rng.below(15);
      b_.apb_write(JRT_CTX_REG(drained, JRT_CREG_WEIGHT), weight, slverr);
      b_.expect(!slverr, "WEIGHT write refused");
      b_.setup[drained].weight = weight;
      b_.command(unsigned(drained), JRT_CMD_ENABLE);
      lane.running = true;
      printf("  cycle %" PRIu64 ": context %d enabled again at weight %u\n", b_.cycle, drained, weight);
      drained = -1;
      log_weights();
      return true;
    }
    std::vector<unsigned> running;
    for (auto &item : lanes_) {
      if (item.second.running) running.push_back(item.first);
    }
    if (running.size() < 2) return false;
    std::rotate(running.begin(), running.begin() + b_.rng.below(unsigned(running.size())), running.end());
    std::vector<unsigned> weights;
    if (load_.weight_steps.empty()) {
      weights = one_block_weights(b_.rng, running, 15);
      if (weights[running[0]] == 0) {
        for (unsigned c : running) weights[c] = 1 + b_.rng.below(15);
      }
    } else {
      weights.assign(kContexts, 0);
      for (unsigned c : running) weights[c] = b_.setup[c].weight;
      for (const auto &step : load_.weight_steps[number % load_.weight_steps.size()]) weights[step.first] = step.second;
    }
    for (unsigned c : running) {
      b_.apb_write(JRT_CTX_REG(c, JRT_CREG_WEIGHT), weights[c], slverr);
      b_.expect(!slverr, "WEIGHT write refused");
      b_.setup[c].weight = weights[c];
    }
    if (load_.cap_changes) {
      // Caps move between 1 and 4 within the sum of 32, lowered ones first
      unsigned c = running[b_.rng.below(unsigned(running.size()))];
      unsigned cap = 1 + b_.rng.below(4);
      unsigned others = 0;
      for (unsigned k = 0; k < kContexts; k++) others += k == c ? 0 : b_.setup[k].cap;
      if (others + cap <= kCapSum) {
        b_.apb_write(JRT_CTX_REG(c, JRT_CREG_AXICAP), cap, slverr);
        b_.expect(!slverr, "AXICAP write refused");
        b_.setup[c].cap = cap;
        b_.axi.set_cap(c, cap);
        printf("  cycle %" PRIu64 ": AXICAP of context %u is %u\n", b_.cycle, c, cap);
      }
    }
    log_weights();
    if (load_.drains && number % 3 == 2) {
      unsigned c = running.back();
      lanes_[c].running = false;
      b_.command(c, JRT_CMD_DRAIN);
      drained = int(c);
      printf("  cycle %" PRIu64 ": context %u drains with %u rays open\n", b_.cycle, c, lanes_[c].open);
    }
    return true;
  }

  void log_weights() {
    std::vector<unsigned> weights(kContexts, 0);
    for (auto &item : lanes_) {
      if (item.second.running) weights[item.first] = b_.setup[item.first].weight;
    }
    report_limits(weights);
  }

  void summary() {
    printf("  %u rays in %" PRIu64 " cycles\n", b_.checked_rays, b_.cycle);
    for (auto &item : lanes_) {
      const Lane &lane = item.second;
      const unsigned c = item.first;
      uint64_t writes = b_.axi.stats.writes_by_ctx[c] - lane.writes;
      uint64_t fills = b_.axi.stats.fill_reads_by_ctx[c] - lane.fills;
      printf("  context %u: %u rays, %" PRIu64 " spill writes, %" PRIu64 " fills, first spill write at cycle %" PRIu64
             "\n",
             c, lane.sent, writes, fills, lane.first_spill);
      b_.expect(writes > 0 && fills > 0, "context " + std::to_string(c) + " did not spill and fill");
    }
    printf("  AW held back %" PRIu64 " cycles, W %" PRIu64 "\n", b_.axi.stats.aw_stalls, b_.axi.stats.w_stalls);
    b_.expect(b_.axi.error_log.empty(), std::to_string(b_.axi.error_log.size()) + " AXI error responses");
  }

  // The bounds are asserted as they happen, and their largest values are judged again
  // here, so a checker that printed a figure but did not stop is still caught
  void judge() {
    b_.expect(one_block_sets_ > 0, "no weight set gave a context a staging limit of one block");
    std::string text = b_.end_simulation();
    struct Bound {
      const char *line;
      const char *key;
      uint64_t bound;
      const char *what;
    };
    const Bound bounds[] = {
        {"bound-check: box gaps per wait", "staging pause max=", 26, "deep head kept out by reserved staging"},
        {"bound-check: deep row staging pause", "max=", 26, "staging pause cycles in one deep wait"},
        {"bound-check: staging release", "staging release max=", 24, "reserved staging block held"},
        {"bound-check: staging release", "fill landing max=", 26, "stack fill landing after its last beat"},
        {"bound-check: box gaps per wait", "gaps per wait max=", 16, "landing gaps in one box wait"},
        {"wait-check: list=box", "max=", 511, "box wait"},
        {"wait-check: deep", "max=", 511, "deep wait"},
        {"wait-check: violations=", "violations=", 0, "waits past the bound"},
    };
    for (const Bound &f : bounds) {
      uint64_t value = 0;
      if (!figure(text, f.line, f.key, value)) {
        b_.fail(std::string("the checkers printed no figure for ") + f.what);
        continue;
      }
      printf("  %s: %" PRIu64 " (bound %" PRIu64 ")\n", f.what, value, f.bound);
      b_.expect(value <= f.bound, std::string(f.what) + " reached " + std::to_string(value) + ", bound " +
                                      std::to_string(f.bound));
    }
    uint64_t deep_issued = 0;
    if (!figure(text, "wait-check: deep", "issued=", deep_issued)) {
      b_.fail("the wait checker printed no count of deep issues");
    } else {
      b_.expect(deep_issued > 0, "the wait checker timed no deep ray");
    }
  }

  Bench b_;
  std::vector<StageLoad> rounds_;
  StageLoad load_;
  BlockCheck check_;
  Model model_;
  std::map<unsigned, Lane> lanes_;
  std::vector<Prediction> predictions_;
  std::map<uint32_t, unsigned> lane_of_;
  unsigned port_ = 0;
  unsigned one_block_sets_ = 0;
};

// Distinct context numbers, drawn from the seed
std::vector<unsigned> pick_contexts(Random &rng, unsigned count) {
  std::vector<unsigned> all(kContexts);
  for (unsigned c = 0; c < kContexts; c++) all[c] = c;
  for (unsigned i = 0; i < count; i++) std::swap(all[i], all[i + rng.below(kContexts - i)]);
  all.resize(count);
  return all;
}

// Caps from 1 to 4 whose sum with the idle contexts' caps of 1 stays within 32
void random_caps(Random &rng, std::vector<StageContext> &contexts, unsigned low, unsigned high) {
  unsigned budget = kCapSum - (kContexts - unsigned(contexts.size()));
  for (size_t i = 0; i < contexts.size(); i++) {
    unsigned left = unsigned(contexts.size() - i - 1);
    unsigned cap = low + rng.below(high - low + 1);
    contexts[i].cap = std::max(1u, std::min(cap, budget - left));
    budget -= contexts[i].cap;
  }
}

StageLoad weighted_load(Random &rng, unsigned count, unsigned max_weight, unsigned rays) {
  StageLoad load;
  std::vector<unsigned> contexts = pick_contexts(rng, count);
  std::vector<unsigned> weights = one_block_weights(rng, contexts, max_weight);
  for (unsigned c : contexts) {
    StageContext s;
    s.ctx = c;
    s.weight = std::max(1u, weights[c]);
    s.triangles = 90 + rng.below(60);
    s.rays = rays;
    load.contexts.push_back(s);
  }
  random_caps(rng, load.contexts, 1, 4);
  return load;
}

// One round of a test: its contexts, weights, caps and memory
StageLoad stage_round(const std::string &which, Random &draw) {
  StageLoad load;
  if (which == "stage-weights") {
    // Four to seven contexts, W from 25 to 61 and a weight-1 context at one block,
    // every ray sent at once into a cold cache, slow writes and AWREADY mostly low
    load = weighted_load(draw, 4 + draw.below(4), 15, 0);
    load.contexts[0].rays = 90;
    const unsigned others = unsigned(load.contexts.size()) - 1;
    for (size_t i = 1; i < load.contexts.size(); i++) load.contexts[i].rays = 240 / others;
  } else if (which == "stage-cold") {
    // Every context's first rays miss together: sixteen contexts at W from 25 to 61,
    // each with a chain of its own and its rays queued in the same cycles
    load = weighted_load(draw, kContexts, 7, 20);
    load.read_latency_min = 30;
    load.read_latency_max = 90;
  } else if (which == "stage-landing") {
    // The one-block context pops its stack while weight-15 contexts keep pushing: its
    // fills come back fast and land between their box steps
    unsigned fourth = 1;
    for (unsigned tries = 0; tries < 100; tries++) {
      fourth = 1 + draw.below(15);
      std::vector<unsigned> weights(kContexts, 0);
      weights[1] = 1;
      weights[6] = weights[9] = 15;
      weights[12] = fourth;
      if (pool_limits(weights)[1] == 1) break;
    }
    load.contexts = {{1, 1, 3, 150, 0xFF, 80, 24, 0},
                     {6, 15, 4, 120, 0xFF, 160, 32, 1500},
                     {9, 15, 4, 120, 0xFF, 160, 32, 1500},
                     {12, fourth, 4, 120, 0xFF, 120, 24, 1500}};
    load.read_latency_min = 2;
    load.read_latency_max = 8;
    load.write_latency_min = 10;
    load.write_latency_max = 60;
    load.aw_ready_pct = 60;
  } else if (which == "stage-reissue") {
    // One cache way per context and chains longer than a way, so nodes are missed
    // again and again and the rays chained on each miss come back as a stream
    load = weighted_load(draw, 5, 15, 36);
    for (size_t i = 0; i < load.contexts.size(); i++) {
      load.contexts[i].waymask = 1u << i;
      load.contexts[i].triangles = 150 + draw.below(60);
    }
    load.read_latency_min = 40;
    load.read_latency_max = 120;
  } else if (which == "stage-change") {
    // Weights, caps and states change every 1,500 cycles under a streaming deep load
    load = weighted_load(draw, 6, 15, 70);
    for (StageContext &c : load.contexts) c.in_flight = 24;
    load.change_every = 1500;
    load.drains = true;
    load.cap_changes = true;
  } else if (which == "stage-lower") {
    // A weight-15 context with 32 deep rays open is lowered to weight 1, so its staging
    // limit drops to one block while it still holds the slots of its old share, and
    // some changes later it is raised again
    load.contexts = {{3, 15, 4, 120, 0xFF, 300, 32, 0},
                     {5, 15, 4, 120, 0xFF, 200, 24, 0},
                     {8, 15, 4, 120, 0xFF, 200, 24, 0},
                     {11, 1, 3, 120, 0xFF, 60, 8, 0}};
    load.change_every = 2500;
    load.weight_steps = {{{3, 1}}, {{3, 15}}, {{3, 1}, {5, 1}}, {{3, 15}, {5, 15}}};
    load.write_latency_min = 20;
    load.write_latency_max = 90;
    load.aw_ready_pct = 50;
  } else if (which == "stage-capone") {
    // A cap of one everywhere, writes 150 to 400 cycles late and AWREADY seldom high
    load = weighted_load(draw, 5, 15, 40);
    for (StageContext &c : load.contexts) c.cap = 1;
    load.write_latency_min = 150;
    load.write_latency_max = 400;
    load.aw_ready_pct = 10;
    load.w_ready_pct = 40;
  }
  return load;
}

}  // namespace

int jrt_stage_test(const std::string &which, uint64_t seed, int argc, char **argv) {
  static const struct {
    const char *name;
    unsigned rounds;
  } kRounds[] = {{"stage-weights", 3}, {"stage-cold", 2},   {"stage-landing", 1},
                 {"stage-reissue", 2}, {"stage-change", 1}, {"stage-lower", 1},
                 {"stage-capone", 2}};
  bool long_form = false;
  for (int i = 1; i < argc; i++) long_form = long_form || std::string(argv[i]) == "+long";

  // Loads are drawn from their own stream, so the bench's stream stays the seed's
  Random draw(seed * 1000003 + 17);
  std::vector<StageLoad> rounds;
  for (const auto &test : kRounds) {
    if (which != test.name) continue;
    for (unsigned r = 0; r < test.rounds * (long_form ? 2 : 1); r++) {
      StageLoad load = stage_round(which, draw);
      if (load.contexts.empty() || load.contexts[0].weight == 0) {
        printf("top-%s: seed %" PRIu64 " gives no weight set with a one-block context\n", which.c_str(), seed);
        return 1;
      }
      rounds.push_back(load);
    }
  }
  if (rounds.empty()) {
    printf("unknown stage test %s\n", which.c_str());
    return 2;
  }
  StageRun run("top-" + which, seed, argc, argv, rounds);
  return run.run();
}
