// Fair-share, isolation, bounded-wait and paced throughput measurements of jrt_top, and two smoke tests
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

int g_argc = 0;
char **g_argv = nullptr;

constexpr unsigned kOnChipEntries = 8;
constexpr uint64_t kWindow = 10000;
constexpr uint64_t kWaitTarget = 511;

uint64_t scene_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

const char *verdict(bool met) { return met ? "PASS" : "MISS"; }

// Rays aimed at a point on a random triangle, at a random point of the scene's volume,
// or from outside the scene away from it, which takes one box step
enum class Aim { kTriangle, kVolume, kAway };

struct Stream {
  unsigned ctx = 0;
  Scene scene;
  uint64_t root = 0;
  size_t records = 0;
  Aim aim = Aim::kTriangle;
};

Stream load_stream(Bench &b, unsigned ctx, unsigned triangles, unsigned leaf, Aim aim, uint64_t seed) {
  Stream s;
  s.ctx = ctx;
  s.aim = aim;
  SceneOptions scene_options;
  scene_options.kind = SceneKind::kSoup;
  scene_options.seed = seed;
  scene_options.triangles = triangles;
  s.scene = make_scene(scene_options);
  BuildOptions build;
  build.max_leaf = leaf;
  Image image;
  s.root = b.load_scene(s.scene, build, scene_base(ctx), 1u << ctx, &image);
  s.records = image.memory.records().size();
  return s;
}

RayRequest random_ray(const Stream &s, Random &rng) {
  double extent = s.scene.extent();
  double radius = 1.5 * extent + 1;
  double from[3], to[3];
  for (double &c : from) c = rng.range(-radius, radius);
  if (s.aim == Aim::kTriangle) {
    const Triangle &t = s.scene.world[rng.below(uint32_t(s.scene.world.size()))];
    double a = rng.unit(), c = rng.unit();
    if (a + c > 1) {
      a = 1 - a;
      c = 1 - c;
    }
    for (int i = 0; i < 3; i++) to[i] = (1 - a - c) * t.v[0][i] + a * t.v[1][i] + c * t.v[2][i];
  } else if (s.aim == Aim::kVolume) {
    for (double &c : to) c = rng.range(-0.8 * extent, 0.8 * extent);
  } else {
    double length = std::sqrt(from[0] * from[0] + from[1] * from[1] + from[2] * from[2]);
    double scale = (radius + 2 * extent) / std::max(length, 1.0);
    for (int i = 0; i < 3; i++) {
      from[i] *= scale;
      to[i] = 2 * from[i];
    }
  }
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = fp_bits(float(from[i]));
    dir[i] = fp_bits(float(to[i] - from[i]));
  }
  return RayRequest::make(org, dir, 0, kPosInf, 0, s.ctx, 0, 0xFF);
}

// Keeps a set number of rays of each stream open, sending them on its ports in turn.
// Rays whose stack would leave the chip are drawn again, because spill and fill are
// not what these measurements are about. Open counts stay near the slot quotas, so
// few rays come back with RETRY and no port is clogged with retried rays.
class Feeder {
 public:
  explicit Feeder(Bench &bench) : bench_(bench), model_(bench.memory) {}

  void add_lane(const Stream &stream, const std::vector<unsigned> &ports, unsigned open) {
    lanes_.push_back({&stream, ports, open, 0, 0});
  }

  void set_running(bool running) { running_ = running; }

  void tick() {
    if (!running_) return;
    for (size_t i = 0; i < lanes_.size(); i++) {
      Lane &lane = lanes_[i];
      while (lane.open < lane.target && !bench_.dead()) send(i);
    }
  }

  void finished(uint32_t tag) {
    auto found = lane_of_.find(tag);
    if (found == lane_of_.end()) return;
    lanes_[found->second].open--;
    lane_of_.erase(found);
  }

  // Box steps plus triangle tests of each tag's prediction, and its context
  std::map<uint32_t, unsigned> service;
  std::map<uint32_t, unsigned> context_of;
  unsigned redrawn = 0;

 private:
  struct Lane {
    const Stream *stream;
    std::vector<unsigned> ports;
    unsigned target;
    unsigned open;
    unsigned next_port;
  };

