// Target measurements of jrt_top on saturated cores, and the share and isolation tests of CI
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "jrt_bench.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"

using namespace jrt;

namespace {

int g_argc = 0;
char **g_argv = nullptr;
int g_case = 0;
bool g_short = false;
bool g_long = false;

constexpr unsigned kOnChipEntries = 8;
constexpr uint64_t kWindow = 10000;
constexpr uint64_t kWaitTarget = 511;
// The largest ordinary row of commit's divide list in the wait budget
constexpr uint64_t kCommitRow = 342;
constexpr double kDividesPerCycle = 1.0;
constexpr unsigned kCoreDepth = 4;
constexpr unsigned kSlotShare = 224;

uint64_t scene_base(unsigned ctx) { return 0x1000000000ull + 0x100000000ull * ctx; }
uint64_t spill_base(unsigned ctx) { return 0x8000000000ull + 0x1000000ull * ctx; }

const char *verdict(bool met) { return met ? "PASS" : "MISS"; }

std::vector<unsigned> all_ports() { return {0, 1, 2, 3}; }

// Rays aimed at a point on a random triangle, at a random point of the scene's volume,
// from above the scene to below it, or from a small patch far above a layered scene
// to its whole square far below
enum class Aim { kTriangle, kVolume, kDown, kPatch };

struct Stream {
  unsigned ctx = 0;
  Scene scene;
  uint64_t root = 0;
  size_t records = 0;
  Aim aim = Aim::kTriangle;
  uint32_t flags = 0;
  uint32_t policy = kAcceptAll;
  unsigned instance_entries = 0;    // rays drawn again until the model enters this many
  std::vector<Triangle> targets;    // world-space triangles to aim at
};

Stream load_stream(Bench &b, unsigned ctx, unsigned triangles, unsigned leaf, Aim aim, uint64_t seed,
                   SceneKind kind = SceneKind::kSoup, uint64_t offset = 0, bool chain = false,
                   double layer_size = 0.0625) {
  Stream s;
  s.ctx = ctx;
  s.aim = aim;
  SceneOptions scene_options;
  scene_options.kind = kind;
  scene_options.seed = seed;
  scene_options.triangles = triangles;
  scene_options.layer_size = layer_size;
  s.scene = make_scene(scene_options);
  BuildOptions build;
  build.max_leaf = leaf;
  build.chain = chain;
  Image image;
  s.root = b.load_scene(s.scene, build, scene_base(ctx) + offset, 1u << ctx, &image);
  s.records = image.memory.records().size();
  s.targets = s.scene.world;

  // The instances of a two-instance scene only translate, so the first one's
  // triangles in world space are its BLAS moved back by its translation
  if (kind == SceneKind::kTwoInstances) {
    const Instance &first = s.scene.instances[0];
    for (Triangle t : s.scene.blases[first.blas]) {
      for (auto &v : t.v) {
        for (int r = 0; r < 3; r++) v[r] -= first.matrix[4 * r + 3];
      }
      s.targets.push_back(t);
    }
  }
  return s;
}

RayRequest random_ray(const Stream &s, Random &rng) {
  double extent = s.scene.extent();
  double radius = 1.5 * extent + 1;
  double from[3], to[3];
  for (double &c : from) c = rng.range(-radius, radius);
  if (s.aim == Aim::kDown) {
    for (int i = 0; i < 2; i++) {
      from[i] = rng.range(-0.75 * extent, 0.75 * extent);
      to[i] = rng.range(-0.75 * extent, 0.75 * extent);
    }
    from[2] = 1.5 * extent;
    to[2] = -1.5 * extent;
  } else if (s.aim == Aim::kPatch) {
    for (int i = 0; i < 2; i++) {
      from[i] = rng.range(-2.0, 2.0);
      to[i] = rng.range(-8.0, 8.0);
    }
    from[2] = 150;
    to[2] = -100;
  } else if (s.aim == Aim::kTriangle) {
    const Triangle &t = s.targets[rng.below(uint32_t(s.targets.size()))];
    double a = rng.unit(), c = rng.unit();
    if (a + c > 1) {
      a = 1 - a;
      c = 1 - c;
    }
    for (int i = 0; i < 3; i++) to[i] = (1 - a - c) * t.v[0][i] + a * t.v[1][i] + c * t.v[2][i];
  } else {
    for (double &c : to) c = rng.range(-0.8 * extent, 0.8 * extent);
  }
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = fp_bits(float(from[i]));
    dir[i] = fp_bits(float(to[i] - from[i]));
  }
  return RayRequest::make(org, dir, 0, kPosInf, 0, s.ctx, s.flags, 0xFF);
}

// What the model says each finished ray needed, summed per context while counting
struct Demand {
  uint64_t rays = 0;
  uint64_t box_steps = 0;
  uint64_t triangle_tests = 0;
  uint64_t divides = 0;
};

// Feeds the cores. A saturated lane keeps a set number of its context's rays waiting
// on each of its ports, so the port always has one to offer in the context's turn. A
// paced lane keeps a set number of rays open. Rays whose stack would leave the chip
// are drawn again, because spill and fill are not what these measurements are about.
class Feeder {
 public:
  explicit Feeder(Bench &bench) : bench_(bench), model_(bench.memory) {}

  void add_saturated(const Stream &stream, const std::vector<unsigned> &ports, unsigned depth) {
    lanes_.push_back({&stream, ports, true, depth, 0, 0});
  }

  void add_paced(const Stream &stream, const std::vector<unsigned> &ports, unsigned open) {
    lanes_.push_back({&stream, ports, false, open, 0, 0});
  }

  void set_running(bool running) { running_ = running; }
  unsigned open(size_t lane) const { return lanes_[lane].open; }

  void tick() {
    if (!running_) return;
    for (size_t i = 0; i < lanes_.size(); i++) {
      Lane &lane = lanes_[i];
      if (lane.saturated) {
        for (unsigned port : lane.ports) {
          while (bench_.waiting(port, lane.stream->ctx) < lane.target && !bench_.dead()) send(i, port);
        }
      } else {
        while (lane.open < lane.target && !bench_.dead()) {
          send(i, lane.ports[lane.next_port++ % lane.ports.size()]);
        }
      }
    }
  }

  // Returns the ray's context, or -1 for a ray the feeder did not send
  int finished(uint32_t tag, uint32_t status) {
    auto found = sent_.find(tag);
    if (found == sent_.end()) return -1;
    const Sent &ray = found->second;
    lanes_[ray.lane].open--;
    if (counting && status != kRetry && status != kRejected && status != kInvalid) {
      Demand &d = demand[ray.ctx];
      d.rays++;
      d.box_steps += ray.box_steps;
      d.triangle_tests += ray.triangle_tests;
      d.divides += ray.divides;
    }
    int ctx = int(ray.ctx);
    sent_.erase(found);
    return ctx;
  }

  bool counting = false;
  std::map<unsigned, Demand> demand;
  unsigned redrawn = 0;
  unsigned unfit = 0;   // rays sent after 1,000 draws without the wanted shape

 private:
  struct Lane {
    const Stream *stream;
    std::vector<unsigned> ports;
    bool saturated;
    unsigned target;
    unsigned open;
    unsigned next_port;
  };
  struct Sent {
    size_t lane;
    unsigned ctx;
    unsigned box_steps;
    unsigned triangle_tests;
    unsigned divides;
  };

  void send(size_t index, unsigned port) {
    Lane &lane = lanes_[index];
    const Stream &s = *lane.stream;
    ContextConfig config;
    config.root = s.root;
    config.spill_base = spill_base(s.ctx);
    RayRequest ray = random_ray(s, bench_.rng);
    Prediction p = model_.predict(config, ray);
    auto redraw = [&s](const Prediction &q) {
      return q.max_depth > kOnChipEntries || (s.instance_entries && q.instance_entries != s.instance_entries);
    };
    for (unsigned tries = 0; redraw(p) && tries < 1000; tries++) {
      redrawn++;
      ray = random_ray(s, bench_.rng);
      p = model_.predict(config, ray);
    }
    if (redraw(p)) unfit++;
    uint32_t tag = bench_.send(port, ray, s.policy);
    sent_[tag] = {index, s.ctx, p.box_steps, p.triangle_tests, bench_.divides_by_tag[tag]};
    bench_.divides_by_tag.erase(tag);
    lane.open++;
  }

  Bench &bench_;
  Model model_;
  std::vector<Lane> lanes_;
  std::map<uint32_t, Sent> sent_;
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

// Every counter of every context
struct Counters {
  std::vector<uint32_t> box, leaf, done, escalations;
  std::vector<uint64_t> box_at;
  bool read(Bench &b, const std::vector<unsigned> &contexts) {
    std::vector<uint64_t> ignored;
    return read_counters(b, contexts, JRT_CNT_BOX_ISSUES, box, box_at) &&
           read_counters(b, contexts, JRT_CNT_LEAF_ISSUES, leaf, ignored) &&
           read_counters(b, contexts, JRT_CNT_RAYS_DONE, done, ignored) &&
           read_counters(b, contexts, JRT_CNT_ESCALATIONS, escalations, ignored);
  }
};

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
    c.cap = 1;
  }
  return setups;
}

// The 32 AXI caps split over the active contexts, at most 8 each, with every other cap at zero
bool raise_caps(Bench &b, const std::vector<Stream> &streams) {
  bool active[kContexts] = {};
  for (const Stream &s : streams) active[s.ctx] = true;
  uint32_t share = std::min<uint32_t>(8, 32 / uint32_t(streams.size()));
  bool ok = true, slverr = false;
  for (int pass = 0; pass < 2 && ok; pass++) {
    for (unsigned c = 0; c < kContexts && ok; c++) {
      if (active[c] != (pass == 1)) continue;
      uint32_t cap = active[c] ? share : 0;
      ok = b.apb_write(JRT_CTX_REG(c, JRT_CREG_AXICAP), cap, slverr);
      b.expect(ok && !slverr, "AXICAP write for context " + std::to_string(c));
      b.axi.set_cap(c, cap);
      b.setup[c].cap = cap;
    }
  }
  return ok && !b.dead();
}

