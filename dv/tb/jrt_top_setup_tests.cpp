// Top-level tests of the setup family and the instance path under the worst loads of the wait budget
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <regex>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

constexpr unsigned kOnChipEntries = 8;
constexpr unsigned kCoreDepth = 4;
constexpr uint32_t kResetAgeSetup = 256;
constexpr uint32_t kResetAgeLeaf = 280;
constexpr uint64_t kWaitBound = 511;

uint64_t scene_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

// World scenes: a plain soup with no instances, two overlapping instances of one
// soup, or a stack of instances of one soup, each moved a little further
enum class Load { kWorld, kTwo, kStack };

struct Lane {
  unsigned ctx = 0;
  uint32_t weight = 1;
  Load load = Load::kTwo;
  // Every candidate parks and is ignored, so each hit is an any-hit job of three divides
  bool parked = false;
};

struct Stream {
  Lane lane;
  Scene scene;
  uint64_t root = 0;
  unsigned entries_min = 0;   // rays are drawn again until the model enters this many instances
  unsigned entries_max = 0;
};

// Rows of the wait budget for one weight set: the rays that can be older than a
// waiting one on the setup paths and the held records ahead of a held record
struct Rows {
  unsigned setup_ahead = 23;
  unsigned object_entries = 27;
  unsigned held_ahead = 23;
  const char *name = "1 to 15, 15";
};

Rows rows_for(const std::vector<Lane> &lanes) {
  Rows rows;
  std::vector<uint32_t> weights;
  for (const Lane &l : lanes) weights.push_back(l.weight);
  std::sort(weights.begin(), weights.end());
  if (weights == std::vector<uint32_t>{1, 15}) {
    rows.setup_ahead = 15;
    rows.object_entries = 19;
    rows.held_ahead = 15;
    rows.name = "1, 15";
  }
  return rows;
}

Stream make_stream(Bench &b, const Lane &lane, unsigned stack, uint64_t seed) {
  Stream s;
  s.lane = lane;
  SceneOptions options;
  options.seed = seed;
  if (lane.load == Load::kWorld) {
    options.kind = SceneKind::kSoup;
    options.triangles = 64;
  } else {
    options.kind = SceneKind::kTwoInstances;
    options.triangles = lane.load == Load::kTwo || lane.parked ? 48 : 12;
  }
  s.scene = make_scene(options);
  if (lane.load == Load::kStack) {
    // Small shifts keep every instance box across the middle of the first
    Instance first = s.scene.instances[0];
    s.scene.instances.clear();
    for (unsigned i = 0; i < stack; i++) {
      Instance copy = first;
      for (int r = 0; r < 3; r++) copy.matrix[4 * r + 3] = float(-0.0625 * i);
      copy.id = 300 + i;
      s.scene.instances.push_back(copy);
    }
    s.entries_min = stack - 1;
    s.entries_max = stack;
  } else if (lane.load == Load::kTwo) {
    s.entries_min = 2;
    s.entries_max = 2;
  }
  BuildOptions build;
  build.max_leaf = 4;
  s.root = b.load_scene(s.scene, build, scene_base(lane.ctx), 1u << lane.ctx);
  return s;
}

// From outside the scene through a point of its middle, where the instance boxes
// overlap. A parked lane aims at a triangle of the first instance, which is not
// moved, so the ray meets its copies in the instances behind it as well.
RayRequest stream_ray(const Stream &s, Random &rng) {
  double extent = s.scene.extent();
  double radius = 1.5 * extent + 1;
  double from[3], to[3];
  for (double &c : from) c = rng.range(-radius, radius);
  for (double &c : to) c = rng.range(-0.5 * extent, 0.5 * extent);
  if (s.lane.parked) {
    const std::vector<Triangle> &blas = s.scene.blases[0];
    const Triangle &t = blas[rng.below(uint32_t(blas.size()))];
    double a = rng.unit(), c = rng.unit();
    if (a + c > 1) {
      a = 1 - a;
      c = 1 - c;
    }
    for (int i = 0; i < 3; i++) to[i] = (1 - a - c) * t.v[0][i] + a * t.v[1][i] + c * t.v[2][i];
  }
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = fp_bits(float(from[i]));
    dir[i] = fp_bits(float(to[i] - from[i]));
  }
  uint32_t flags = s.lane.parked ? JRT_RAY_FORCE_NON_OPAQUE : 0;
  return RayRequest::make(org, dir, 0, kPosInf, 0, s.lane.ctx, flags, 0xFF);
}