  void send(size_t index) {
    Lane &lane = lanes_[index];
    const Stream &s = *lane.stream;
    ContextConfig config;
    config.root = s.root;
    config.spill_base = spill_base(s.ctx);
    RayRequest ray = random_ray(s, bench_.rng);
    Prediction p = model_.predict(config, ray);
    for (unsigned tries = 0; p.max_depth > kOnChipEntries && tries < 1000; tries++) {
      redrawn++;
      ray = random_ray(s, bench_.rng);
      p = model_.predict(config, ray);
    }
    unsigned port = lane.ports[lane.next_port++ % lane.ports.size()];
    uint32_t tag = bench_.send(port, ray, kAcceptAll);
    service[tag] = p.box_steps + p.triangle_tests;
    context_of[tag] = s.ctx;
    lane_of_[tag] = index;
    lane.open++;
  }

  Bench &bench_;
  Model model_;
  std::vector<Lane> lanes_;
  std::map<uint32_t, size_t> lane_of_;
  bool running_ = true;
};

// One counter of each context, read back to back. Each read takes two cycles, so
// reads made at equal offsets from two window edges span exactly the edges' distance.
bool read_counters(Bench &b, const std::vector<unsigned> &contexts, uint32_t offset,
                   std::vector<uint32_t> &values, std::vector<uint64_t> &cycles) {
  values.assign(contexts.size(), 0);
  cycles.assign(contexts.size(), 0);
  for (size_t i = 0; i < contexts.size(); i++) {
    cycles[i] = b.cycle;
    if (!b.apb_read(JRT_CNT_REG(contexts[i], offset), values[i])) return false;
  }
  return true;
}

bool run_to(Bench &b, uint64_t cycle) {
  while (b.cycle < cycle && !b.dead()) b.step();
  return !b.dead();
}

std::vector<ContextSetup> setups_for(const std::vector<Stream> &streams) {
  std::vector<ContextSetup> setups(kContexts);
  for (const Stream &s : streams) {
    ContextSetup &c = setups[s.ctx];
    c.active = true;
    c.root = s.root;
    c.spill = spill_base(s.ctx);
    c.cap = 5;
  }
  return setups;
}

// Caps of 8 for the active contexts, with every other context's cap at zero to make room
bool raise_caps(Bench &b, const std::vector<Stream> &streams) {
  bool active[kContexts] = {};
  for (const Stream &s : streams) active[s.ctx] = true;
  bool ok = true, slverr = false;
  for (int pass = 0; pass < 2 && ok; pass++) {
    for (unsigned c = 0; c < kContexts && ok; c++) {
      if (active[c] != (pass == 1)) continue;
      uint32_t cap = active[c] ? 8 : 0;
      ok = b.apb_write(JRT_CTX_REG(c, JRT_CREG_AXICAP), cap, slverr);
      b.expect(ok && !slverr, "AXICAP write for context " + std::to_string(c));
      b.axi.set_cap(c, cap);
      b.setup[c].cap = cap;
    }
  }
  return ok && !b.dead();
}

void prepare(Bench &b) {
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.max_retries = 1000000000u;
  b.axi.config.read_latency_max = 20;
}

// Ends the run: stops the feeder, lets every ray finish and checks that nothing went wrong
bool settle(Bench &b, bool quiet_checks) {
  b.on_cycle = nullptr;
  if (!b.dead()) b.wait_all_done(4000000);
  if (quiet_checks) b.check_quiet(true);
  return !b.dead() && b.failures() == 0 && b.axi.violations.empty();
}

int no_figure(Bench &b, const char *what) {
  printf("%s: no figure, %s (%u failures)\n", b.name.c_str(), what, b.failures());
  b.fail("no figure measured");
  return b.finish();
}

// Slots a context may fill under the admission rules, counting its minimum
unsigned slot_quota(uint32_t weight, uint32_t total_weight, uint32_t min_slots) {
  unsigned share = (256 * weight + total_weight - 1) / total_weight;
  return std::max<unsigned>(share, min_slots);
}