void prepare(Bench &b, bool saturated) {
  for (unsigned p = 0; p < kPorts; p++) b.sink_ready_pct[p] = 100;
  b.gap_max = 0;
  b.saturated = saturated;
  b.max_retries = 1000000000u;
  b.axi.config.read_latency_max = 20;
}

// Stops the feeder, lets every ray finish and checks that nothing went wrong
bool settle(Bench &b, Feeder *feeder, bool quiet_checks) {
  if (feeder) feeder->set_running(false);
  if (!b.dead()) b.wait_all_done(4000000);
  b.on_cycle = nullptr;
  if (quiet_checks) b.check_quiet(true);
  return !b.dead() && b.failures() == 0 && b.axi.violations.empty();
}

int no_figure(Bench &b, const std::string &what) {
  printf("%s: no figure, %s (%u failures)\n", b.name.c_str(), what.c_str(), b.failures());
  b.fail("no figure measured");
  return b.finish();
}

uint64_t idle_port_cycles(const Bench &b) {
  uint64_t sum = 0;
  for (unsigned p = 0; p < kPorts; p++) sum += b.core_idle_cycles[p];
  return sum;
}

// Box and leaf issues per finished ray from the counters, with the model's needs beside them
void print_per_ray(const char *label, const std::vector<unsigned> &contexts, const Counters &from, const Counters &to,
                   Feeder &feeder) {
  for (size_t i = 0; i < contexts.size(); i++) {
    uint32_t done = to.done[i] - from.done[i];
    const Demand &d = feeder.demand[contexts[i]];
    double rays = double(std::max<uint64_t>(d.rays, 1));
    printf("  %s%scontext %u: %u rays done, %.2f box and %.2f leaf issues per finished ray (model %.2f box steps, "
           "%.2f triangle tests, %.2f divides), %u escalations\n",
           label, *label ? " " : "", contexts[i], done, done ? double(to.box[i] - from.box[i]) / done : 0.0,
           done ? double(to.leaf[i] - from.leaf[i]) / done : 0.0, double(d.box_steps) / rays,
           double(d.triangle_tests) / rays, double(d.divides) / rays, to.escalations[i] - from.escalations[i]);
  }
}

// The scene each context of a share measurement gets
struct ShareScene {
  SceneKind kind = SceneKind::kSoup;
  unsigned triangles = 96;
  unsigned leaf = 2;
  bool chain = false;
  Aim aim = Aim::kVolume;
  double layer_size = 0.0625;
};

// A run of cycles in which a context had no admitted ray in the block
struct Gap {
  uint64_t length = 0;
  uint64_t first = 0;
};

// Counters read at every window edge of a share measurement, per edge and context.
// With from_reset the first edge falls exactly the warm-up after reset.
struct ShareEdges {
  bool from_reset = false;
  std::vector<std::vector<uint32_t>> box, escalations;
  std::vector<Gap> gaps;   // each context's longest, measured or starting before, from reset
};

// Per context figures of a share measurement, kept for the miss report
struct ShareContext {
  unsigned ctx = 0;
  uint32_t weight = 0;
  double want = 0;
  double mean = 0;          // over all windows
  double worst_share = 0;   // in the window where it strays most
  unsigned worst_window = 0;
  double deviation = 0;     // relative to want, in that window
  uint64_t empty = 0;       // measured cycles with no ray of the context in the block
};

// Cycles from a ray's acceptance to its final result, both included
using Span = std::pair<uint64_t, uint64_t>;

// The longest run of cycles in [from, to) that no span covers, among the runs that
// start before last_start
bool by_length(const Gap &a, const Gap &b) { return a.length < b.length; }

Gap longest_gap(std::vector<Span> spans, uint64_t from, uint64_t to, uint64_t last_start = UINT64_MAX) {
  std::sort(spans.begin(), spans.end());
  Gap gap;
  uint64_t open = from;
  auto close = [&](uint64_t until) {
    until = std::min(until, to);
    if (until > open && open < last_start && until - open > gap.length) gap = {until - open, open};
  };
  for (const Span &span : spans) {
    if (span.first > open) close(span.first);
    open = std::max(open, span.second + 1);
    if (open >= to) break;
  }
  close(to);
  return gap;
}

std::string gaps_text(const std::vector<unsigned> &contexts, const std::vector<Gap> &gaps, uint64_t reset_end) {
  std::ostringstream text;
  for (size_t i = 0; i < contexts.size(); i++) {
    text << (i ? ", " : " ") << contexts[i] << ":" << gaps[i].length;
    if (gaps[i].length) {
      uint64_t first = gaps[i].first - reset_end;
      text << " (cycles " << first << " to " << first + gaps[i].length - 1 << ")";
    }
  }
  return text.str();
}

// Box shares of the contexts over 10,000-cycle windows on saturated cores. Every port
// carries rays of every context. Returns the largest deviation from weight / W,
// relative to weight / W, or a negative value when no figure was measured.
double saturated_share(const std::string &name, uint64_t seed, const std::vector<uint32_t> &weights, unsigned windows,
                       uint64_t warm_up, bool quiet_checks, const ShareScene &scene = ShareScene(),
                       std::vector<ShareContext> *report = nullptr, ShareEdges *edges = nullptr) {
  Bench b(name, seed, g_argc, g_argv);
  prepare(b, true);
  std::vector<unsigned> contexts;
  uint32_t total_weight = 0;
  for (unsigned c = 0; c < weights.size(); c++) {
    contexts.push_back(c);
    total_weight += weights[c];
  }
  // Contexts that share a way get scenes 32 lines apart, so both stay in the cache
  std::vector<Stream> streams;
  size_t records = 0;
  for (unsigned c : contexts) {
    uint64_t offset = contexts.size() > 8 ? 0x800ull * (c / 8) : 0;
    streams.push_back(load_stream(b, c, scene.triangles, scene.leaf, scene.aim, seed + c, scene.kind, offset, scene.chain,
                                  scene.layer_size));
    records = std::max(records, streams.back().records);
  }
  b.global_reset(10);
  uint64_t reset_end = b.cycle;
  bool from_reset = edges && edges->from_reset;

  // Ways split evenly, no minimum slots
  unsigned ways = std::max<unsigned>(1, 8 / unsigned(contexts.size()));
  std::vector<ContextSetup> setups = setups_for(streams);
  for (unsigned c : contexts) {
    setups[c].weight = weights[c];
    setups[c].waymask = ((1u << ways) - 1) << ((ways * c) % 8);
  }
  if (!b.configure(setups) || !raise_caps(b, streams)) {
    no_figure(b, "the contexts could not be configured");
    return -1;
  }

  // A context with no ray in the block has no ready box ray, which the ports can show.
  // Whether a ray in the block is ready for a box test they cannot show.
  Feeder feeder(b);
  for (const Stream &s : streams) feeder.add_saturated(s, all_ports(), kCoreDepth);
  std::vector<uint64_t> empty_cycles(contexts.size());
  b.on_cycle = [&]() {
    feeder.tick();
    if (!feeder.counting) return;
    for (size_t i = 0; i < contexts.size(); i++) empty_cycles[i] += b.accepted(contexts[i]) == 0;
  };

  // A ray answered with RETRY never held a slot and has no final result, so these
  // spans show when a context held a slot
  std::vector<std::vector<Span>> held(kContexts);
  b.on_final = [&](uint32_t tag, uint32_t status, uint64_t accepted) {
    int ctx = feeder.finished(tag, status);
    if (ctx >= 0 && status != kRejected && status != kInvalid) held[ctx].push_back({accepted, b.cycle});
  };

  // BOX_ISSUES at every window edge, the other counters at the first and last.
  // Four reads of two cycles for each of sixteen contexts end well within 256 cycles.
  bool ok = true;
  if (from_reset) {
    ok = run_to(b, reset_end + warm_up - 256);
  } else {
    b.run(unsigned(warm_up));
  }
  Counters first, last;
  ok = ok && first.read(b, contexts);
  uint64_t idle0 = idle_port_cycles(b);
  uint64_t reads0 = b.axi.stats.reads;
  uint64_t retries0 = b.retries_total;
  uint64_t first_edge = from_reset ? reset_end + warm_up : b.cycle + 16;
  uint64_t measured_from = b.cycle;
  feeder.counting = true;
  std::vector<std::vector<uint32_t>> issues(windows + 1), escalations(windows + 1);
  std::vector<std::vector<uint64_t>> read_at(windows + 1);
  for (unsigned k = 0; k <= windows && ok; k++) {
    ok = run_to(b, first_edge + k * kWindow) && read_counters(b, contexts, JRT_CNT_BOX_ISSUES, issues[k], read_at[k]);
    std::vector<uint64_t> ignored;
    if (ok && edges) ok = read_counters(b, contexts, JRT_CNT_ESCALATIONS, escalations[k], ignored);
  }
  ok = ok && last.read(b, contexts);
  uint64_t measured_to = b.cycle;
  feeder.counting = false;
  uint64_t idle = idle_port_cycles(b) - idle0;
  uint64_t reads = b.axi.stats.reads - reads0;
  uint64_t retries = b.retries_total - retries0;
  if (!ok || !settle(b, &feeder, quiet_checks)) {
    no_figure(b, "the run did not finish cleanly");
    return -1;
  }
  for (unsigned k = 1; k <= windows; k++) {
    for (size_t i = 0; i < contexts.size(); i++) {
      if (read_at[k][i] - read_at[k - 1][i] != kWindow) {
        no_figure(b, "a counter read missed its window edge");
        return -1;
      }
    }
  }
  if (from_reset && read_at[0][0] != first_edge) {
    no_figure(b, "the first counter read missed the end of the warm-up");
    return -1;
  }
  if (edges) {
    edges->box = issues;
    edges->escalations = escalations;
  }

  // Shares per window against weight / W
  double worst = 0;
  uint64_t all_issues = 0;
  std::vector<ShareContext> per(contexts.size());
  std::vector<uint64_t> totals(contexts.size());
  for (unsigned k = 1; k <= windows; k++) {
    uint64_t sum = 0;
    for (size_t i = 0; i < contexts.size(); i++) sum += uint32_t(issues[k][i] - issues[k - 1][i]);
    all_issues += sum;
    std::ostringstream line;
    line << "  window " << k << ", " << sum << " box issues, share against weight share:";
    for (size_t i = 0; i < contexts.size(); i++) {
      double want = double(weights[i]) / total_weight;
      uint32_t count = uint32_t(issues[k][i] - issues[k - 1][i]);
      double share = sum ? double(count) / double(sum) : 0;
      totals[i] += count;
      worst = std::max(worst, std::fabs(share / want - 1));
      if (k == 1 || std::fabs(share / want - 1) > per[i].deviation) {
        per[i].worst_share = share;
        per[i].worst_window = k;
        per[i].deviation = std::fabs(share / want - 1);
      }
      char text[48];
      snprintf(text, sizeof text, " %.4f/%.4f", share, want);
      line << text;
    }
    printf("%s\n", line.str().c_str());
  }
  print_per_ray("", contexts, first, last, feeder);
  for (size_t i = 0; i < contexts.size(); i++) {
    per[i].ctx = contexts[i];
    per[i].weight = weights[i];
    per[i].want = double(weights[i]) / total_weight;
    per[i].mean = all_issues ? double(totals[i]) / double(all_issues) : 0;
    per[i].empty = empty_cycles[i];
  }
  if (report) *report = per;

  // The ports show a context with no ray in the block, which certainly has no ready box
  // ray. A ray in the block that waits on setup, a leaf or memory they cannot show.
  std::ostringstream empty;
  for (size_t i = 0; i < contexts.size(); i++) empty << (i ? ", " : " ") << contexts[i] << ":" << empty_cycles[i];
  printf("  measured cycles without a ready box ray by context, as far as the ports show it (cycles with no ray of "
         "the context in the block; a ray inside that is not ready for a box test is not visible):%s\n",
         empty.str().c_str());
  std::vector<Gap> measured_gaps, warm_gaps;
  for (unsigned c : contexts) {
    measured_gaps.push_back(longest_gap(held[c], measured_from, measured_to));
    uint64_t first_admission = measured_from;
    for (const Span &span : held[c]) first_admission = std::min(first_admission, span.first);
    warm_gaps.push_back(longest_gap(held[c], first_admission, measured_to, measured_from));
    if (edges) {
      Gap gap = std::max(measured_gaps.back(), warm_gaps.back(), by_length);
      if (gap.length) gap.first -= reset_end;
      edges->gaps.push_back(gap);
    }
  }
  printf("  longest run of measured cycles without a ray of the context in the block, by context, as the ports show "
         "it (from acceptance to final result, RETRY not counted), in cycles after reset:%s\n",
         gaps_text(contexts, measured_gaps, reset_end).c_str());
  printf("  longest such run that starts before the measured cycles, from the context's first admission:%s\n",
         gaps_text(contexts, warm_gaps, reset_end).c_str());
  printf("  %.3f box issues per cycle, %" PRIu64 " memory reads, %" PRIu64 " RETRY results, %" PRIu64
         " port cycles without a ray offered, %u rays drawn again for their stack depth, at most %zu records "
         "per scene\n",
         double(all_issues) / double(windows * kWindow), reads, retries, idle, feeder.redrawn, records);
  if (idle != 0) {
    no_figure(b, "a port went without a ray to offer, so the cores were not saturated");
    return -1;
  }
  if (all_issues == 0) {
    no_figure(b, "no box issues at all");
    return -1;
  }
  b.finish();
  return worst;
}