// Keeps kCoreDepth rays of every lane waiting on every port, each drawn again until
// the model gives it the wanted instance entries and no spill
class Feeder {
 public:
  Feeder(Bench &bench, const std::vector<Stream> &streams) : bench_(bench), streams_(streams), model_(bench.memory) {}

  void tick() {
    if (!running) return;
    for (const Stream &s : streams_) {
      for (unsigned port = 0; port < kPorts; port++) {
        while (bench_.waiting(port, s.lane.ctx) < kCoreDepth && !bench_.dead()) send(s, port);
      }
    }
  }

  bool running = true;
  uint64_t unfit = 0;
  uint64_t object_rays = 0;

 private:
  void send(const Stream &s, unsigned port) {
    ContextConfig config;
    config.root = s.root;
    config.spill_base = spill_base(s.lane.ctx);
    RayRequest ray;
    Prediction p;
    bool fit = false;
    for (unsigned tries = 0; tries < 2000 && !fit; tries++) {
      ray = stream_ray(s, bench_.rng);
      p = model_.predict(config, ray);
      fit = p.max_depth <= kOnChipEntries && p.instance_entries >= s.entries_min &&
            p.instance_entries <= s.entries_max;
    }
    if (!fit) unfit++;
    object_rays += p.instance_entries;
    bench_.send(port, ray, s.lane.parked ? kIgnoreAll : kAcceptAll);
  }

  Bench &bench_;
  const std::vector<Stream> &streams_;
  Model model_;
};

// A weight change at a cycle of the run, one weight per lane
struct WeightStep {
  uint64_t at;
  std::vector<uint32_t> weights;
};