// Every stream on every port, each kept eight rays above its quota
void saturate(Feeder &feeder, const std::vector<Stream> &streams, const std::vector<ContextSetup> &setups,
              uint32_t total_weight) {
  for (size_t i = 0; i < streams.size(); i++) {
    const ContextSetup &c = setups[streams[i].ctx];
    std::vector<unsigned> ports;
    for (unsigned p = 0; p < kPorts; p++) ports.push_back((unsigned(i) + p) % kPorts);
    feeder.add_lane(streams[i], ports, slot_quota(c.weight, total_weight, c.min_slots) + 8);
  }
}

// Fair share: weights 1, 2, 3 and 6 under saturation from every port
int fairness(uint64_t seed, bool smoke) {
  Bench b(smoke ? "top-share" : "measure-fairness", seed, g_argc, g_argv);
  prepare(b);
  const std::vector<unsigned> contexts = {0, 1, 2, 3};
  const uint32_t weights[4] = {1, 2, 3, 6};
  const uint32_t total_weight = 12;
  std::vector<Stream> streams;
  for (unsigned c : contexts) streams.push_back(load_stream(b, c, 96, 2, Aim::kVolume, seed + c));
  b.global_reset(10);

  // Two ways of their own and minimum slots at three quarters of each weighted share
  std::vector<ContextSetup> setups = setups_for(streams);
  for (unsigned c : contexts) {
    setups[c].weight = weights[c];
    setups[c].min_slots = 256 * weights[c] * 3 / (4 * total_weight);
    setups[c].waymask = 0x3u << (2 * c);
  }
  if (!b.configure(setups) || !raise_caps(b, streams)) return no_figure(b, "the contexts could not be configured");

  Feeder feeder(b);
  saturate(feeder, streams, setups, total_weight);
  b.on_cycle = [&feeder]() { feeder.tick(); };
  b.on_final = [&feeder](uint32_t tag, uint32_t, uint64_t) { feeder.finished(tag); };

  // Warm up, then read BOX_ISSUES at every window edge, and the other counters after them
  const unsigned windows = smoke ? 1 : 8;
  b.run(smoke ? 5000 : 20000);
  std::vector<uint32_t> escalations0, escalations1;
  std::vector<uint64_t> ignored;
  bool ok = read_counters(b, contexts, JRT_CNT_ESCALATIONS, escalations0, ignored);
  uint64_t reads0[4];
  for (unsigned c : contexts) reads0[c] = b.axi.stats.reads_by_ctx[c];
  uint64_t first_edge = b.cycle + 16;
  std::vector<std::vector<uint32_t>> issues(windows + 1), done(windows + 1), leaf(windows + 1);
  std::vector<std::vector<uint64_t>> read_at(windows + 1);
  uint32_t least_held[4] = {256, 256, 256, 256};
  for (unsigned k = 0; k <= windows && ok; k++) {
    ok = run_to(b, first_edge + k * kWindow) && read_counters(b, contexts, JRT_CNT_BOX_ISSUES, issues[k], read_at[k]);
    ok = ok && read_counters(b, contexts, JRT_CNT_RAYS_DONE, done[k], ignored);
    ok = ok && read_counters(b, contexts, JRT_CNT_LEAF_ISSUES, leaf[k], ignored);
    for (size_t i = 0; i < contexts.size() && ok; i++) {
      uint32_t held = 0;
      ok = b.apb_read(JRT_CTX_REG(contexts[i], JRT_CREG_IN_FLIGHT), held);
      least_held[i] = std::min(least_held[i], held);
    }
  }
  uint64_t reads[4];
  for (unsigned c : contexts) reads[c] = b.axi.stats.reads_by_ctx[c] - reads0[c];
  ok = ok && read_counters(b, contexts, JRT_CNT_ESCALATIONS, escalations1, ignored);
  if (!ok || !settle(b, smoke)) return no_figure(b, "the run did not finish cleanly");
  for (unsigned k = 1; k <= windows; k++) {
    for (size_t i = 0; i < contexts.size(); i++) {
      if (read_at[k][i] - read_at[k - 1][i] != kWindow) return no_figure(b, "a counter read missed its window edge");
    }
  }

  // Shares per window against weight / W
  double worst = 0, worst_absolute = 0;
  uint64_t all_issues = 0;
  for (unsigned k = 1; k <= windows; k++) {
    uint64_t sum = 0;
    uint32_t delta[4];
    for (size_t i = 0; i < 4; i++) {
      delta[i] = issues[k][i] - issues[k - 1][i];
      sum += delta[i];
    }
    all_issues += sum;
    printf("  window %u: box issues %u %u %u %u of %" PRIu64 ", shares", k, delta[0], delta[1], delta[2], delta[3], sum);
    for (size_t i = 0; i < 4; i++) {
      double want = double(weights[i]) / total_weight;
      double share = sum ? double(delta[i]) / double(sum) : 0;
      worst = std::max(worst, std::fabs(share / want - 1));
      worst_absolute = std::max(worst_absolute, std::fabs(share - want));
      printf(" %.4f", share);
    }
    printf(" (programmed 0.0833 0.1667 0.2500 0.5000)\n");
  }
  uint32_t escalated = 0;
  for (size_t i = 0; i < 4; i++) escalated += escalations1[i] - escalations0[i];
  printf("  rays done %u %u %u %u, leaf issues %u %u %u %u, fewest slots held at an edge %u %u %u %u\n",
         done[windows][0] - done[0][0], done[windows][1] - done[0][1], done[windows][2] - done[0][2],
         done[windows][3] - done[0][3], leaf[windows][0] - leaf[0][0], leaf[windows][1] - leaf[0][1],
         leaf[windows][2] - leaf[0][2], leaf[windows][3] - leaf[0][3], least_held[0], least_held[1],
         least_held[2], least_held[3]);
  printf("  memory reads while measuring %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64
         ", scene records %zu %zu %zu %zu, %u escalations, %u rays drawn again for their stack depth\n",
         reads[0], reads[1], reads[2], reads[3], streams[0].records, streams[1].records, streams[2].records,
         streams[3].records, escalated, feeder.redrawn);
  double rate = double(all_issues) / double(windows * kWindow);
  bool saturated = true;
  for (size_t i = 0; i < 4; i++) saturated = saturated && least_held[i] >= setups[contexts[i]].min_slots;

  if (smoke) {
    // A single window against the target
    b.expect(all_issues > 0, "no box issues at all");
    b.expect(saturated, "a context held fewer slots than its minimum at a window edge");
    b.expect(worst <= 0.05, "a context's box share is more than 5% away from its weight");
    printf("  worst share deviation %.1f%% of the programmed share, %.3f box issues per cycle\n", 100 * worst, rate);
    return b.finish();
  }
  if (!saturated) return no_figure(b, "a context held fewer slots than its minimum, so it was not saturated");
  printf("measure-fairness: worst box-share deviation %.2f%% of the programmed share (%.4f absolute) over %u windows "
         "of %" PRIu64 " cycles, %.3f box issues per cycle (target within 5%%): %s\n",
         100 * worst, worst_absolute, windows, kWindow, rate, verdict(worst <= 0.05));
  b.expect(worst <= 0.05, "box shares off their weights by more than 5%");
  return b.finish();
}