std::string weight_text(const std::vector<uint32_t> &weights) {
  std::string text;
  for (size_t i = 0; i < weights.size(); i++) text += (i ? ", " : "") + std::to_string(weights[i]);
  return text;
}

std::vector<uint32_t> ramp(unsigned count);

// Fair share on saturated cores with a warm cache. Every context walks a chain BVH of
// 72 layered triangles from the top down, about 24 box steps per ray over 24 node
// lines, so its nodes fit the half way it gets with sixteen contexts and the box pipe
// is the busy resource.
int fairness(uint64_t seed) {
  const std::vector<std::vector<uint32_t>> cases = {{1, 2, 3, 6}, {1, 15}, {15, 15, 15, 1}, ramp(16)};
  ShareScene scene;
  scene.kind = SceneKind::kLayers;
  scene.triangles = 72;
  scene.leaf = 1;
  scene.chain = true;
  scene.aim = Aim::kDown;
  bool all_met = true;
  std::vector<std::string> lines, cases_missed;
  for (size_t i = 0; i < cases.size(); i++) {
    if (g_case && size_t(g_case) != i + 1) continue;
    std::string name = "measure-fairness-" + std::to_string(i + 1);
    std::vector<ShareContext> per;
    double worst = saturated_share(name, seed + i, cases[i], 8, 15000, false, scene, &per);
    if (worst > 0.05) {
      std::ostringstream missed;
      missed << "measure-fairness: case for the box scheduler, seed " << seed + i << ", weights "
             << weight_text(cases[i]) << ", 8 windows of " << kWindow << " cycles\n";
      for (const ShareContext &c : per) {
        char text[300];
        snprintf(text, sizeof text,
                 "  context %u, weight %u: expected share %.4f, got %.4f over all windows and %.4f in window %u "
                 "(%.2f%% off), %" PRIu64 " cycles with no ray in the block\n",
                 c.ctx, c.weight, c.want, c.mean, c.worst_share, c.worst_window, 100 * c.deviation, c.empty);
        missed << text;
      }
      cases_missed.push_back(missed.str());
    }
    char text[256];
    if (worst < 0) {
      snprintf(text, sizeof text, "weights %s: no figure", weight_text(cases[i]).c_str());
      all_met = false;
    } else {
      snprintf(text, sizeof text, "weights %s: worst box-share deviation %.2f%% of the weight share over 8 windows of "
               "%" PRIu64 " cycles (target within 5%%): %s",
               weight_text(cases[i]).c_str(), 100 * worst, kWindow, verdict(worst <= 0.05));
      all_met = all_met && worst <= 0.05;
    }
    lines.push_back(text);
  }
  for (const auto &missed : cases_missed) printf("%s", missed.c_str());
  for (const auto &line : lines) printf("measure-fairness: %s\n", line.c_str());
  printf("measure-fairness: %u passed, %u failed\n", all_met ? 1u : 0u, all_met ? 0u : 1u);
  return all_met ? 0 : 1;
}