struct Plan {
  std::vector<Lane> lanes;
  unsigned stack = 6;
  uint64_t cycles = 60000;
  uint32_t age_setup = kResetAgeSetup;
  uint32_t age_box = 0;   // zero keeps the reset value
  uint32_t age_leaf = kResetAgeLeaf;
  std::vector<WeightStep> steps;
  // Conditions the load must reach for the test to mean anything
  bool want_world_escalation = false;   // a world setup of a world-only lane escalated
  bool want_held = false;               // records were held
  uint64_t want_pause = 0;              // the instance step paused at least this long
  bool want_anyhits = false;            // candidates parked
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

int run_plan(const std::string &name, uint64_t seed, int argc, char **argv, const Plan &plan) {
  Bench b(name, seed, argc, argv);
  printf("%s: seed %" PRIu64 "\n", name.c_str(), seed);
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.saturated = true;
  b.max_retries = 1000000000u;
  b.axi.config.read_latency_max = 20;

  // Scenes and contexts, the 32 AXI caps split over the lanes
  std::vector<Stream> streams;
  std::vector<ContextSetup> setups(kContexts);
  const uint32_t cap = std::min<uint32_t>(8, 32 / uint32_t(plan.lanes.size()));
  for (const Lane &lane : plan.lanes) {
    streams.push_back(make_stream(b, lane, plan.stack, seed * 17 + lane.ctx));
    ContextSetup &s = setups[lane.ctx];
    s.active = true;
    s.root = streams.back().root;
    s.spill = spill_base(lane.ctx);
    s.weight = lane.weight;
    s.cap = cap;
  }
  b.global_reset(10);
  bool slverr = false;
  bool ok = b.configure(setups);
  const struct {
    uint32_t address;
    uint32_t age;
  } ages[] = {{JRT_REG_ESC_AGE_SETUP, plan.age_setup}, {JRT_REG_ESC_AGE_BOX, plan.age_box},
              {JRT_REG_ESC_AGE_LEAF, plan.age_leaf}};
  for (const auto &age : ages) {
    if (!ok || age.age == 0) continue;
    ok = b.apb_write(age.address, age.age, slverr);
    b.expect(ok && !slverr, "escalation age " + std::to_string(age.age) + " refused");
  }
  for (const Stream &s : streams) {
    printf("  context %u: weight %u, %s, %u to %u instance entries per ray\n", s.lane.ctx, s.lane.weight,
           s.lane.load == Load::kWorld ? "world soup" : s.lane.load == Load::kTwo ? "two instances" : "stacked instances",
           s.entries_min, s.entries_max);
  }

  // Saturated run, with the weight steps written as it goes
  Feeder feeder(b, streams);
  b.on_cycle = [&feeder]() { feeder.tick(); };
  const uint64_t start = b.cycle;
  size_t next_step = 0;
  while (ok && !b.dead() && b.cycle < start + plan.cycles) {
    uint64_t until = start + plan.cycles;
    if (next_step < plan.steps.size()) until = std::min(until, start + plan.steps[next_step].at);
    b.run_until([&b, until]() { return b.cycle >= until; }, plan.cycles + 1000, "the end of the saturated run");
    if (next_step < plan.steps.size() && b.cycle >= start + plan.steps[next_step].at) {
      const WeightStep &step = plan.steps[next_step++];
      std::string text;
      for (size_t i = 0; i < plan.lanes.size() && i < step.weights.size() && !b.dead(); i++) {
        unsigned ctx = plan.lanes[i].ctx;
        ok = b.apb_write(JRT_CTX_REG(ctx, JRT_CREG_WEIGHT), step.weights[i], slverr);
        b.expect(ok && !slverr, "WEIGHT write of context " + std::to_string(ctx));
        b.setup[ctx].weight = step.weights[i];
        text += (text.empty() ? "" : " ") + std::to_string(step.weights[i]);
      }
      printf("  weights %s at cycle %" PRIu64 "\n", text.c_str(), b.cycle);
    }
  }
  feeder.running = false;
  b.on_cycle = nullptr;
  if (!b.dead()) b.wait_all_done(400000);
  b.check_quiet(true);
  printf("  %u rays checked against the model in %" PRIu64 " cycles, %" PRIu64 " object-space rays, %" PRIu64
         " RETRY, %u ANYHIT\n",
         b.checked_rays, b.cycle, feeder.object_rays, b.retries_total, b.anyhits_total);
  b.expect(feeder.unfit == 0, std::to_string(feeder.unfit) + " rays sent without the wanted instance entries");
  b.expect(b.retries_total > 0, "admission never answered RETRY, so no context reached its limits");

  // ESCALATIONS of every context, before the checkers' end-of-run lines
  std::map<unsigned, uint32_t> registered;
  for (const Lane &lane : plan.lanes) {
    uint32_t value = 0;
    if (!b.dead() && b.apb_read(JRT_CNT_REG(lane.ctx, JRT_CNT_ESCALATIONS), value)) registered[lane.ctx] = value;
  }
  std::string text = b.end_simulation();

  // The rows of this weight set. The budget states them at the reset ages, so a
  // shorter age keeps the reset row and only a longer one moves it.
  Rows rows = rows_for(plan.lanes);
  if (!plan.steps.empty()) rows = Rows();
  const uint64_t setup_row = std::max(plan.age_setup, kResetAgeSetup) + 9ull * (rows.setup_ahead + 1) + 36;
  const uint64_t object_row = 9ull * rows.object_entries;
  const uint64_t held_row = std::max(plan.age_leaf, kResetAgeLeaf) + 6ull * rows.held_ahead;
  // Instance step pause: 4 cycles of instance step, 9 of transform and 2 for the
  // queue room, around the object-space head's setup behind every older list ray
  // (one more than those ahead of a list ray), 4 in the world queue and itself
  const uint64_t pause_row = 15 + 9ull * (rows.setup_ahead + 6);
  struct Figure {
    const char *line;
    const char *key;
    uint64_t bound;
    const char *what;
  };
  const Figure figures[] = {
      {"bound-check: setup row", "max=", setup_row, "setup list wait"},
      {"bound-check: setup row", "object queue max=", object_row, "object-space queue wait"},
      {"bound-check: held record", "max=", held_row, "held record wait"},
      {"bound-check: held record", "instance step pause max=", pause_row, "instance step pause"},
      {"wait-check: list=setup", "max=", kWaitBound, "setup family wait"},
      {"wait-check: list=leaf", "max=", kWaitBound, "leaf family wait"},
      {"wait-check: violations=", "violations=", 0, "waits past 511 cycles"},
  };
  uint64_t pause = 0;
  for (const Figure &f : figures) {
    uint64_t value = 0;
    if (!checker_value(text, f.line, f.key, value)) {
      b.fail(std::string("the checkers printed no figure for the ") + f.what);
      continue;
    }
    if (std::strcmp(f.what, "instance step pause") == 0) pause = value;
    printf("  %s: %" PRIu64 " (row %" PRIu64 ", weights %s)\n", f.what, value, f.bound, rows.name);
    b.expect(value <= f.bound, std::string(f.what) + " reached " + std::to_string(value) + ", row " +
                                   std::to_string(f.bound) + " for weights " + rows.name);
  }

  // The load reached what the test is about
  uint64_t held = 0, object = 0;
  if (!checker_value(text, "wait-check: path=held ", "issued=", held) ||
      !checker_value(text, "wait-check: path=object ", "issued=", object)) {
    b.fail("the wait checker printed no held or object path line");
  }
  printf("  %" PRIu64 " held record issues, %" PRIu64 " object-space setups\n", held, object);
  bool instanced = false;
  for (const Lane &lane : plan.lanes) instanced = instanced || lane.load != Load::kWorld;
  if (instanced) b.expect(object > 0, "no object-space setup was issued");
  if (plan.want_held) b.expect(held > 0, "no instance record was held");
  if (plan.want_anyhits) b.expect(b.anyhits_total > 0, "no candidate parked");
  b.expect(pause >= plan.want_pause, "the instance step paused at most " + std::to_string(pause) +
                                         " cycles, the load wants " + std::to_string(plan.want_pause));

  std::map<unsigned, uint64_t> checked;
  const std::regex escalation("wait-check: escalations pipe=([a-z]+) ctx=([0-9]+) count=([0-9]+)");
  uint64_t world_setup_escalations = 0;
  for (std::sregex_iterator it(text.begin(), text.end(), escalation), end; it != end; ++it) {
    unsigned ctx = unsigned(std::stoul((*it)[2].str()));
    uint64_t count = std::stoull((*it)[3].str());
    checked[ctx] += count;
    for (const Lane &lane : plan.lanes) {
      if (lane.ctx == ctx && lane.load == Load::kWorld && (*it)[1].str() == "setup") world_setup_escalations += count;
    }
  }
  if (plan.want_world_escalation) {
    printf("  %" PRIu64 " escalated world setups of world-only contexts\n", world_setup_escalations);
    b.expect(world_setup_escalations > 0, "no world setup of a world-only context escalated");
  }
  for (const auto &item : registered) {
    b.expect(item.second == uint32_t(checked[item.first]),
             "ESCALATIONS of context " + std::to_string(item.first) + " is " + std::to_string(item.second) +
                 ", the wait checker counted " + std::to_string(checked[item.first]));
  }
  return b.finish();
}

std::vector<Lane> ramp(Load load) {
  std::vector<Lane> lanes;
  for (unsigned c = 0; c < 16; c++) lanes.push_back({c, c < 15 ? c + 1 : 15u, load});
  return lanes;
}

bool has_arg(int argc, char **argv, const char *arg) {
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], arg) == 0) return true;
  }
  return false;
}

}  // namespace