// Victim completion rate with and without three aggressors on disjoint ways
struct IsolationRun {
  bool valid = false;
  double rate = 0;
  uint32_t done = 0;
  uint64_t victim_reads = 0;
  uint64_t aggressor_reads = 0;
  double box_share = 0;       // victim box issues per cycle
  double divider_share = 0;   // the model's divides for the victim's rays over 6/9 per cycle
};

IsolationRun isolation_run(uint64_t seed, bool aggressors, bool smoke, unsigned victim_open, unsigned measure_cycles) {
  std::string name = smoke ? "top-isolation"
                           : "measure-isolation-" + std::to_string(victim_open) + (aggressors ? "-shared" : "-solo");
  Bench b(name, seed, g_argc, g_argv);
  prepare(b);
  std::vector<Stream> streams;
  streams.push_back(load_stream(b, 0, smoke ? 16 : 48, 4, Aim::kTriangle, seed));
  for (unsigned c = 1; c < 4; c++) streams.push_back(load_stream(b, c, 2048, 4, Aim::kTriangle, seed + c));
  b.global_reset(10);
  std::vector<ContextSetup> setups = setups_for(streams);
  setups[0].min_slots = 32;
  setups[0].waymask = 0x0F;
  for (unsigned c = 1; c < 4; c++) setups[c].waymask = 0xF0;
  IsolationRun out;
  if (!b.configure(setups) || !raise_caps(b, streams)) {
    b.finish();
    return out;
  }

  // The victim keeps a fixed number of rays open on port 0, and each aggressor fills its quota from its own port
  Feeder victim(b), others(b);
  victim.add_lane(streams[0], {0}, victim_open);
  for (unsigned c = 1; c < 4; c++) others.add_lane(streams[c], {c}, slot_quota(1, 4, 0) + 8);
  others.set_running(false);
  b.on_cycle = [&]() {
    victim.tick();
    others.tick();
  };
  bool measuring = false;
  uint64_t divides = 0;
  b.on_final = [&](uint32_t tag, uint32_t, uint64_t) {
    if (measuring && victim.context_of.count(tag)) divides += b.divides_by_tag[tag];
    victim.finished(tag);
    others.finished(tag);
  };
  uint64_t solo_reads = 0, shared_from = 0;
  if (smoke) {
    // Warm the victim's lines alone and check that a solo phase reads nothing
    b.run(4000);
    uint64_t before = b.axi.stats.reads_by_ctx[0];
    b.run(4000);
    solo_reads = b.axi.stats.reads_by_ctx[0] - before;
    shared_from = b.axi.stats.reads_by_ctx[0];
    others.set_running(true);
    b.run(2000);
  } else {
    others.set_running(aggressors);
    b.run(20000);
  }
  uint32_t done0 = 0, done1 = 0, box0 = 0, box1 = 0, held[4] = {};
  uint64_t reads0 = smoke ? shared_from : b.axi.stats.reads_by_ctx[0];
  uint64_t others0 = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0];
  uint64_t start = b.cycle;
  bool ok = b.apb_read(JRT_CNT_REG(0, JRT_CNT_RAYS_DONE), done0) && b.apb_read(JRT_CNT_REG(0, JRT_CNT_BOX_ISSUES), box0);
  measuring = true;
  ok = ok && run_to(b, start + measure_cycles) && b.apb_read(JRT_CNT_REG(0, JRT_CNT_RAYS_DONE), done1) &&
       b.apb_read(JRT_CNT_REG(0, JRT_CNT_BOX_ISSUES), box1);
  measuring = false;
  for (unsigned c = 0; c < 4 && ok; c++) ok = b.apb_read(JRT_CTX_REG(c, JRT_CREG_IN_FLIGHT), held[c]);
  out.victim_reads = b.axi.stats.reads_by_ctx[0] - reads0;
  out.aggressor_reads = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0] - others0;
  out.done = done1 - done0;
  out.rate = double(out.done) / double(measure_cycles);
  out.box_share = double(box1 - box0) / double(measure_cycles);
  out.divider_share = double(divides) / (double(measure_cycles) * 6.0 / 9.0);
  printf("  %u open, %s: victim finished %u rays in %u cycles (%.4f per cycle), used %.3f of the box issues and "
         "%.3f of the divider, victim reads %" PRIu64 ", aggressor reads %" PRIu64 ", slots held at the end %u %u %u %u\n",
         victim_open, aggressors ? "with aggressors" : "solo", out.done, measure_cycles, out.rate, out.box_share,
         out.divider_share, out.victim_reads, out.aggressor_reads, held[0], held[1], held[2], held[3]);
  if (smoke) {
    b.expect(solo_reads == 0, "the warmed victim read memory " + std::to_string(solo_reads) + " times on its own");
    b.expect(out.victim_reads == 0, "the warmed victim read memory " + std::to_string(out.victim_reads) +
                                        " times while the aggressors ran, so its lines were evicted");
    b.expect(out.done > 0, "the victim finished no ray while the aggressors ran");
    b.expect(out.aggressor_reads > 0, "the aggressors never missed, so they did not load the cache");
  }
  out.valid = ok && settle(b, smoke);
  b.finish();
  return out;
}