// The short version in CI: one window on saturated cores, weights 1, 2, 3 and 6.
// The sweep's long form (+long) measures four windows.
int saturated_share_test(uint64_t seed) {
  double worst = saturated_share("top-saturated-share", seed, {1, 2, 3, 6}, g_long ? 4 : 1, 5000, true);
  bool met = worst >= 0 && worst <= 0.05;
  if (worst >= 0) {
    printf("top-saturated: worst box-share deviation %.2f%% of the weight share (target within 5%%): %s\n",
           100 * worst, verdict(met));
  }
  printf("top-saturated: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

// One context in one window of the sixteen-context load
struct WindowShare {
  unsigned window = 0;
  unsigned ctx = 0;
  uint32_t weight = 0;
  double expected = 0;   // issues at weight / W of the window's sum
  uint32_t got = 0;
  uint32_t escalations = 0;
  double deviation = 0;   // got / expected - 1
};

// Sixteen contexts at weights 1 to 15 and 15, each on a chain of 72 layered triangles
// of the given size, with rays from a 4 x 4 patch at z = 150 to the 16 x 16 square at
// z = -100. The windows start 15,000 cycles after reset. Prints every context of every
// window and returns them in shares, or false without a figure.
bool sixteen_windows(const std::string &name, uint64_t seed, double layer_size, unsigned windows, bool quiet_checks,
                     std::vector<WindowShare> &shares, std::vector<Gap> *gaps = nullptr) {
  const std::vector<uint32_t> weights = ramp(16);
  ShareScene scene;
  scene.kind = SceneKind::kLayers;
  scene.triangles = 72;
  scene.leaf = 1;
  scene.chain = true;
  scene.aim = Aim::kPatch;
  scene.layer_size = layer_size;
  ShareEdges edges;
  edges.from_reset = true;
  double worst = saturated_share(name, seed, weights, windows, 15000, quiet_checks, scene, nullptr, &edges);
  if (worst < 0) return false;
  if (gaps) *gaps = edges.gaps;

  uint32_t total_weight = 0;
  for (uint32_t w : weights) total_weight += w;
  shares.clear();
  for (unsigned k = 1; k <= windows; k++) {
    uint64_t sum = 0;
    for (size_t i = 0; i < weights.size(); i++) sum += uint32_t(edges.box[k][i] - edges.box[k - 1][i]);
    printf("  window %u, %" PRIu64 " box issues\n", k, sum);
    for (size_t i = 0; i < weights.size(); i++) {
      WindowShare w;
      w.window = k;
      w.ctx = unsigned(i);
      w.weight = weights[i];
      w.expected = double(sum) * weights[i] / total_weight;
      w.got = uint32_t(edges.box[k][i] - edges.box[k - 1][i]);
      w.escalations = uint32_t(edges.escalations[k][i] - edges.escalations[k - 1][i]);
      w.deviation = double(w.got) / w.expected - 1;
      printf("    context %u, weight %u: %u box issues, expected share %.4f (%.1f issues), %+.2f%%, %u escalations\n",
             w.ctx, w.weight, w.got, double(weights[i]) / total_weight, w.expected, 100 * w.deviation, w.escalations);
      shares.push_back(w);
    }
  }
  return true;
}

std::string share_case(uint64_t seed, const WindowShare &w) {
  char text[200];
  snprintf(text, sizeof text, "seed %" PRIu64 ", window %u, context %u, weight %u: expected %.1f, got %u, %u escalations "
           "(%+.2f%%)", seed, w.window, w.ctx, w.weight, w.expected, w.got, w.escalations, 100 * w.deviation);
  return text;
}

// Triangle size of the sixteen-context load on larger triangles
constexpr double kLargeLayers = 0.6;

// The sixteen-context load in CI on one seed over eight windows, and sixteen in the
// sweep's long form. fair-sixteen runs it on triangles of size 0.6 and
// fair-sixteen-small on the 0.0625 of the other layered scenes.
int fair_sixteen_test(const std::string &name, double layer_size, uint64_t seed) {
  const unsigned windows = g_long ? 16 : 8;
  std::vector<WindowShare> shares;
  if (!sixteen_windows(name + "-share", seed, layer_size, windows, true, shares)) {
    printf("%s: seed %" PRIu64 ", no figure: FAIL\n", name.c_str(), seed);
    printf("%s: 0 passed, 1 failed\n", name.c_str());
    return 1;
  }
  const WindowShare *worst = &shares[0];
  for (const WindowShare &w : shares) {
    if (std::fabs(w.deviation) > 0.05) printf("%s: case %s\n", name.c_str(), share_case(seed, w).c_str());
    if (std::fabs(w.deviation) > std::fabs(worst->deviation)) worst = &w;
  }
  bool met = std::fabs(worst->deviation) <= 0.05;
  printf("%s: seed %" PRIu64 ", worst box-share deviation %.2f%% of the weight share in window %u, context %u "
         "(weight %u), over %u windows of %" PRIu64 " cycles (target within 5%%): %s\n",
         name.c_str(), seed, 100 * std::fabs(worst->deviation), worst->window, worst->ctx, worst->weight, windows,
         kWindow, met ? "PASS" : "FAIL");
  printf("%s: %u passed, %u failed\n", name.c_str(), met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

// One seed of measure-fairness-sixteen, eight windows. The make target runs the
// seeds and sums their lines.
int fairness_sixteen(uint64_t seed) {
  const char *name = "measure-fairness-sixteen";
  const unsigned windows = 8;
  std::vector<WindowShare> shares;
  std::vector<Gap> gaps;
  if (!sixteen_windows(name + std::string("-") + std::to_string(seed), seed, kLargeLayers, windows, false, shares,
                       &gaps)) {
    printf("%s: seed %" PRIu64 ", no figure\n", name, seed);
    return 1;
  }
  const WindowShare *worst = &shares[0];
  std::vector<double> window_worst(windows + 1, 0);
  for (const WindowShare &w : shares) {
    if (std::fabs(w.deviation) > 0.05) printf("%s: case %s\n", name, share_case(seed, w).c_str());
    if (std::fabs(w.deviation) > std::fabs(worst->deviation)) worst = &w;
    window_worst[w.window] = std::max(window_worst[w.window], std::fabs(w.deviation));
  }
  unsigned within = 0;
  for (unsigned k = 1; k <= windows; k++) within += window_worst[k] <= 0.05;
  bool met = within == windows;
  size_t gap_ctx = std::max_element(gaps.begin(), gaps.end(), by_length) - gaps.begin();
  const Gap &gap = gaps[gap_ctx];
  std::string gap_text =
      gap.length ? ", cycles " + std::to_string(gap.first) + " to " + std::to_string(gap.first + gap.length - 1) : "";
  printf("%s: seed %" PRIu64 ", worst window %.2f%% (window %u, context %u, weight %u, expected %.1f, got %u, %u "
         "escalations), longest run without an admitted ray %" PRIu64 " cycles (context %zu%s), %u of %u windows "
         "within 5%%: %s\n",
         name, seed, 100 * std::fabs(worst->deviation), worst->window, worst->ctx, worst->weight, worst->expected,
         worst->got, worst->escalations, gap.length, gap_ctx, gap_text.c_str(), within, windows, verdict(met));
  return met ? 0 : 1;
}

// The paced share test, kept from before the saturated cores: every context is held
// eight rays above its weighted slot limit and sends on its ports in turn. One window
// is measured, and four in the sweep's long form (+long).
int paced_share(uint64_t seed) {
  Bench b("top-share", seed, g_argc, g_argv);
  prepare(b, false);
  const std::vector<unsigned> contexts = {0, 1, 2, 3};
  const uint32_t weights[4] = {1, 2, 3, 6};
  const uint32_t total_weight = 12;
  std::vector<Stream> streams;
  for (unsigned c : contexts) streams.push_back(load_stream(b, c, 96, 2, Aim::kVolume, seed + c));
  b.global_reset(10);
  std::vector<ContextSetup> setups = setups_for(streams);
  for (unsigned c : contexts) {
    setups[c].weight = weights[c];
    setups[c].min_slots = kSlotShare * weights[c] * 3 / (4 * total_weight);
    setups[c].waymask = 0x3u << (2 * c);
  }
  if (!b.configure(setups) || !raise_caps(b, streams)) return no_figure(b, "the contexts could not be configured");

  Feeder feeder(b);
  // The share rule divides 225 - N slots among the N weighted contexts
  const unsigned shared = kSlotShare + 1 - unsigned(contexts.size());
  unsigned limit[4];
  for (size_t i = 0; i < streams.size(); i++) {
    limit[i] = (shared * weights[i] + total_weight - 1) / total_weight;
    std::vector<unsigned> ports;
    for (unsigned p = 0; p < kPorts; p++) ports.push_back((unsigned(i) + p) % kPorts);
    feeder.add_paced(streams[i], ports, limit[i] + 8);
  }
  b.on_cycle = [&feeder]() { feeder.tick(); };
  b.on_final = [&feeder](uint32_t tag, uint32_t status, uint64_t) { feeder.finished(tag, status); };

  b.run(5000);
  std::vector<uint32_t> issues0, issues1;
  std::vector<uint64_t> at0, at1;
  uint64_t edge = b.cycle + 16;
  uint32_t least_held = 256;
  bool saturated = true, within = true;
  auto check_held = [&]() {
    bool read = true;
    for (size_t i = 0; i < contexts.size() && read; i++) {
      uint32_t held = 0;
      read = b.apb_read(JRT_CTX_REG(contexts[i], JRT_CREG_IN_FLIGHT), held);
      least_held = std::min(least_held, held);
      saturated = saturated && (held >= limit[i] || feeder.open(i) > held);
      within = within && held <= limit[i];
    }
    return read;
  };
  const unsigned windows = g_long ? 4 : 1;
  bool ok = run_to(b, edge) && read_counters(b, contexts, JRT_CNT_BOX_ISSUES, issues0, at0) && check_held();
  uint64_t sum = 0;
  double worst = 0;
  for (unsigned k = 1; k <= windows && ok; k++) {
    ok = run_to(b, edge + k * kWindow) && read_counters(b, contexts, JRT_CNT_BOX_ISSUES, issues1, at1);
    ok = ok && check_held();
    if (!ok) break;
    uint64_t window_sum = 0;
    for (size_t i = 0; i < 4; i++) window_sum += uint32_t(issues1[i] - issues0[i]);
    printf("  paced load, window %u, shares", k);
    for (size_t i = 0; i < 4; i++) {
      double want = double(weights[i]) / total_weight;
      double share = window_sum ? double(uint32_t(issues1[i] - issues0[i])) / double(window_sum) : 0;
      worst = std::max(worst, std::fabs(share / want - 1));
      printf(" %.4f", share);
    }
    printf("\n");
    sum += window_sum;
    issues0 = issues1;
  }
  if (!ok || !settle(b, &feeder, true)) return no_figure(b, "the run did not finish cleanly");
  printf("  weight shares 0.0833 0.1667 0.2500 0.5000, fewest slots held %u\n", least_held);
  b.expect(sum > 0, "no box issues at all");
  b.expect(saturated, "a context below its slot limit had no ray left to offer at a window edge");
  b.expect(within, "a context held more slots than its weighted limit at a window edge");
  b.expect(worst <= 0.05, "a context's box share is more than 5% away from its weight");
  printf("  worst share deviation %.1f%% of the weight share, %.3f box issues per cycle\n", 100 * worst,
         double(sum) / double(windows * kWindow));
  return b.finish();
}

// Isolation: a victim context on ways 0 to 3 keeps a set number of rays open on all
// ports, while three aggressors on ways 4 to 7 fire incoherent rays from saturated cores
struct IsolationRun {
  bool valid = false;
  double rate = 0;
  uint32_t done = 0;
  uint64_t victim_reads = 0;
  uint64_t aggressor_reads = 0;
  double box_use = 0;       // victim box issues per cycle
  double leaf_use = 0;      // victim leaf issues per cycle
  double divider_use = 0;   // the model's divides for the victim's rays over the divider's rate
  double box_per_ray = 0;
  double leaf_per_ray = 0;
  double aggressor_reads_per_issue = 0;   // over their box and leaf issues
  double aggressor_miss_rate = 0;         // reads over issues less reads
};

// With missing set, each aggressor walks 8,192 triangles through one way of its own,
// so most of its lookups miss
IsolationRun isolation_run(uint64_t seed, bool aggressors, unsigned victim_open, uint32_t victim_weight,
                           unsigned warm_up, unsigned measure_cycles, bool missing = false) {
  std::string name = "measure-isolation-" + std::to_string(victim_open) + "-w" + std::to_string(victim_weight) +
                     (missing ? "-missing" : "") + (aggressors ? "-shared" : "-solo");
  Bench b(name, seed, g_argc, g_argv);
  prepare(b, true);
  std::vector<Stream> streams;
  streams.push_back(load_stream(b, 0, 48, 4, Aim::kTriangle, seed));
  for (unsigned c = 1; c < 4; c++) {
    streams.push_back(load_stream(b, c, missing ? 8192 : 2048, 4, Aim::kTriangle, seed + c));
  }
  b.global_reset(10);
  std::vector<ContextSetup> setups = setups_for(streams);
  setups[0].weight = victim_weight;
  setups[0].waymask = 0x0F;
  for (unsigned c = 1; c < 4; c++) setups[c].waymask = missing ? 0x08u << c : 0xF0;
  IsolationRun out;
  if (!b.configure(setups) || !raise_caps(b, streams)) {
    b.finish();
    return out;
  }

  // The aggressors stay RUNNING but send nothing in the solo run
  Feeder feeder(b);
  feeder.add_paced(streams[0], all_ports(), victim_open);
  if (aggressors) {
    for (unsigned c = 1; c < 4; c++) feeder.add_saturated(streams[c], all_ports(), kCoreDepth);
  }
  b.on_cycle = [&feeder]() { feeder.tick(); };
  b.on_final = [&feeder](uint32_t tag, uint32_t status, uint64_t) { feeder.finished(tag, status); };

  b.run(warm_up);
  const std::vector<unsigned> victim = {0}, others = {1, 2, 3};
  Counters first, last, others_first, others_last;
  uint64_t reads0 = b.axi.stats.reads_by_ctx[0];
  uint64_t others0 = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0];
  uint64_t idle0 = idle_port_cycles(b);
  uint64_t start = b.cycle;
  bool ok = first.read(b, victim) && others_first.read(b, others);
  feeder.counting = true;
  ok = ok && run_to(b, start + measure_cycles) && last.read(b, victim) && others_last.read(b, others);
  feeder.counting = false;
  uint64_t idle = idle_port_cycles(b) - idle0;
  out.victim_reads = b.axi.stats.reads_by_ctx[0] - reads0;
  out.aggressor_reads = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0] - others0;
  out.done = last.done[0] - first.done[0];
  out.rate = double(out.done) / double(measure_cycles);
  out.box_use = double(last.box[0] - first.box[0]) / double(measure_cycles);
  out.leaf_use = double(last.leaf[0] - first.leaf[0]) / double(measure_cycles);
  out.divider_use = double(feeder.demand[0].divides) / (double(measure_cycles) * kDividesPerCycle);
  out.box_per_ray = out.done ? double(last.box[0] - first.box[0]) / out.done : 0;
  out.leaf_per_ray = out.done ? double(last.leaf[0] - first.leaf[0]) / out.done : 0;
  // A ray that misses is issued again after its fill, so a read stands for two issues
  // and the walk's own lookups are the issues less the reads. Issues that found no
  // free MSHR or way count as lookups too, so the miss rate errs low.
  uint64_t issues = 0;
  for (size_t i = 0; i < others.size(); i++) {
    issues += uint32_t(others_last.box[i] - others_first.box[i]) + uint32_t(others_last.leaf[i] - others_first.leaf[i]);
  }
  out.aggressor_reads_per_issue = issues ? double(out.aggressor_reads) / double(issues) : 0;
  out.aggressor_miss_rate =
      issues > out.aggressor_reads ? double(out.aggressor_reads) / double(issues - out.aggressor_reads) : 0;
  printf("  %u open, weight %u, %s: %u rays in %u cycles (%.4f per cycle), box pipe %.3f, leaf pipe %.3f, divider "
         "%.3f, %.2f box and %.2f leaf issues per finished ray, victim reads %" PRIu64 ", aggressor reads %" PRIu64
         " (%.2f per aggressor issue, a miss rate of at least %.2f), %" PRIu64
         " port cycles without a ray offered\n",
         victim_open, victim_weight, aggressors ? "with aggressors" : "solo", out.done, measure_cycles, out.rate,
         out.box_use, out.leaf_use, out.divider_use, out.box_per_ray, out.leaf_per_ray, out.victim_reads,
         out.aggressor_reads, out.aggressor_reads_per_issue, out.aggressor_miss_rate, idle);
  out.valid = ok && settle(b, &feeder, false) && (!aggressors || idle == 0);
  if (aggressors && idle != 0) printf("  a port went without a ray to offer, so the aggressors were not saturated\n");
  b.finish();
  return out;
}

// Every case whose solo use is inside the victim's weighted share is judged
int isolation(uint64_t seed) {
  const unsigned warm_up = 10000, cycles = 30000;
  struct Case {
    uint32_t weight;
    unsigned open;
    bool missing;
  };
  bool missing_only = false;
  for (int i = 1; i < g_argc; i++) missing_only = missing_only || std::string(g_argv[i]) == "+missing_only";
  std::vector<Case> cases;
  for (uint32_t weight : {1u, 4u}) {
    for (unsigned open : {4u, 8u, 16u, 32u}) {
      if (!missing_only) cases.push_back({weight, open, false});
    }
  }
  cases.push_back({1, 8, true});
  bool all_valid = true, all_met = true;
  unsigned judged = 0;
  std::vector<std::string> lines;
  for (const Case &c : cases) {
    uint32_t weight = c.weight;
    unsigned open = c.open;
    double share = double(weight) / double(weight + 3);
    {
      IsolationRun solo = isolation_run(seed, false, open, weight, warm_up, cycles, c.missing);
      IsolationRun shared =
          solo.valid ? isolation_run(seed, true, open, weight, warm_up, cycles, c.missing) : IsolationRun();
      char text[500];
      const char *label = c.missing ? " against aggressors that miss" : "";
      if (!solo.valid || !shared.valid || solo.done == 0) {
        snprintf(text, sizeof text, "victim weight %u, %u open%s: no figure, a run did not finish cleanly", weight,
                 open, label);
        all_valid = false;
        lines.push_back(text);
        continue;
      }
      // Aggressors that miss on fewer than half their lookups do not make this case
      if (c.missing && shared.aggressor_miss_rate < 0.5) {
        snprintf(text, sizeof text,
                 "victim weight %u, %u open%s: no figure, the aggressors missed on only %.2f of their lookups",
                 weight, open, label, shared.aggressor_miss_rate);
        all_valid = false;
        lines.push_back(text);
        continue;
      }
      double kept = shared.rate / solo.rate;
      std::vector<std::string> over;
      if (solo.box_use > share) over.push_back("box pipe");
      if (solo.leaf_use > share) over.push_back("leaf pipe");
      if (solo.divider_use > share) over.push_back("divider");
      std::string outside;
      for (size_t i = 0; i < over.size(); i++) {
        outside += (i == 0 ? " " : i + 1 == over.size() ? " and " : ", ") + over[i];
      }
      if (outside.empty()) {
        judged++;
        all_met = all_met && kept >= 0.9;
        snprintf(text, sizeof text,
                 "victim weight %u (share %.3f), %u open%s: keeps %.1f%% of its solo rate, solo use box %.3f, leaf "
                 "%.3f, divider %.3f, aggressor miss rate %.2f, inside its share (target at least 90%%): %s",
                 weight, share, open, label, 100 * kept, solo.box_use, solo.leaf_use, solo.divider_use,
                 shared.aggressor_miss_rate, verdict(kept >= 0.9));
      } else {
        snprintf(text, sizeof text,
                 "victim weight %u (share %.3f), %u open%s: keeps %.1f%% of its solo rate, solo use box %.3f, leaf "
                 "%.3f, divider %.3f, aggressor miss rate %.2f, not judged because the victim alone uses "
                 "more than its share of the%s",
                 weight, share, open, label, 100 * kept, solo.box_use, solo.leaf_use, solo.divider_use,
                 shared.aggressor_miss_rate, outside.c_str());
      }
      lines.push_back(text);
    }
  }
  for (const auto &line : lines) printf("measure-isolation: %s\n", line.c_str());
  if (judged == 0) printf("measure-isolation: no figure, no case has a solo use inside the victim's share\n");
  bool met = all_valid && all_met && judged > 0;
  printf("measure-isolation: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

// The isolation test of CI: a warmed victim on ways 0 to 3 must read nothing from
// memory while three aggressors on ways 4 to 7 miss, and must keep finishing rays
int isolation_smoke(uint64_t seed) {
  Bench b("top-isolation", seed, g_argc, g_argv);
  prepare(b, false);
  std::vector<Stream> streams;
  streams.push_back(load_stream(b, 0, 16, 4, Aim::kTriangle, seed));
  for (unsigned c = 1; c < 4; c++) streams.push_back(load_stream(b, c, 2048, 4, Aim::kTriangle, seed + c));
  b.global_reset(10);
  std::vector<ContextSetup> setups = setups_for(streams);
  setups[0].min_slots = 32;
  setups[0].waymask = 0x0F;
  for (unsigned c = 1; c < 4; c++) setups[c].waymask = 0xF0;
  if (!b.configure(setups) || !raise_caps(b, streams)) return no_figure(b, "the contexts could not be configured");

  Feeder victim(b), others(b);
  victim.add_paced(streams[0], {0}, 32);
  for (unsigned c = 1; c < 4; c++) others.add_paced(streams[c], {c}, 72);
  others.set_running(false);
  b.on_cycle = [&]() {
    victim.tick();
    others.tick();
  };
  b.on_final = [&](uint32_t tag, uint32_t status, uint64_t) {
    victim.finished(tag, status);
    others.finished(tag, status);
  };

  // Warm the victim's lines alone, then check a solo phase and a shared phase
  b.run(4000);
  uint64_t before = b.axi.stats.reads_by_ctx[0];
  b.run(4000);
  uint64_t solo_reads = b.axi.stats.reads_by_ctx[0] - before;
  uint64_t shared_from = b.axi.stats.reads_by_ctx[0];
  others.set_running(true);
  b.run(2000);
  uint32_t done0 = 0, done1 = 0;
  uint64_t others0 = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0];
  bool ok = b.apb_read(JRT_CNT_REG(0, JRT_CNT_RAYS_DONE), done0);
  const uint64_t shared_cycles = g_long ? 30000 : 3000;
  ok = ok && run_to(b, b.cycle + shared_cycles) && b.apb_read(JRT_CNT_REG(0, JRT_CNT_RAYS_DONE), done1);
  uint64_t shared_reads = b.axi.stats.reads_by_ctx[0] - shared_from;
  uint64_t aggressor_reads = b.axi.stats.reads - b.axi.stats.reads_by_ctx[0] - others0;
  printf("  victim finished %u rays in %" PRIu64 " cycles with aggressors, victim reads %" PRIu64 " solo and %" PRIu64
         " shared, aggressor reads %" PRIu64 "\n",
         done1 - done0, shared_cycles, solo_reads, shared_reads, aggressor_reads);
  b.expect(solo_reads == 0, "the warmed victim read memory " + std::to_string(solo_reads) + " times on its own");
  b.expect(shared_reads == 0, "the warmed victim read memory " + std::to_string(shared_reads) +
                                  " times while the aggressors ran, so its lines were evicted");
  b.expect(done1 > done0, "the victim finished no ray while the aggressors ran");
  b.expect(aggressor_reads > 0, "the aggressors never missed, so they did not load the cache");
  victim.set_running(false);
  if (!ok || !settle(b, &others, true)) b.fail("the run did not finish cleanly");
  return b.finish();
}

// One figure of the checker's lines, or false when it is missing
bool checker_value_in(const std::vector<std::string> &lines, const std::string &key, uint64_t &value) {
  for (const auto &line : lines) {
    size_t at = line.find(key);
    if (at == std::string::npos) continue;
    value = strtoull(line.c_str() + at + key.size(), nullptr, 10);
    return true;
  }
  return false;
}

// The end-of-run lines of the wait and bound checkers, without the per-ray lines
std::vector<std::string> checker_lines(const std::string &text) {
  std::vector<std::string> lines;
  std::istringstream in(text);
  std::string line;
  while (std::getline(in, line)) {
    bool ours = line.rfind("wait-check:", 0) == 0 || line.rfind("bound-check:", 0) == 0 ||
                line.rfind("commit-turn:", 0) == 0 || line.rfind("commit-list:", 0) == 0;
    if (ours && line.find("late ray") == std::string::npos && line.find("still waiting") == std::string::npos) {
      lines.push_back(line);
    }
  }
  return lines;
}

// The figure after "max=" on the first checker line that names the path
bool path_max(const std::vector<std::string> &lines, const std::string &name, uint64_t &value) {
  for (const auto &line : lines) {
    size_t at = line.find(name);
    size_t key = at == std::string::npos ? at : line.find("max=", at);
    if (key == std::string::npos) continue;
    value = strtoull(line.c_str() + key + 4, nullptr, 10);
    return true;
  }
  return false;
}

struct PathWaits {
  bool found = false;          // the setup, box and leaf lines are there
  bool paths_found = false;    // a path= line for each reissue and held path
  std::string paths_missing;   // those path= lines that are missing
  uint64_t largest = 0;          // scheduler paths
  uint64_t commit_largest = 0;   // commit divide list
  uint64_t violations = 0;
  std::string text;            // "setup 57, object-space 12, ..."
  std::string escalations;     // the checker's own escalation lines
  // pipe=<setup|box|leaf> ctx=<n> count=<n>, by pipeline and context
  std::map<std::string, std::map<unsigned, uint64_t>> escalations_by_pipe;
  std::string over_rows;       // figures above the bound that their checker line states
};

PathWaits path_waits(const std::vector<std::string> &lines) {
  // A path may be named by either of two checker lines, the first one found counts.
  // The commit divide list is not a scheduler wait and has a row of its own in the
  // budget, so it is printed but kept out of the largest wait. Resumed rays are leaf
  // rays.
  const struct {
    const char *name, *key, *other;
    bool scheduler;
  } paths[] = {
      {"setup", "list=setup", "", true},
      {"object-space", "path=object ", "object queue", true},
      {"box", "list=box", "", true},
      {"box reissue", "path=box-reissue ", "", true},
      {"deep", "wait-check: deep", "", true},
      {"leaf", "list=leaf", "", true},
      {"leaf reissue", "path=leaf-reissue ", "", true},
      {"held records", "path=held ", "held record", true},
      {"commit finish", "commit-list: finish", "turn: finish", false},
      {"commit any-hit", " anyhit max", "", false},
      {"commit list", "path=commit ", "", false},
  };
  PathWaits out;
  unsigned core = 0;
  for (const auto &path : paths) {
    uint64_t value = 0;
    bool seen = path_max(lines, path.key, value) || (*path.other && path_max(lines, path.other, value));
    std::string name = path.name;
    if (seen && (name == "setup" || name == "box" || name == "leaf")) core++;
    if (seen && path.scheduler) out.largest = std::max(out.largest, value);
    if (seen && !path.scheduler) out.commit_largest = std::max(out.commit_largest, value);
    out.text += (out.text.empty() ? "" : ", ") + name + " " + (seen ? std::to_string(value) : "not reported");
  }
  out.found = core == 3 && checker_value_in(lines, "wait-check: violations=", out.violations);
  for (const auto &line : lines) {
    if (line.find("escalation") != std::string::npos) out.escalations += "\n    " + line;
  }

  // The wait checker's lines per path and per pipeline and context
  for (const char *path : {"box-reissue", "leaf-reissue", "held", "object"}) {
    uint64_t ignored = 0;
    if (!path_max(lines, std::string("wait-check: path=") + path + " ", ignored)) {
      out.paths_missing += (out.paths_missing.empty() ? "" : ", ") + std::string(path);
    }
  }
  out.paths_found = out.paths_missing.empty();
  const std::regex escalation("wait-check: escalations pipe=([a-z]+) ctx=([0-9]+) count=([0-9]+)");
  for (const auto &line : lines) {
    std::smatch m;
    if (!std::regex_search(line, m, escalation)) continue;
    out.escalations_by_pipe[m[1].str()][unsigned(std::stoul(m[2].str()))] += std::stoull(m[3].str());
  }

  // Figures written as "<name> max=N (bound M)"
  const std::regex stated("([a-z][a-z ]*) max=([0-9]+) \\(bound ([0-9]+)\\)");
  for (const auto &line : lines) {
    for (std::sregex_iterator it(line.begin(), line.end(), stated), end; it != end; ++it) {
      uint64_t value = strtoull((*it)[2].str().c_str(), nullptr, 10);
      uint64_t bound = strtoull((*it)[3].str().c_str(), nullptr, 10);
      if (value <= bound) continue;
      out.over_rows += (out.over_rows.empty() ? "" : ", ") + (*it)[1].str() + " " + std::to_string(value) +
                       " against " + std::to_string(bound);
    }
  }
  return out;
}

// A saturated run of the given streams from reset, with figures over the measured cycles
struct SaturatedFigures {
  bool clean = false;
  uint64_t idle = 0;
  uint64_t cycles = 0;
  double worst_share = 0;
  Counters first, last;
  // Counters after the run has settled, since reset
  bool end_read = false;
  Counters end;
  PathWaits waits;
  std::vector<std::string> checker;
};

SaturatedFigures saturated_run(Bench &b, const std::vector<Stream> &streams, const std::vector<uint32_t> &weights,
                               unsigned warm_up, unsigned measure) {
  SaturatedFigures out;
  std::vector<unsigned> contexts;
  uint32_t total_weight = 0;
  for (const Stream &s : streams) contexts.push_back(s.ctx);
  for (uint32_t w : weights) total_weight += w;
  unsigned ways = std::max<unsigned>(1, 8 / unsigned(contexts.size()));
  std::vector<ContextSetup> setups = setups_for(streams);
  for (size_t i = 0; i < contexts.size(); i++) {
    setups[contexts[i]].weight = weights[i];
    setups[contexts[i]].waymask = ((1u << ways) - 1) << ((ways * contexts[i]) % 8);
  }
  if (!b.configure(setups) || !raise_caps(b, streams)) {
    b.fail("the contexts could not be configured");
    return out;
  }
  Feeder feeder(b);
  for (const Stream &s : streams) feeder.add_saturated(s, all_ports(), kCoreDepth);
  b.on_cycle = [&feeder]() { feeder.tick(); };
  b.on_final = [&feeder](uint32_t tag, uint32_t status, uint64_t) { feeder.finished(tag, status); };

  b.run(warm_up);
  bool ok = out.first.read(b, contexts);
  uint64_t idle0 = idle_port_cycles(b);
  uint64_t start = b.cycle;
  feeder.counting = true;
  ok = ok && run_to(b, b.cycle + measure) && out.last.read(b, contexts);
  feeder.counting = false;
  out.cycles = b.cycle - start;
  out.idle = idle_port_cycles(b) - idle0;
  out.clean = ok && settle(b, &feeder, false);
  out.end_read = !b.dead() && out.end.read(b, contexts);

  uint64_t sum = 0;
  for (size_t i = 0; i < contexts.size(); i++) sum += uint32_t(out.last.box[i] - out.first.box[i]);
  std::ostringstream shares;
  for (size_t i = 0; i < contexts.size(); i++) {
    double want = double(weights[i]) / total_weight;
    double share = sum ? double(uint32_t(out.last.box[i] - out.first.box[i])) / double(sum) : 0;
    out.worst_share = std::max(out.worst_share, std::fabs(share / want - 1));
    char text[32];
    snprintf(text, sizeof text, " %.4f/%.4f", share, want);
    shares << text;
  }
  printf("  box share against weight share over %" PRIu64 " cycles:%s\n", out.cycles, shares.str().c_str());
  print_per_ray("", contexts, out.first, out.last, feeder);
  printf("  %" PRIu64 " port cycles without a ray offered, %u rays drawn again, %u sent without the wanted shape\n",
         out.idle, feeder.redrawn, feeder.unfit);
  b.finish();
  out.checker = checker_lines(b.end_simulation());
  out.waits = path_waits(out.checker);
  return out;
}

// ESCALATIONS counts a context's escalations in all three schedulers together
std::string escalation_text(const std::vector<unsigned> &contexts, const SaturatedFigures &f) {
  std::string text = "ESCALATIONS by context";
  uint32_t sum = 0;
  for (size_t i = 0; i < contexts.size(); i++) {
    uint32_t count = f.last.escalations[i] - f.first.escalations[i];
    sum += count;
    text += (i ? ", " : " ") + std::to_string(contexts[i]) + ":" + std::to_string(count);
  }
  text += " (" + std::to_string(sum) + " in all)";

  // The checker prints a line only for a pipeline and context that escalated, and its
  // path lines show that it prints them at all
  text += "\n  escalations by pipeline and context (wait checker, whole run):";
  for (const char *pipeline : {"setup", "box", "leaf"}) {
    text += std::string("\n    ") + pipeline + ":";
    if (!f.waits.paths_found) {
      text += " not reported";
      continue;
    }
    auto found = f.waits.escalations_by_pipe.find(pipeline);
    uint64_t all = 0;
    for (unsigned ctx : contexts) {
      uint64_t count = 0;
      if (found != f.waits.escalations_by_pipe.end() && found->second.count(ctx)) count = found->second.at(ctx);
      all += count;
      text += " " + std::to_string(ctx) + ":" + std::to_string(count);
    }
    text += " (" + std::to_string(all) + " in all)";
  }
  text += "\n  the checker's escalation lines:" + (f.waits.escalations.empty() ? " none" : f.waits.escalations);
  if (f.end_read) {
    text += "\n  ESCALATIONS since reset, read after the run:";
    for (size_t i = 0; i < contexts.size(); i++) {
      text += " " + std::to_string(contexts[i]) + ":" + std::to_string(f.end.escalations[i]);
    }
  }
  return text;
}

// ESCALATIONS read after the run against the wait checker's count at the scheduler
// outputs. No context is reset during a saturated run, so both cover the whole run.
std::string escalation_mismatch(const std::vector<unsigned> &contexts, const SaturatedFigures &f) {
  if (!f.end_read) return "ESCALATIONS could not be read after the run";
  if (!f.waits.paths_found) return "the wait checker did not print its escalations by pipeline";
  std::string text;
  for (size_t i = 0; i < contexts.size(); i++) {
    uint64_t counted = 0;
    for (const auto &pipeline : f.waits.escalations_by_pipe) {
      auto found = pipeline.second.find(contexts[i]);
      if (found != pipeline.second.end()) counted += found->second;
    }
    if (uint64_t(f.end.escalations[i]) == counted) continue;
    text += (text.empty() ? "" : ", ") + std::string("ESCALATIONS of context ") + std::to_string(contexts[i]) +
            " is " + std::to_string(f.end.escalations[i]) + " after the run, the wait checker counted " +
            std::to_string(counted);
  }
  return text;
}

std::string weight_list(const std::vector<uint32_t> &weights) {
  if (weights.size() == 16) return "sixteen contexts at 1 to 15 and 15";
  if (weights.size() == 15) return "weights 1 to 15";
  std::string text = "weights";
  for (size_t i = 0; i < weights.size(); i++) text += (i ? ", " : " ") + std::to_string(weights[i]);
  return text;
}

// Bounded wait on saturated cores. The run counts violations instead of stopping
// (+wait_report_only), so the checker's figures are printed either way.
bool wait_case(const std::string &name, uint64_t seed, const std::vector<uint32_t> &weights, std::string &summary) {
  Bench b(name, seed, g_argc, g_argv);
  prepare(b, true);
  std::vector<Stream> streams;
  std::vector<unsigned> contexts;
  for (unsigned c = 0; c < weights.size(); c++) {
    contexts.push_back(c);
    streams.push_back(load_stream(b, c, 96, 2, Aim::kTriangle, seed + c));
  }
  b.global_reset(10);
  SaturatedFigures f = saturated_run(b, streams, weights, 10000, 50000);
  printf("  %s\n", escalation_text(contexts, f).c_str());

  if (!f.waits.found) {
    summary = weight_list(weights) + ": no figure, the wait checker's end-of-run lines are missing";
    return false;
  }
  // A path that the checker does not report is not judged, so the case cannot pass
  std::string counted = escalation_mismatch(contexts, f);
  bool met = f.clean && f.idle == 0 && f.waits.paths_found &&
             std::max(f.waits.largest, f.waits.commit_largest) <= kWaitTarget && f.waits.violations == 0 &&
             counted.empty();
  std::string missing = f.waits.paths_found ? "" : ", not reported by the wait checker: " + f.waits.paths_missing;
  char line[1200];
  snprintf(line, sizeof line,
           "%s: largest wait per path %s cycles (target %" PRIu64 " at most on every path, commit's divide "
           "list included, against the specification's commit rows of at most %" PRIu64 " outside a burst), %" PRIu64
           " violations, worst box-share deviation %.1f%%%s%s%s: %s",
           weight_list(weights).c_str(), f.waits.text.c_str(), kWaitTarget, kCommitRow, f.waits.violations,
           100 * f.worst_share, f.clean ? "" : ", the run did not finish cleanly",
           f.idle == 0 ? "" : ", the cores were not saturated", missing.c_str(), verdict(met));
  summary = line;
  if (!f.waits.over_rows.empty()) summary += ", over the bounds their checker states: " + f.waits.over_rows;
  if (!counted.empty()) summary += ", " + counted;
  uint32_t sum = 0;
  for (size_t i = 0; i < contexts.size(); i++) sum += f.last.escalations[i] - f.first.escalations[i];
  summary += ", " + std::to_string(sum) + " escalations in ESCALATIONS over the measured cycles";
  std::string split;
  for (const char *pipeline : {"setup", "box", "leaf"}) {
    uint64_t all = 0;
    auto found = f.waits.escalations_by_pipe.find(pipeline);
    if (found != f.waits.escalations_by_pipe.end()) {
      for (const auto &ctx : found->second) all += ctx.second;
    }
    split += (split.empty() ? "" : ", ") + std::string(pipeline) + " " + std::to_string(all);
  }
  summary += f.waits.paths_found ? ", by pipeline over the whole run " + split : ", by pipeline not reported";
  return met;
}

std::vector<uint32_t> ramp(unsigned count) {
  std::vector<uint32_t> weights;
  for (uint32_t w = 1; w <= 15; w++) weights.push_back(w);
  if (count == 16) weights.push_back(15);
  return weights;
}

// The three worst weight sets of the wait budget
int wait_bound(uint64_t seed) {
  const std::vector<std::vector<uint32_t>> cases = {{15, 15, 15, 1}, ramp(15), ramp(16)};
  bool all_met = true;
  std::vector<std::string> lines;
  for (size_t i = 0; i < cases.size(); i++) {
    if (g_case && size_t(g_case) != i + 1) continue;
    std::string summary;
    all_met = wait_case("measure-wait-" + std::to_string(i + 1), seed + i, cases[i], summary) && all_met;
    lines.push_back(summary);
  }
  for (const auto &line : lines) printf("measure-wait: %s\n", line.c_str());
  printf("measure-wait: %u passed, %u failed\n", all_met ? 1u : 0u, all_met ? 0u : 1u);
  return all_met ? 0 : 1;
}

// Every hit parks: non-opaque rays on leaves of four triangles, every candidate ignored
// so the ray walks on, on saturated cores
int parked(uint64_t seed) {
  const std::vector<uint32_t> weights = {1, 2, 3, 6};
  Bench b("measure-parked", seed, g_argc, g_argv);
  prepare(b, true);
  b.resume_delay_max = 20;
  std::vector<Stream> streams;
  std::vector<unsigned> contexts;
  for (unsigned c = 0; c < weights.size(); c++) {
    contexts.push_back(c);
    streams.push_back(load_stream(b, c, 96, 4, Aim::kTriangle, seed + c));
    streams.back().flags = JRT_RAY_FORCE_NON_OPAQUE;
    streams.back().policy = kIgnoreAll;
  }
  b.global_reset(10);
  unsigned anyhits0 = 0;
  b.on_result_beat0 = [&anyhits0](uint32_t, const uint32_t beat0[4]) {
    if ((beat0[1] & 0xF) == kAnyHit) anyhits0++;
  };
  SaturatedFigures f = saturated_run(b, streams, weights, g_short ? 5000 : 10000, g_short ? 10000 : 30000);
  printf("  %s\n", escalation_text(contexts, f).c_str());
  uint64_t leaf = 0, box = 0;
  for (size_t i = 0; i < contexts.size(); i++) {
    leaf += uint32_t(f.last.leaf[i] - f.first.leaf[i]);
    box += uint32_t(f.last.box[i] - f.first.box[i]);
  }
  double cycles = double(std::max<uint64_t>(f.cycles, 1));
  std::string counted = escalation_mismatch(contexts, f);
  bool met = f.waits.found && f.clean && f.idle == 0 && std::max(f.waits.largest, f.waits.commit_largest) <= kWaitTarget && f.waits.violations == 0 &&
             counted.empty();
  if (!counted.empty()) printf("measure-parked: %s\n", counted.c_str());
  printf("measure-parked: %.3f leaf issues and %.3f box issues per cycle, %u ANYHIT records in the run, largest "
         "wait per path %s cycles (target %" PRIu64 " at most on every path, commit's divide list "
         "included, against the specification's commit rows of at most %" PRIu64 " outside a burst), %" PRIu64 " violations%s%s: %s\n",
         double(leaf) / cycles, double(box) / cycles, anyhits0, f.waits.text.c_str(), kWaitTarget, kCommitRow,
         f.waits.violations, f.clean ? "" : ", the run did not finish cleanly",
         f.idle == 0 ? "" : ", the cores were not saturated", f.waits.found ? verdict(met) : "no figure");
  if (!f.waits.over_rows.empty()) {
    printf("measure-parked: over the bounds their checker states: %s\n", f.waits.over_rows.c_str());
  }
  printf("measure-parked: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

// Every ray enters two instances of one soup, on saturated cores at weights 1 and 15
int instances(uint64_t seed) {
  const std::vector<uint32_t> weights = {1, 15};
  Bench b("measure-instances", seed, g_argc, g_argv);
  prepare(b, true);
  std::vector<Stream> streams;
  std::vector<unsigned> contexts;
  for (unsigned c = 0; c < weights.size(); c++) {
    contexts.push_back(c);
    streams.push_back(load_stream(b, c, 48, 4, Aim::kTriangle, seed + c, SceneKind::kTwoInstances));
    streams.back().instance_entries = 2;
  }
  b.global_reset(10);
  SaturatedFigures f = saturated_run(b, streams, weights, g_short ? 5000 : 10000, g_short ? 10000 : 30000);
  printf("  %s\n", escalation_text(contexts, f).c_str());
  uint64_t object = 0;
  bool object_seen = path_max(f.checker, "object queue", object);
  std::string counted = escalation_mismatch(contexts, f);
  bool met = f.waits.found && f.clean && f.idle == 0 && std::max(f.waits.largest, f.waits.commit_largest) <= kWaitTarget && f.waits.violations == 0 &&
             counted.empty();
  if (!counted.empty()) printf("measure-instances: %s\n", counted.c_str());
  printf("measure-instances: object-space queue largest wait %s, largest wait per path %s cycles (target %" PRIu64
         " at most on every path, commit's divide list included, against the specification's commit rows of at most %" PRIu64 " outside a burst), %" PRIu64
         " violations%s%s: %s\n",
         object_seen ? std::to_string(object).c_str() : "not reported", f.waits.text.c_str(), kWaitTarget, kCommitRow,
         f.waits.violations, f.clean ? "" : ", the run did not finish cleanly",
         f.idle == 0 ? "" : ", the cores were not saturated", f.waits.found ? verdict(met) : "no figure");
  if (!f.waits.over_rows.empty()) {
    printf("measure-instances: over the bounds their checker states: %s\n", f.waits.over_rows.c_str());
  }
  printf("measure-instances: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

// Throughput: coherent primary rays of a pinhole camera in pixel order on saturated
// cores, over a second pass with the cache warm from the first
struct Camera {
  double eye[3];
  double corner[3];   // the image's top-left corner
  double across[3];   // one image width to the right
  double down[3];     // one image height down
};

RayRequest camera_ray(const Camera &camera, unsigned width, unsigned pixel) {
  double x = (pixel % width + 0.5) / width, y = (pixel / width % width + 0.5) / width;
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = fp_bits(float(camera.eye[i]));
    dir[i] = fp_bits(float(camera.corner[i] + x * camera.across[i] + y * camera.down[i] - camera.eye[i]));
  }
  return RayRequest::make(org, dir, 0, kPosInf, 0, 0, 0, 0xFF);
}

struct ThroughputRun {
  bool valid = false;
  double tests_per_cycle = 0;
  double issues_per_cycle = 0;
  double divides_per_ray = 0;
  double divider_use = 0;
  double box_per_ray = 0;
  double leaf_per_ray = 0;
  double model_box_per_ray = 0;
  double model_leaf_per_ray = 0;
  double miss_rate = 0;
  uint64_t cycles = 0;
  uint32_t rays = 0;
  PathWaits waits;
};

ThroughputRun throughput_run(const std::string &name, uint64_t seed, SceneKind kind, const Camera &camera,
                             unsigned width) {
  Bench b(name, seed, g_argc, g_argv);
  prepare(b, true);
  SceneOptions scene_options;
  scene_options.kind = kind;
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
  ThroughputRun out;
  if (!b.configure(setups)) {
    no_figure(b, "the context could not be configured");
    return out;
  }

  // Each core keeps sixteen rays waiting, taking the pixels in order
  Model model(b.memory);
  ContextConfig config;
  config.root = root;
  config.spill_base = spill_base(0);
  const unsigned pixels = width * width;
  unsigned sent = 0, limit = pixels;
  bool counting = false;
  std::map<uint32_t, std::pair<unsigned, unsigned>> needs;   // box steps, triangle tests
  uint64_t steps = 0, tests = 0, divides = 0, finished = 0;
  b.on_cycle = [&]() {
    for (unsigned port = 0; port < kPorts; port++) {
      while (sent < limit && b.waiting(port, 0) < 16) {
        RayRequest ray = camera_ray(camera, width, sent % pixels);
        Prediction p = model.predict(config, ray);
        uint32_t tag = b.send(port, ray, kAcceptAll);
        needs[tag] = {p.box_steps, p.triangle_tests};
        sent++;
      }
    }
  };
  b.on_final = [&](uint32_t tag, uint32_t status, uint64_t) {
    auto found = needs.find(tag);
    if (found == needs.end()) return;
    if (counting && status != kRetry) {
      steps += found->second.first;
      tests += found->second.second;
      divides += b.divides_by_tag[tag];
      finished++;
    }
    b.divides_by_tag.erase(tag);
    needs.erase(found);
  };

  // The measured window runs while the cores send the second pass, so they stay saturated
  bool ok = b.run_until([&]() { return sent == pixels; }, 20000000, "the first pass to be sent");
  limit = 2 * pixels;
  ok = ok && b.run_until([&]() { return sent >= pixels + pixels / 8; }, 20000000, "the second pass to start");
  Counters first, last;
  const std::vector<unsigned> contexts = {0};
  ok = ok && first.read(b, contexts);
  uint64_t start = b.cycle, reads0 = b.axi.stats.reads, idle0 = idle_port_cycles(b);
  counting = true;
  ok = ok && b.run_until([&]() { return sent == 2 * pixels; }, 20000000, "the second pass to be sent");
  ok = ok && last.read(b, contexts);
  counting = false;
  uint64_t idle = idle_port_cycles(b) - idle0;
  out.cycles = b.cycle - start;
  uint64_t reads = b.axi.stats.reads - reads0;
  b.on_cycle = nullptr;
  if (!ok || !settle(b, nullptr, false)) {
    no_figure(b, "the run did not finish cleanly");
    return out;
  }
  if (idle != 0) {
    no_figure(b, "a port went without a ray to offer, so the cores were not saturated");
    return out;
  }
  uint32_t box = last.box[0] - first.box[0], leaf = last.leaf[0] - first.leaf[0];
  out.rays = last.done[0] - first.done[0];
  double cycles = double(out.cycles);
  double rays = double(std::max<uint64_t>(finished, 1));
  out.tests_per_cycle = double(steps) / cycles;
  out.issues_per_cycle = double(box) / cycles;
  out.divides_per_ray = double(divides) / rays;
  out.divider_use = double(divides) / (cycles * kDividesPerCycle);
  out.box_per_ray = out.rays ? double(box) / out.rays : 0;
  out.leaf_per_ray = out.rays ? double(leaf) / out.rays : 0;
  out.model_box_per_ray = double(steps) / rays;
  out.model_leaf_per_ray = double(tests) / rays;
  out.miss_rate = box + leaf ? double(reads) / double(uint64_t(box) + leaf) : 0;
  out.valid = true;
  printf("  %s: %u rays finished in %" PRIu64 " cycles, %.3f box-node tests per cycle (%.3f box issues), %.2f "
         "divides per ray, divider utilization %.2f, %.2f box and %.2f leaf issues per finished ray (model %.2f box "
         "steps and %.2f triangle tests), miss rate %.4f\n",
         scene.name.c_str(), out.rays, out.cycles, out.tests_per_cycle, out.issues_per_cycle, out.divides_per_ray,
         out.divider_use, out.box_per_ray, out.leaf_per_ray, out.model_box_per_ray, out.model_leaf_per_ray,
         out.miss_rate);
  b.finish();
  out.waits = path_waits(checker_lines(b.end_simulation()));
  return out;
}

// Commit's divide list is judged on both scenes, the grid being the one bound by the divider
bool list_met(const ThroughputRun &run) { return run.waits.found && run.waits.commit_largest <= kWaitTarget; }

std::string list_text(const ThroughputRun &run) {
  if (!run.waits.found) return "commit's divide list not reported";
  return "largest wait per path " + run.waits.text + " cycles, commit's divide list judged against " +
         std::to_string(kWaitTarget) + ": " + verdict(list_met(run));
}

int throughput(uint64_t seed) {
  // The sphere of radius 8 (bumps within 6%) seen from 24 units away, with the
  // image inside its silhouette so every ray hits
  const Camera sphere_camera = {{0, 0, -24}, {-3.6, 3.6, -10}, {7.2, 0, 0}, {0, -7.2, 0}};
  const Camera grid_camera = {{0, -22, 14}, {-16, -8, 0}, {32, 0, 0}, {0, 16, 0}};
  ThroughputRun sphere = throughput_run("measure-throughput-sphere", seed, SceneKind::kSphere, sphere_camera, 128);
  ThroughputRun grid = throughput_run("measure-throughput-grid", seed, SceneKind::kGrid, grid_camera, 128);
  if (grid.valid) {
    printf("measure-throughput: grid, %.3f box-node tests per cycle, not judged. Every grid ray visits the fewest nodes "
           "a BVH allows, so the divider's six quotients per hitting ray set this figure (%.2f divides per ray, "
           "divider utilization %.2f)\n",
           grid.tests_per_cycle, grid.divides_per_ray, grid.divider_use);
    printf("measure-throughput: grid, %s\n", list_text(grid).c_str());
  } else {
    printf("measure-throughput: grid, no figure\n");
  }
  if (!sphere.valid) {
    printf("measure-throughput: no figure, the sphere run did not finish cleanly\n");
    printf("measure-throughput: 0 passed, 1 failed\n");
    return 1;
  }
  bool rate_met = sphere.tests_per_cycle >= 0.8;
  printf("measure-throughput: sphere of 4,096 triangles, %.3f box-node tests per cycle, %.3f box issues, divider "
         "utilization %.2f, %.2f box and %.2f leaf issues per finished ray, miss rate %.4f (target at least 0.8): %s\n",
         sphere.tests_per_cycle, sphere.issues_per_cycle, sphere.divider_use, sphere.box_per_ray, sphere.leaf_per_ray,
         sphere.miss_rate, verdict(rate_met));
  printf("measure-throughput: sphere, %s\n", list_text(sphere).c_str());
  bool met = rate_met && list_met(sphere) && grid.valid && list_met(grid);
  printf("measure-throughput: %u passed, %u failed\n", met ? 1u : 0u, met ? 0u : 1u);
  return met ? 0 : 1;
}

}  // namespace

int jrt_measure_main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::string which;
  uint64_t seed = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) which = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+case=", 0) == 0) g_case = atoi(arg.c_str() + 6);
    if (arg == "+short") g_short = true;
    if (arg == "+long") g_long = true;
  }
  if (which == "fairness") return fairness(seed ? seed : 31);
  if (which == "share") return paced_share(seed ? seed : 32);
  if (which == "saturated") return saturated_share_test(seed ? seed : 36);
  if (which == "fair-sixteen") return fair_sixteen_test("top-fair-sixteen", kLargeLayers, seed ? seed : 1214);
  if (which == "fair-sixteen-small") return fair_sixteen_test("top-fair-sixteen-small", 0.0625, seed ? seed : 1203);
  if (which == "fairness-sixteen") return fairness_sixteen(seed ? seed : 1201);
  if (which == "isolation") return isolation(seed ? seed : 33);
  if (which == "isolation-smoke") return isolation_smoke(seed ? seed : 34);
  if (which == "wait") return wait_bound(seed ? seed : 35);
  if (which == "parked") return parked(seed ? seed : 37);
  if (which == "instances") return instances(seed ? seed : 38);
  if (which == "throughput") return throughput(seed ? seed : 1);
  printf("unknown measurement %s\n", which.c_str());
  return 2;
}