extern const char *const kSetupTests[];
const char *const kSetupTests[] = {"inst-pair",       "inst-ramp",        "inst-escalate", "inst-anyhit",
                                   "inst-held",       "inst-short",       "inst-short-setup",
                                   "inst-short-pair", "inst-age-one",     "inst-weights",  nullptr};

int jrt_setup_test(const char *which, uint64_t seed, int argc, char **argv) {
  const bool sweep = has_arg(argc, argv, "+long");
  const std::string test = which;
  Plan plan;
  uint64_t default_seed = 0;
  if (test == "inst-pair") {
    // Every ray enters two instances, weights 1 and 15
    plan.lanes = {{0, 1, Load::kTwo}, {1, 15, Load::kTwo}};
    default_seed = 61;
  } else if (test == "inst-ramp") {
    // Sixteen contexts at 1 to 15 and 15, every ray through two instances
    plan.lanes = ramp(Load::kTwo);
    default_seed = 62;
  } else if (test == "inst-escalate") {
    // Sixteen stacked instances per ray of the weight-15 context keep setup busy with
    // object-space rays, so the world rays of the weight-1 context wait for
    // escalation. In these runs object-space setups came at most one in 6 cycles,
    // which left world rays room at the reset age, so we shorten the setup age to 32.
    plan.lanes = {{0, 1, Load::kWorld}, {1, 15, Load::kStack}};
    plan.stack = 16;
    plan.age_setup = 32;
    plan.want_world_escalation = true;
    default_seed = 63;
  } else if (test == "inst-anyhit") {
    // Every candidate of the weight-15 context parks and is ignored, so commit's
    // any-hit jobs share the divider with the object-space setups of eight stacked
    // instances, at the reset ages
    plan.lanes = {{0, 1, Load::kWorld, false}, {1, 15, Load::kStack, true}};
    plan.stack = 8;
    plan.want_held = true;
    plan.want_anyhits = true;
    default_seed = 70;
  } else if (test == "inst-held") {
    // Sixteen contexts on stacked instances, so records are held while the instance
    // queue is full and admission stops at the setup limits
    plan.lanes = ramp(Load::kStack);
    plan.want_held = true;
    plan.want_pause = 8;
    default_seed = 64;
  } else if (test == "inst-short") {
    // Short setup and leaf escalation ages, so escalated world setups and held
    // records meet the object queue all the time
    plan.lanes = ramp(Load::kStack);
    for (unsigned c = 0; c < 16; c += 3) plan.lanes[c].load = Load::kWorld;
    plan.age_setup = 12;
    plan.age_box = 12;
    plan.age_leaf = 12;
    plan.want_world_escalation = true;
    plan.want_held = true;
    default_seed = 65;
  } else if (test == "inst-short-setup") {
    // The same contexts with only the setup age short
    plan.lanes = ramp(Load::kStack);
    for (unsigned c = 0; c < 16; c += 3) plan.lanes[c].load = Load::kWorld;
    plan.age_setup = 12;
    plan.want_world_escalation = true;
    plan.want_held = true;
    default_seed = 69;
  } else if (test == "inst-short-pair") {
    // Weights 1 and 15 with only the setup age short, so world rays of the weight-1
    // context escalate past a full object queue while the leaf age stays at reset
    plan.lanes = {{0, 1, Load::kWorld}, {1, 15, Load::kStack}};
    plan.age_setup = 12;
    plan.want_world_escalation = true;
    plan.want_held = true;
    default_seed = 67;
  } else if (test == "inst-age-one") {
    // Every age at its least legal value, so every head is escalated at once and the
    // setup and leaf paths run oldest first
    plan.lanes = ramp(Load::kStack);
    for (unsigned c = 0; c < 16; c += 4) plan.lanes[c].load = Load::kWorld;
    plan.age_setup = 1;
    plan.age_box = 1;
    plan.age_leaf = 1;
    plan.want_world_escalation = true;
    plan.want_held = true;
    default_seed = 68;
  } else if (test == "inst-weights") {
    // The weights of sixteen contexts on stacked and paired instances rotate during
    // the run, and twice every context but one drops to weight 1
    plan.lanes = ramp(Load::kStack);
    for (unsigned c = 1; c < 16; c += 2) plan.lanes[c].load = Load::kTwo;
    plan.cycles = 72000;
    for (unsigned k = 1; k <= 7; k++) {
      WeightStep step;
      step.at = 9000ull * k;
      for (unsigned c = 0; c < 16; c++) {
        uint32_t rotated = (c + 5 * k) % 16;
        step.weights.push_back(rotated < 15 ? rotated + 1 : 15u);
      }
      if (k == 3 || k == 6) {
        for (unsigned c = 0; c < 16; c++) step.weights[c] = c == k ? 15u : 1u;
      }
      plan.steps.push_back(step);
    }
    plan.want_held = true;
    default_seed = 66;
  } else {
    printf("unknown setup test %s\n", which);
    return 2;
  }
  if (sweep) {
    plan.cycles *= 3;
    for (WeightStep &step : plan.steps) step.at *= 3;
  }
  return run_plan("top-" + test, seed ? seed : default_seed, argc, argv, plan);
}