// The victim runs twice: with four rays open, which keeps its solo demand on the box
// pipe and the divider inside its quarter share, and with 32, which does not. The
// target is judged on the first, because no share-keeping scheduler can give a victim
// more than its share back once three equal contexts compete for it.
int isolation(uint64_t seed) {
  const unsigned cycles = 40000;
  const unsigned loads[2] = {4, 32};
  double kept[2] = {};
  bool inside[2] = {};
  for (unsigned i = 0; i < 2; i++) {
    IsolationRun solo = isolation_run(seed, false, false, loads[i], cycles);
    IsolationRun shared = solo.valid ? isolation_run(seed, true, false, loads[i], cycles) : IsolationRun();
    if (!solo.valid || !shared.valid || solo.done == 0) {
      printf("measure-isolation: no figure, a run did not finish cleanly or the victim finished nothing solo\n");
      printf("measure-isolation: 0 passed, 1 failed\n");
      return 1;
    }
    kept[i] = shared.rate / solo.rate;
    inside[i] = solo.box_share <= 0.25 && solo.divider_share <= 0.25;
    printf("  %u open: victim keeps %.1f%% of its solo completion rate (%.4f of %.4f rays per cycle), solo demand "
           "%s its share\n",
           loads[i], 100 * kept[i], shared.rate, solo.rate, inside[i] ? "inside" : "above");
  }
  if (!inside[0]) {
    printf("measure-isolation: no figure, the light victim load already needs more than its share when solo\n");
    printf("measure-isolation: 0 passed, 1 failed\n");
    return 1;
  }
  bool met = kept[0] >= 0.9;
  printf("measure-isolation: victim keeps %.1f%% of its solo completion rate with three aggressors on disjoint ways "
         "(target at least 90%%): %s\n",
         100 * kept[0], verdict(met));
  printf("measure-isolation: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

int isolation_smoke(uint64_t seed) { return isolation_run(seed, true, true, 32, 3000).valid ? 0 : 1; }

// Bounded wait: a weight-1 context with a long ready list against three of weight 15.
// Its box issues are sampled every second cycle, and the latency of each of its rays
// less the ray's own box steps and triangle tests bounds the sum of that ray's waits.
struct WaitRun {
  bool valid = false;
  uint64_t longest_gap = 0;
  uint64_t worst_excess = 0;
  uint64_t rises = 0;
  uint32_t escalations = 0;
  uint32_t held = 0;
  unsigned rays = 0;
};

WaitRun wait_run(uint64_t seed, Aim victim_aim, Aim others_aim, bool loaded, const char *label) {
  Bench b(std::string("measure-wait-") + label, seed, g_argc, g_argv);
  prepare(b);
  const unsigned victim = 3;
  std::vector<Stream> streams;
  for (unsigned c = 0; c < 4; c++) {
    streams.push_back(load_stream(b, c, 96, 2, c == victim ? victim_aim : others_aim, seed + c));
  }
  b.global_reset(10);
  std::vector<ContextSetup> setups = setups_for(streams);
  for (unsigned c = 0; c < 4; c++) setups[c].waymask = 0x3u << (2 * c);
  for (unsigned c = 0; c < 3; c++) setups[c].weight = 15;
  setups[victim].weight = 1;
  setups[victim].min_slots = 48;
  WaitRun out;
  if (!b.configure(setups) || !raise_caps(b, streams)) {
    b.finish();
    return out;
  }

  Feeder feeder(b);
  if (loaded) {
    saturate(feeder, streams, setups, 46);
  } else {
    feeder.add_lane(streams[victim], {0}, 1);
  }
  b.on_cycle = [&feeder]() { feeder.tick(); };
  bool sampling = false;
  b.on_final = [&](uint32_t tag, uint32_t status, uint64_t accepted) {
    feeder.finished(tag);
    if (!sampling || feeder.context_of[tag] != victim || (status != kHit && status != kMiss)) return;
    uint64_t latency = b.cycle - accepted;
    uint64_t service = feeder.service[tag];
    out.worst_excess = std::max(out.worst_excess, latency > service ? latency - service : 0);
    out.rays++;
  };

  b.run(20000);
  uint32_t escalations0 = 0, escalations1 = 0;
  bool ok = b.apb_read(JRT_CNT_REG(victim, JRT_CNT_ESCALATIONS), escalations0);

  // The issue behind a changed value came after the previous read and before this one
  sampling = true;
  const unsigned samples = 50000;
  uint32_t last_value = 0;
  uint64_t last_rise = 0, previous_read = 0;
  for (unsigned i = 0; i < samples && ok; i++) {
    uint64_t at = b.cycle;
    uint32_t value = 0;
    ok = b.apb_read(JRT_CNT_REG(victim, JRT_CNT_BOX_ISSUES), value);
    if (i > 0 && value != last_value) {
      if (out.rises > 0 && previous_read > last_rise) out.longest_gap = std::max(out.longest_gap, previous_read - last_rise);
      last_rise = at;
      out.rises++;
    }
    last_value = value;
    previous_read = at;
  }
  sampling = false;
  ok = ok && b.apb_read(JRT_CTX_REG(victim, JRT_CREG_IN_FLIGHT), out.held);
  ok = ok && b.apb_read(JRT_CNT_REG(victim, JRT_CNT_ESCALATIONS), escalations1);
  out.escalations = escalations1 - escalations0;
  out.valid = ok && settle(b, false) && out.rises >= 2 && out.rays > 0;
  printf("  %s rays: %" PRIu64 " box issue changes over %u samples, %u escalations, %u slots held, %u rays finished, "
         "longest stretch without a box issue %" PRIu64 " cycles, largest latency less service %" PRIu64 " cycles\n",
         label, out.rises, samples, out.escalations, out.held, out.rays, out.longest_gap, out.worst_excess);
  b.finish();
  return out;
}

// Three cases: long rays everywhere, which fills the box pipe and gives the lower
// bound; one-step victim rays against long rays, which bounds the victim's waits in
// all its lists together; and one-step rays everywhere, which loads only the divider
// and so bounds the setup list's wait on its own.
int wait_bound(uint64_t seed) {
  WaitRun deep = wait_run(seed, Aim::kVolume, Aim::kVolume, true, "long");
  WaitRun mixed = deep.valid ? wait_run(seed, Aim::kAway, Aim::kVolume, true, "one-step") : WaitRun();
  WaitRun setup = mixed.valid ? wait_run(seed, Aim::kAway, Aim::kAway, true, "setup-bound") : WaitRun();
  WaitRun alone = setup.valid ? wait_run(seed, Aim::kAway, Aim::kAway, false, "unloaded") : WaitRun();
  if (!deep.valid || !mixed.valid || !setup.valid || !alone.valid) {
    printf("measure-wait: no figure, a run did not finish cleanly or the weight-1 context did not progress\n");
    printf("measure-wait: 0 passed, 1 failed\n");
    return 1;
  }
  uint64_t lower = deep.longest_gap;
  uint64_t upper = mixed.worst_excess;
  bool shown = upper <= kWaitTarget;
  bool broken = lower > kWaitTarget;

  // A one-step ray waits in two lists. Beyond its idle latency, more than twice the
  // bound means one of them took longer, unless the fixed path itself slowed down.
  uint64_t beyond_idle = setup.worst_excess > alone.worst_excess ? setup.worst_excess - alone.worst_excess : 0;
  bool likely = beyond_idle > 2 * kWaitTarget;
  printf("  one-step rays with only the divider loaded spent up to %" PRIu64
         " cycles beyond their box step, and %" PRIu64 " cycles on an idle unit\n",
         setup.worst_excess, alone.worst_excess);
  printf("measure-wait: the weight-1 context's box list went at least %" PRIu64
         " cycles without an issue, and a one-step ray spent at most %" PRIu64
         " cycles waiting in all its lists together (target %" PRIu64 " per list): %s\n",
         lower, upper, kWaitTarget,
         shown    ? "PASS"
         : broken ? "MISS"
         : likely ? "MISS, the bound is not shown and the setup list very likely exceeds it"
                  : "MISS, the bound is not shown");
  printf("measure-wait: %u passed, %u failed\n", shown ? 1u : 0u, shown ? 0u : 1u);
  return shown ? 0 : 1;
}

// Primary rays of a 128 x 128 pinhole camera over the grid, as measure-throughput sends them
RayRequest primary_ray(unsigned index) {
  const unsigned width = 128;
  unsigned x = index % width, y = (index / width) % width;
  const double eye[3] = {0.0, -22.0, 14.0};
  const double look[3] = {-16.0 + 32.0 * (x + 0.5) / width, -8.0 + 16.0 * (y + 0.5) / width, 0.0};
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = fp_bits(float(eye[i]));
    dir[i] = fp_bits(float(look[i] - eye[i]));
  }
  return RayRequest::make(org, dir, 0, kPosInf, 0, 0, 0, 0xFF);
}

// Throughput on the grid with the rays paced at the slot count instead of queued all at
// once, so that no ray comes back with RETRY. Two passes, the second one measured.
int throughput_paced(uint64_t seed) {
  Bench b("measure-throughput-paced", seed, g_argc, g_argv);
  prepare(b);
  SceneOptions scene_options;
  scene_options.kind = SceneKind::kGrid;
  scene_options.seed = seed;
  Scene scene = make_scene(scene_options);
  BuildOptions build;
  build.max_leaf = 4;
  uint64_t root = b.load_scene(scene, build, scene_base(0), 1);
  b.global_reset(10);
  std::vector<ContextSetup> setups(kContexts);
  setups[0].active = true;
  setups[0].root = root;
  setups[0].spill = spill_base(0);
  setups[0].weight = 15;
  setups[0].cap = 17;
  if (!b.configure(setups)) return no_figure(b, "the context could not be configured");

  const unsigned rays = 16384, open_limit = 256;
  Model model(b.memory);
  ContextConfig config;
  config.root = root;
  config.spill_base = spill_base(0);
  unsigned sent = 0, open = 0, pass_end = 0;
  uint64_t steps = 0, divides = 0;
  bool measured = false;
  b.on_cycle = [&]() {
    while (sent < pass_end && open < open_limit) {
      RayRequest ray = primary_ray(sent % rays);
      uint32_t tag = b.send(sent % kPorts, ray, kAcceptAll);
      if (measured) {
        steps += model.predict(config, ray).box_steps;
        divides += b.divides_by_tag[tag];
      }
      sent++;
      open++;
    }
  };
  b.on_final = [&](uint32_t, uint32_t, uint64_t) { open--; };

  pass_end = rays;
  bool ok = b.run_until([&]() { return sent == pass_end && b.all_done(); }, 20000000, "the warm-up pass");
  uint32_t box0 = 0, box1 = 0;
  ok = ok && b.apb_read(JRT_CNT_REG(0, JRT_CNT_BOX_ISSUES), box0);
  uint64_t start = b.cycle;
  uint64_t reads0 = b.axi.stats.reads;
  uint64_t retries0 = b.retries_total;
  measured = true;
  pass_end = 2 * rays;
  ok = ok && b.run_until([&]() { return sent == pass_end && b.all_done(); }, 20000000, "the measured pass");
  ok = ok && b.apb_read(JRT_CNT_REG(0, JRT_CNT_BOX_ISSUES), box1);
  if (!ok || !settle(b, false)) return no_figure(b, "the run did not finish cleanly");
  uint64_t cycles = b.last_status_cycle > start ? b.last_status_cycle - start : 1;
  double tests = double(steps) / double(cycles);
  double issues = double(uint32_t(box1 - box0)) / double(cycles);
  double divider = double(divides) / (double(cycles) * 6.0 / 9.0);
  printf("  %u rays in %" PRIu64 " cycles, %.2f box steps and %.2f divides per ray in the model, %.3f box issues per "
         "cycle, %" PRIu64 " reads, %" PRIu64 " retries\n",
         rays, cycles, double(steps) / rays, double(divides) / rays, issues, b.axi.stats.reads - reads0,
         b.retries_total - retries0);
  printf("measure-throughput-paced: %.3f box-node tests per cycle, divider utilization %.2f (target 0.8): %s\n", tests,
         divider, verdict(tests >= 0.8));
  b.expect(tests >= 0.8, "box-node tests per cycle below 0.8");
  return b.finish();
}

}  // namespace

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::string which;
  uint64_t seed = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) which = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = strtoull(arg.c_str() + 6, nullptr, 0);
  }
  if (which == "fairness") return fairness(seed ? seed : 31, false);
  if (which == "share") return fairness(seed ? seed : 32, true);
  if (which == "isolation") return isolation(seed ? seed : 33);
  if (which == "isolation-smoke") return isolation_smoke(seed ? seed : 34);
  if (which == "wait") return wait_bound(seed ? seed : 35);
  if (which == "throughput-paced") return throughput_paced(seed ? seed : 1);
  printf("unknown measurement %s\n", which.c_str());
  return 2;
}
