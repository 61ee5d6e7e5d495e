// Scheduler and ready-list unit test
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_sched.h"

namespace {

constexpr int kContexts = 16;
constexpr int kSlots = 256;
constexpr int kSources = 3;
constexpr int kPrioLane = kSources;  // lanes 0..2 are skid sources, 3 is the priority port
constexpr int kWindow = 10000;

int g_passed = 0;
int g_failed = 0;
uint32_t g_seed = 1;

void check(bool ok, const std::string &name, const std::string &detail) {
  if (ok) {
    g_passed++;
    std::printf("  pass %s: %s\n", name.c_str(), detail.c_str());
  } else {
    g_failed++;
    std::printf("  FAIL %s (seed %u): %s\n", name.c_str(), g_seed, detail.c_str());
  }
}

struct Bench {
  Vtb_sched *top;
  int64_t cycle = 0;

  explicit Bench(VerilatedContext *context) : top(new Vtb_sched(context)) { idle(); }
  ~Bench() {
    top->final();
    delete top;
  }

  void idle() {
    top->s_prio_valid = 0;
    top->s_enq_valid = 0;
    top->s_charge_valid = 0;
    top->s_charge_ctx = 0;
    top->m_pick_ready = 1;
  }

  int head_age(int ctx) const {
    int bit = 11 * ctx;
    uint64_t word = top->m_head_age[bit / 32];
    if (bit % 32 > 21) word |= uint64_t(top->m_head_age[bit / 32 + 1]) << 32;
    return int((word >> (bit % 32)) & 0x7ff);
  }

  void set_weights(const std::vector<int> &weight) {
    uint64_t packed = 0;
    for (int c = 0; c < kContexts; c++) {
      packed |= uint64_t(weight[c] & 15) << (4 * c);
    }
    top->s_weight = packed;
  }

  void settle() {
    top->clk = 0;
    top->eval();
  }

  void clock() {
    top->clk = 1;
    top->eval();
    cycle++;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    idle();
    for (int i = 0; i < cycles; i++) {
      settle();
      clock();
    }
    top->rst_n = 1;
  }
};

// One ray per slot, owned by the testbench while it is not on a list
struct Ray {
  int ctx = 0;
  bool listed = false;
  int lane = 0;
  int64_t present = 0;  // cycle of the enqueue handshake
  int64_t seq = 0;      // enqueue order within its context and lane
  int issues_left = 0;  // issues before its next trip, with trips on
};

// Round-robin order as the scheduler description gives it, kept beside the
// design. Escalated picks come from the design and are charged here.
struct DwrrModel {
  static constexpr int kDebtLimit = -32;
  static constexpr int kDebtSpan = 256;
  static constexpr int kCreditLimit = 15;
  std::vector<int> deficit = std::vector<int>(kContexts, 0);
  int last = 0;         // context of the last round-robin pick, 0 after reset
  uint32_t seen = 0;    // contexts wanted since the last round end
  int weight_sum = 0;   // weights of the contexts wanted in the round before

  void reset() {
    deficit.assign(kContexts, 0);
    last = 0;
    seen = 0;
    weight_sum = 0;
  }

  // First context of the mask after the last pick, wrapping around
  int after_last(uint32_t mask) const {
    for (int k = 1; k <= kContexts; k++) {
      int c = (last + k) % kContexts;
      if ((mask >> c) & 1) return c;
    }
    return -1;
  }

  // The round-robin choice and whether it starts a new round
  int choose(uint32_t wanted, const std::vector<int> &weight, bool &refill) const {
    uint32_t credit = 0, refill_ok = 0;
    for (int c = 0; c < kContexts; c++) {
      if (!((wanted >> c) & 1)) continue;
      if (deficit[c] > 0) credit |= 1u << c;
      if (deficit[c] + weight[c] > 0) refill_ok |= 1u << c;
    }
    refill = credit == 0;
    if (!refill) return after_last(credit);
    return after_last(refill_ok ? refill_ok : wanted);
  }

  // A debt stops growing at what the context earns in 256 issues, with the
  // weights of the contexts wanted in the round before
  bool debt_full(int c, const std::vector<int> &weight) const {
    if (deficit[c] <= kDebtLimit) return true;
    return deficit[c] <= 0 && -deficit[c] * weight_sum >= kDebtSpan * weight[c];
  }

  // A round end refills every context, ready or not, up to a credit of 15
  void update(uint32_t wanted, const std::vector<int> &weight, bool take, bool escalated,
              int ctx, bool refill, const std::vector<int> &charged) {
    std::vector<bool> full(kContexts);
    for (int c = 0; c < kContexts; c++) full[c] = debt_full(c, weight);
    bool round_end = take && !escalated && refill;
    if (take && escalated) {
      if (!full[ctx]) deficit[ctx]--;
    } else if (take && !refill) {
      deficit[ctx]--;
      last = ctx;
    } else if (take) {
      for (int c = 0; c < kContexts; c++) deficit[c] = std::min(deficit[c] + weight[c], kCreditLimit);
      if (weight[ctx] > 0) deficit[ctx]--;
      last = ctx;
    }
    for (int c = 0; c < kContexts; c++) {
      if (charged[c] && !full[c]) deficit[c] = std::max(kDebtLimit, deficit[c] - charged[c]);
    }
    if (round_end) {
      weight_sum = 0;
      for (int c = 0; c < kContexts; c++) {
        if ((seen >> c) & 1) weight_sum += weight[c];
      }
      seen = wanted;
    } else {
      seen |= wanted;
    }
  }
};

struct Pending {
  int64_t due;
  int slot;
};

struct LoopConfig {
  std::string name;
  std::vector<int> weight;     // 0 marks an inactive context
  std::vector<int> rays;       // rays owned by each context
  int latency_min = 1;
  int latency_max = 8;
  int trip_issues = 0;         // mean issues between long trips of a ray, 0 for none
  int trip_min = 0;            // cycles of a trip, as a finished ray and its successor take
  int trip_max = 0;
  bool prio_returns = false;   // returns through the priority port, first entries on any lane
  int64_t start_stall = 0;     // cycles without picks while the first entries fill the lists
  int esc_age = 256;
  int64_t cycles = 42000;
  int64_t warmup = 2000;
  double pick_ready = 1.0;
  std::vector<int> toggled;    // contexts whose eligibility flips at random
  std::vector<int> measured;   // contexts whose waits are checked against the bound
  int64_t reset_at = -1;       // cycle of a reset in mid-traffic
  std::vector<int> charge_ctx; // per charge lane, the context another path issues for
  std::vector<double> charge_rate;
  int64_t charge_until = -1;   // last cycle with charges, -1 for the whole run
  int absent_ctx = -1;         // context whose returns are held over a span
  int64_t absent_from = 0;
  int64_t absent_until = 0;
};

struct LoopResult {
  std::vector<int> pick_ctx;   // per cycle, -1 for none
  std::vector<std::pair<int64_t, int>> charges;  // cycle and context of each charge
  int64_t charged = 0;
  int64_t max_ready_wait = 0;  // as max_wait, counted in cycles the pick could be taken
  int64_t oldest_mismatch = 0; // cycles the escalation candidate disagreed with the pick
  int64_t oldest_missed = 0;   // cycles an old wanted head was older than the candidate
  std::vector<int64_t> issues;
  std::vector<int64_t> escalations;
  int64_t max_wait = 0;        // over measured rays entered through the priority port
  int64_t unsaturated = 0;     // cycles after warm-up with an active context not ready
  int errors = 0;
  std::string first_error;
  int64_t escalated_young = 0; // escalated picks of a ray younger than ESC_AGE
  int64_t order_compared = 0;  // round-robin picks compared with the model
  int64_t order_wrong = 0;
  std::string first_order_wrong;
  int64_t longest_run = 0;     // most round-robin picks of one context in a row
};

// Closed loop: each picked ray comes back on some lane after a latency
LoopResult run_loop(VerilatedContext *context, const LoopConfig &config, std::mt19937 &rng) {
  Bench bench(context);
  LoopResult result;
  result.issues.assign(kContexts, 0);
  result.escalations.assign(kContexts, 0);
  bench.reset(4);
  bench.set_weights(config.weight);
  bench.top->s_esc_age = config.esc_age;
  uint16_t eligible = 0xffff;
  bench.top->s_eligible = eligible;

  std::vector<Ray> ray(kSlots);
  std::vector<std::deque<int>> lane_queue(kSources + 1);
  std::vector<std::vector<std::deque<int>>> order(kContexts,
                                                  std::vector<std::deque<int>>(kSources + 1));
  std::vector<Pending> pending;
  std::vector<bool> measured(kContexts, false);
  for (int c : config.measured) measured[c] = true;
  std::vector<bool> active(kContexts, false);
  int next_slot = 0;

  auto error = [&](const std::string &text) {
    if (result.errors == 0) result.first_error = text;
    result.errors++;
  };

  auto choose_lane = [&](bool returning) {
    if (returning && config.prio_returns) return kPrioLane;
    return int(rng() % (kSources + 1));
  };

  auto start_rays = [&]() {
    next_slot = 0;
    for (int c = 0; c < kContexts; c++) {
      active[c] = config.weight[c] > 0 && config.rays[c] > 0;
      for (int r = 0; r < config.rays[c]; r++) {
        int slot = next_slot++;
        ray[slot] = Ray();
        ray[slot].ctx = c;
        if (config.trip_issues > 0) ray[slot].issues_left = 1 + int(rng() % uint32_t(config.trip_issues));
        lane_queue[choose_lane(false)].push_back(slot);
      }
    }
  };

  start_rays();
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int64_t seq = 0;
  std::vector<int64_t> ready_count(1, 0);  // pick-ready cycles before each cycle
  std::vector<int> last_age(kContexts, -1);  // head age last cycle, -1 if not wanted or picked
  DwrrModel model;
  std::vector<int> model_weight(kContexts, 0);
  for (int c = 0; c < kContexts; c++) model_weight[c] = config.weight[c] & 15;
  int run_ctx = -1;
  int64_t run_length = 0;

  for (int64_t t = 0; t < config.cycles; t++) {
    // Reset in mid-traffic: every ray returns to the testbench
    if (t == config.reset_at) {
      bench.reset(3);
      for (auto &q : lane_queue) q.clear();
      for (auto &per_ctx : order)
        for (auto &q : per_ctx) q.clear();
      pending.clear();
      start_rays();
      model.reset();
      run_ctx = -1;
      bench.settle();
      bool clean = bench.top->m_ready == 0 && !bench.top->m_pick_valid &&
                   bench.top->s_enq_ready == 7;
      if (!clean) error("state after reset: ready " + std::to_string(bench.top->m_ready) +
                        " pick " + std::to_string(bench.top->m_pick_valid) + " enq_ready " +
                        std::to_string(bench.top->s_enq_ready));
    }

    // Returns that are due
    bool holding = t >= config.absent_from && t < config.absent_until;
    for (size_t i = 0; i < pending.size();) {
      if (pending[i].due <= t && !(holding && ray[pending[i].slot].ctx == config.absent_ctx)) {
        lane_queue[choose_lane(true)].push_back(pending[i].slot);
        pending[i] = pending.back();
        pending.pop_back();
      } else {
        i++;
      }
    }

    // Eligibility
    for (int c : config.toggled) {
      if (unit(rng) < 0.02) eligible ^= uint16_t(1u << c);
    }
    bench.top->s_eligible = eligible;

    // Drive lanes
    bench.top->s_prio_valid = !lane_queue[kPrioLane].empty();
    if (bench.top->s_prio_valid) {
      int slot = lane_queue[kPrioLane].front();
      bench.top->s_prio_slot = slot;
      bench.top->s_prio_ctx = ray[slot].ctx;
    }
    uint32_t valid = 0, slots = 0, ctxs = 0;
    for (int s = 0; s < kSources; s++) {
      if (!lane_queue[s].empty()) {
        int slot = lane_queue[s].front();
        valid |= 1u << s;
        slots |= uint32_t(slot) << (8 * s);
        ctxs |= uint32_t(ray[slot].ctx) << (4 * s);
      }
    }
    bench.top->s_enq_valid = valid;
    bench.top->s_enq_slot = slots;
    bench.top->s_enq_ctx = ctxs;
    // Another path takes the issue slot in a charged cycle
    uint32_t charge_valid = 0, charge_ctx = 0;
    for (size_t lane = 0; lane < config.charge_ctx.size(); lane++) {
      if (config.charge_until >= 0 && t > config.charge_until) break;
      if (t >= config.start_stall && unit(rng) < config.charge_rate[lane]) {
        charge_valid |= 1u << lane;
        charge_ctx |= uint32_t(config.charge_ctx[lane]) << (4 * lane);
        result.charges.push_back({t, config.charge_ctx[lane]});
        result.charged++;
      }
    }
    bench.top->s_charge_valid = charge_valid;
    bench.top->s_charge_ctx = charge_ctx;
    bench.top->m_pick_ready =
        t >= config.start_stall && charge_valid == 0 && unit(rng) < config.pick_ready;
    ready_count.push_back(ready_count.back() + (bench.top->m_pick_ready ? 1 : 0));
    bench.settle();

    // Escalation candidate against the list heads
    // Only heads the tree saw last cycle are counted as missed
    int oldest_wanted = -1;
    bool candidate_listed = false;
    for (int c = 0; c < kContexts; c++) {
      int seen = last_age[c];
      last_age[c] = -1;
      if (!(((bench.top->m_ready & eligible) >> c) & 1)) continue;
      int age = bench.head_age(c);
      last_age[c] = age;
      if (seen >= 0 && age == std::min(seen + 1, 2047)) oldest_wanted = std::max(oldest_wanted, age);
      if (bench.top->m_oldest_valid && bench.head_age(c) == bench.top->m_oldest_age) {
        candidate_listed = true;
      }
    }
    if (bench.top->m_oldest_valid && !candidate_listed) result.oldest_mismatch++;
    bool candidate_old = bench.top->m_oldest_valid && bench.top->m_oldest_age >= config.esc_age;
    if (bench.top->m_pick_valid && candidate_old != bool(bench.top->m_pick_escalated)) {
      result.oldest_mismatch++;
    }
    if (bench.top->m_pick_valid && bench.top->m_pick_escalated &&
        bench.head_age(bench.top->m_pick_ctx) != bench.top->m_oldest_age) {
      result.oldest_mismatch++;
    }
    if (oldest_wanted >= config.esc_age + 2 &&
        !(bench.top->m_oldest_valid && bench.top->m_oldest_age >= oldest_wanted)) {
      result.oldest_missed++;
    }

    // Saturation
    if (t >= config.warmup && t >= config.start_stall) {
      for (int c = 0; c < kContexts; c++) {
        if (active[c] && !((bench.top->m_ready >> c) & 1)) {
          result.unsaturated++;
          break;
        }
      }
    }

    // Round-robin order against the model
    uint32_t ready_now = bench.top->m_ready;
    uint32_t wanted_now = ready_now & eligible;
    bool refill = false;
    int expected = wanted_now ? model.choose(wanted_now, model_weight, refill) : -1;
    bool take_now = bench.top->m_pick_valid && bench.top->m_pick_ready;
    if (bench.top->m_pick_valid && !bench.top->m_pick_escalated) {
      result.order_compared++;
      if (int(bench.top->m_pick_ctx) != expected) {
        if (result.order_wrong++ == 0) {
          result.first_order_wrong = "cycle " + std::to_string(t) + ": picked ctx " +
                                     std::to_string(bench.top->m_pick_ctx) + ", model ctx " +
                                     std::to_string(expected);
        }
      }
      if (take_now) {
        run_length = int(bench.top->m_pick_ctx) == run_ctx ? run_length + 1 : 1;
        run_ctx = bench.top->m_pick_ctx;
        result.longest_run = std::max(result.longest_run, run_length);
      }
    }
    std::vector<int> charged(kContexts, 0);
    for (size_t lane = 0; lane < config.charge_ctx.size(); lane++) {
      if ((charge_valid >> lane) & 1) charged[config.charge_ctx[lane]]++;
    }
    model.update(wanted_now, model_weight, take_now, bench.top->m_pick_escalated,
                 take_now ? int(bench.top->m_pick_ctx) : -1, refill, charged);

    // Pick
    int picked = -1;
    if (bench.top->m_pick_valid && bench.top->m_pick_ready) {
      int ctx = bench.top->m_pick_ctx;
      int slot = bench.top->m_pick_slot;
      picked = ctx;
      last_age[ctx] = -1;
      result.issues[ctx]++;
      bool escalated = bench.top->m_pick_escalated;
      if (escalated) result.escalations[ctx]++;
      Ray &r = ray[slot];
      if (!r.listed || r.ctx != ctx) {
        error("cycle " + std::to_string(t) + ": picked slot " + std::to_string(slot) + " ctx " +
              std::to_string(ctx) + " not listed there (listed " + std::to_string(r.listed) +
              ", ctx " + std::to_string(r.ctx) + ")");
      } else {
        auto &q = order[ctx][r.lane];
        if (q.empty() || q.front() != slot) {
          error("cycle " + std::to_string(t) + ": slot " + std::to_string(slot) +
                " left ctx " + std::to_string(ctx) + " out of order on lane " +
                std::to_string(r.lane));
        } else {
          q.pop_front();
        }
        // A priority entry linked no later than this ray must already be gone
        if (r.lane != kPrioLane && !order[ctx][kPrioLane].empty() &&
            ray[order[ctx][kPrioLane].front()].present <= r.present) {
          error("cycle " + std::to_string(t) + ": slot " + std::to_string(slot) +
                " overtook priority slot " + std::to_string(order[ctx][kPrioLane].front()));
        }
        if (r.lane == kPrioLane) {
          int64_t wait = t - (r.present + 1);
          if (escalated && wait < config.esc_age) result.escalated_young++;
          if (measured[ctx] && r.present >= config.start_stall) {
            result.max_wait = std::max(result.max_wait, wait);
            result.max_ready_wait =
                std::max(result.max_ready_wait, ready_count[t] - ready_count[r.present + 1]);
          }
        }
        r.listed = false;
        int latency = config.latency_min +
                      int(rng() % uint32_t(config.latency_max - config.latency_min + 1));
        if (config.trip_issues > 0 && --r.issues_left <= 0) {
          latency = config.trip_min + int(rng() % uint32_t(config.trip_max - config.trip_min + 1));
          r.issues_left = config.trip_issues - 3 + int(rng() % 7);
        }
        pending.push_back({t + latency, slot});
      }
    }
    result.pick_ctx.push_back(picked);

    // Enqueue handshakes
    auto enqueue = [&](int lane) {
      int slot = lane_queue[lane].front();
      lane_queue[lane].pop_front();
      Ray &r = ray[slot];
      if (r.listed) error("slot " + std::to_string(slot) + " enqueued twice");
      r.listed = true;
      r.lane = lane;
      r.present = t;
      r.seq = seq++;
      order[r.ctx][lane].push_back(slot);
    };
    if (bench.top->s_prio_valid) enqueue(kPrioLane);
    for (int s = 0; s < kSources; s++) {
      if (((valid & bench.top->s_enq_ready) >> s) & 1) enqueue(s);
    }
    bench.clock();
  }

  // Drain: nothing returns, every listed ray must come out once
  for (auto &q : lane_queue) q.clear();
  pending.clear();
  bench.top->s_prio_valid = 0;
  bench.top->s_enq_valid = 0;
  bench.top->s_eligible = 0xffff;
  bench.top->s_charge_valid = 0;
  bench.top->m_pick_ready = 1;
  for (int t = 0; t < 2 * kSlots + 16; t++) {
    bench.settle();
    if (bench.top->m_pick_valid) {
      int ctx = bench.top->m_pick_ctx;
      int slot = bench.top->m_pick_slot;
      Ray &r = ray[slot];
      if (!r.listed || r.ctx != ctx) {
        error("drain: slot " + std::to_string(slot) + " ctx " + std::to_string(ctx) +
              " not listed there");
      } else {
        auto &q = order[ctx][r.lane];
        if (q.empty() || q.front() != slot) error("drain: slot " + std::to_string(slot) +
                                                  " out of order");
        else q.pop_front();
        r.listed = false;
      }
    }
    bench.clock();
  }
  int left = 0;
  for (const Ray &r : ray) left += r.listed ? 1 : 0;
  if (left != 0) error("drain: " + std::to_string(left) + " rays never came out");
  bench.settle();
  if (bench.top->m_ready != 0) error("drain: lists still report ready rays");
  return result;
}

std::vector<int> proportional_rays(const std::vector<int> &weight, int total) {
  int sum = 0;
  for (int w : weight) sum += w;
  std::vector<int> rays(kContexts, 0);
  for (int c = 0; c < kContexts; c++) {
    if (weight[c] == 0) continue;
    rays[c] = std::max(weight[c] + 1, (total * weight[c] + sum / 2) / sum);
  }
  return rays;
}

void check_order(const std::string &name, const LoopResult &result) {
  check(result.order_wrong == 0 && result.order_compared > 0, "round-robin order " + name,
        result.order_wrong ? result.first_order_wrong + " (" + std::to_string(result.order_wrong) +
                                 " of " + std::to_string(result.order_compared) + " picks)"
                           : std::to_string(result.order_compared) +
                                 " picks as the model, longest run of one context " +
                                 std::to_string(result.longest_run));
}

// Largest deviation from weight / W over 10,000-cycle windows every 500 cycles,
// picks and charges together
double worst_window(const LoopResult &result, const std::vector<int> &weight, int64_t warmup,
                    int &windows, std::string &worst_text) {
  int weight_sum = 0;
  for (int w : weight) weight_sum += w;
  double worst = 0.0;
  int64_t n = int64_t(result.pick_ctx.size());
  std::vector<std::vector<int64_t>> cumulative(kContexts, std::vector<int64_t>(n + 1, 0));
  size_t next_charge = 0;
  for (int64_t t = 0; t < n; t++) {
    for (int c = 0; c < kContexts; c++) {
      cumulative[c][t + 1] = cumulative[c][t] + (result.pick_ctx[t] == c ? 1 : 0);
    }
    for (; next_charge < result.charges.size() && result.charges[next_charge].first == t;
         next_charge++) {
      cumulative[result.charges[next_charge].second][t + 1]++;
    }
  }
  windows = 0;
  for (int64_t start = warmup; start + kWindow <= n; start += 500) {
    windows++;
    for (int c = 0; c < kContexts; c++) {
      if (weight[c] == 0) continue;
      double expected = double(kWindow) * weight[c] / weight_sum;
      double got = double(cumulative[c][start + kWindow] - cumulative[c][start]);
      double deviation = std::abs(got - expected) / expected;
      if (deviation > worst) {
        worst = deviation;
        worst_text = "ctx " + std::to_string(c) + " window at " + std::to_string(start) +
                     ": expected " + std::to_string(expected) + ", got " + std::to_string(got);
      }
    }
  }
  return worst;
}

// Shares under saturation over sliding windows
void test_shares(VerilatedContext *context, const std::string &name,
                 const std::vector<int> &weight, int esc_age,
                 const std::vector<int> &charge_ctx = {},
                 const std::vector<double> &charge_rate = {}) {
  std::mt19937 rng(g_seed);
  LoopConfig config;
  config.name = name;
  config.weight = weight;
  config.esc_age = esc_age;
  config.charge_ctx = charge_ctx;
  config.charge_rate = charge_rate;
  config.rays = proportional_rays(weight, 128);
  int total = 0;
  for (int r : config.rays) total += r;
  if (total > kSlots) {
    check(false, "shares " + name, "configuration needs " + std::to_string(total) + " slots");
    return;
  }
  LoopResult result = run_loop(context, config, rng);
  check(result.errors == 0, "order " + name,
        result.errors ? result.first_error : "no loss, duplication or reordering");
  check_order(name, result);
  check(result.unsaturated == 0, "saturated " + name,
        std::to_string(result.unsaturated) + " cycles with an active context not ready");

  int windows = 0;
  std::string worst_text;
  double worst = worst_window(result, weight, config.warmup, windows, worst_text);
  int64_t escalations = 0;
  for (int64_t e : result.escalations) escalations += e;
  char text[256];
  std::snprintf(text, sizeof text,
                "ESC_AGE %d, %d windows, worst deviation %.2f%% (%s), %lld escalations, "
                "%lld charges", esc_age, windows, 100.0 * worst, worst_text.c_str(),
                (long long)escalations, (long long)result.charged);
  check(worst <= 0.05, "shares " + name, text);
  check(result.oldest_mismatch == 0 && result.oldest_missed == 0, "oldest " + name,
        std::to_string(result.oldest_mismatch) + " cycles the candidate disagreed with the pick, " +
            std::to_string(result.oldest_missed) + " cycles an older head was left out");
}

// Shares at the slot limits of admission, as in the block with sixteen
// contexts: each context holds ceil(224 w / W) rays, a picked ray comes back
// after a box step, and about every 23 steps it leaves for a few hundred
// cycles while it finishes and a new ray is admitted and set up. The
// lightest contexts then need escalation to keep their share. In the first
// 8,000 cycles both are also charged, as the reissues of a cold cache are.
void test_slot_limited_shares(VerilatedContext *context) {
  std::mt19937 rng(g_seed + 17);
  LoopConfig config;
  config.name = "slot limited";
  config.weight.assign(kContexts, 0);
  config.rays.assign(kContexts, 0);
  int weight_sum = 0;
  for (int c = 0; c < kContexts; c++) {
    config.weight[c] = std::min(15, c + 1);
    weight_sum += config.weight[c];
  }
  for (int c = 0; c < kContexts; c++) {
    config.rays[c] = (224 * config.weight[c] + weight_sum - 1) / weight_sum;
  }
  config.latency_min = 20;
  config.latency_max = 28;
  config.trip_issues = 23;
  config.trip_min = 150;
  config.trip_max = 450;
  config.esc_age = 240;
  config.charge_ctx = {0, 1};
  config.charge_rate = {0.005, 0.005};
  config.charge_until = 8000;
  config.warmup = 20000;
  config.cycles = 110000;
  LoopResult result = run_loop(context, config, rng);
  check(result.errors == 0, "order slot limited",
        result.errors ? result.first_error : "no loss, duplication or reordering");
  check_order("slot limited", result);

  int windows = 0;
  std::string worst_text;
  double worst = worst_window(result, config.weight, config.warmup, windows, worst_text);
  char text[256];
  std::snprintf(text, sizeof text,
                "ESC_AGE 240, %d windows, worst deviation %.2f%% (%s), escalations %lld and %lld "
                "of %lld and %lld issues for weights 1 and 2",
                windows, 100.0 * worst, worst_text.c_str(), (long long)result.escalations[0],
                (long long)result.escalations[1], (long long)result.issues[0],
                (long long)result.issues[1]);
  check(worst <= 0.05, "shares slot limited", text);
}

// The slot-limited set again, with every ray of the weight-1 context held
// outside the lists for 1,500 cycles, about eleven of its round-robin turns,
// as when admission gives its freed slots to other contexts. The issues it
// banks meanwhile must be made up within the windows that hold the whole span
// and the 1,000 cycles after it.
void test_absence(VerilatedContext *context) {
  std::mt19937 rng(g_seed + 23);
  LoopConfig config;
  config.name = "absence";
  config.weight.assign(kContexts, 0);
  config.rays.assign(kContexts, 0);
  int weight_sum = 0;
  for (int c = 0; c < kContexts; c++) {
    config.weight[c] = std::min(15, c + 1);
    weight_sum += config.weight[c];
  }
  for (int c = 0; c < kContexts; c++) {
    config.rays[c] = (224 * config.weight[c] + weight_sum - 1) / weight_sum;
  }
  config.latency_min = 20;
  config.latency_max = 28;
  config.trip_issues = 23;
  config.trip_min = 150;
  config.trip_max = 450;
  config.esc_age = 240;
  config.absent_ctx = 0;
  config.absent_from = 30000;
  config.absent_until = 31500;
  config.warmup = 20000;
  config.cycles = 45000;
  LoopResult result = run_loop(context, config, rng);
  check(result.errors == 0, "order absence",
        result.errors ? result.first_error : "no loss, duplication or reordering");
  check_order("absence", result);

  std::vector<int64_t> cumulative(result.pick_ctx.size() + 1, 0);
  for (size_t t = 0; t < result.pick_ctx.size(); t++) {
    cumulative[t + 1] = cumulative[t] + (result.pick_ctx[t] == 0 ? 1 : 0);
  }
  double expected = double(kWindow) / weight_sum;
  double worst = 0.0;
  int64_t worst_start = 0;
  int windows = 0;
  for (int64_t start = config.absent_until + 1000 - kWindow; start <= config.absent_from;
       start += 100) {
    windows++;
    double got = double(cumulative[start + kWindow] - cumulative[start]);
    double deviation = std::abs(got - expected) / expected;
    if (deviation > worst) {
      worst = deviation;
      worst_start = start;
    }
  }
  char text[256];
  std::snprintf(text, sizeof text,
                "%d windows holding cycles 30,000 to 32,500, worst deviation %.2f%% of weight 1 "
                "(window at %lld), %lld escalations of %lld issues",
                windows, 100.0 * worst, (long long)worst_start, (long long)result.escalations[0],
                (long long)result.issues[0]);
  check(worst <= 0.05, "absence made up", text);
}

// A head that has waited ESC_AGE cycles issues in that cycle and is charged
void test_escalation(VerilatedContext *context) {
  const int esc_age = 32;
  Bench bench(context);
  bench.reset(4);
  std::vector<int> weight(kContexts, 0);
  weight[0] = 1;
  weight[1] = 1;
  bench.set_weights(weight);
  bench.top->s_esc_age = esc_age;
  bench.top->s_eligible = 0xffff;

  // Context 0: a burst of 40 rays on the priority port, then 6 that circulate.
  // Context 1: 6 rays that circulate through skid source 0.
  std::vector<int64_t> present(kSlots, -1);
  std::vector<int> ctx_of(kSlots, -1);
  std::deque<int> burst, source0, source1;
  for (int i = 0; i < 40; i++) {
    burst.push_back(i);
    ctx_of[i] = 0;
  }
  for (int i = 40; i < 46; i++) ctx_of[i] = 0;
  for (int i = 46; i < 52; i++) {
    ctx_of[i] = 1;
    source0.push_back(i);
  }
  std::vector<Pending> pending;
  int64_t picks[2] = {0, 0};
  int64_t escalated = 0, max_burst_wait = 0, young = 0, late = 0, dwrr_at_age = 0;
  int errors = 0;
  std::string first_error;
  std::vector<bool> waiting(kSlots, false);

  for (int64_t t = 0; t < 3000; t++) {
    if (t == 40) {
      for (int i = 40; i < 46; i++) source1.push_back(i);
    }
    for (size_t i = 0; i < pending.size();) {
      if (pending[i].due <= t) {
        (ctx_of[pending[i].slot] == 1 ? source0 : source1).push_back(pending[i].slot);
        pending[i] = pending.back();
        pending.pop_back();
      } else {
        i++;
      }
    }
    bench.top->s_prio_valid = !burst.empty() && t < 40;
    if (bench.top->s_prio_valid) {
      bench.top->s_prio_slot = burst.front();
      bench.top->s_prio_ctx = 0;
    }
    uint32_t valid = 0, slots = 0, ctxs = 0;
    if (!source0.empty()) {
      valid |= 1;
      slots |= source0.front();
      ctxs |= 1;
    }
    if (!source1.empty()) {
      valid |= 2;
      slots |= uint32_t(source1.front()) << 8;
    }
    bench.top->s_enq_valid = valid;
    bench.top->s_enq_slot = slots;
    bench.top->s_enq_ctx = ctxs;
    bench.settle();

    // The oldest burst ray that has reached ESC_AGE must be the pick
    int64_t oldest_wait = -1;
    for (int i = 0; i < 40; i++) {
      if (waiting[i]) oldest_wait = std::max(oldest_wait, t - (present[i] + 1));
    }
    if (bench.top->m_pick_valid) {
      int ctx = bench.top->m_pick_ctx;
      int slot = bench.top->m_pick_slot;
      picks[ctx & 1]++;
      if (ctx_of[slot] != ctx || !waiting[slot]) {
        if (errors++ == 0) first_error = "cycle " + std::to_string(t) + " slot " +
                                         std::to_string(slot) + " not waiting in ctx " +
                                         std::to_string(ctx);
      }
      waiting[slot] = false;
      if (bench.top->m_pick_escalated) escalated++;
      if (slot < 40) {
        int64_t wait = t - (present[slot] + 1);
        max_burst_wait = std::max(max_burst_wait, wait);
        if (bench.top->m_pick_escalated && wait < esc_age) young++;
        if (wait == esc_age && !bench.top->m_pick_escalated) dwrr_at_age++;
      } else {
        pending.push_back({t + 2 + int64_t(slot % 3), slot});
      }
      if (oldest_wait >= esc_age && !(slot < 40 && t - (present[slot] + 1) == oldest_wait)) {
        late++;
      }
    } else if (oldest_wait >= esc_age) {
      late++;
    }

    if (bench.top->s_prio_valid) {
      int slot = burst.front();
      burst.pop_front();
      present[slot] = t;
      waiting[slot] = true;
    }
    if ((valid & bench.top->s_enq_ready) & 1) {
      waiting[source0.front()] = true;
      source0.pop_front();
    }
    if (((valid & bench.top->s_enq_ready) >> 1) & 1) {
      waiting[source1.front()] = true;
      source1.pop_front();
    }
    bench.clock();
  }

  check(errors == 0, "escalation order", errors ? first_error : "every pick was a waiting ray");
  check(escalated > 0 && young == 0 && late == 0 && max_burst_wait == esc_age,
        "escalation at ESC_AGE",
        std::to_string(escalated) + " escalated picks, none young (" + std::to_string(young) +
            "), old heads passed over " + std::to_string(late) + ", largest burst wait " +
            std::to_string(max_burst_wait) + " for ESC_AGE " + std::to_string(esc_age));
  check(std::llabs(picks[0] - picks[1]) <= 2, "escalation charged",
        "equal weights, " + std::to_string(picks[0]) + " issues for the escalated context and " +
            std::to_string(picks[1]) + " for the other");
}

// Two heads whose ages saturate at 2047 while picks are held off
void test_age_saturation(VerilatedContext *context) {
  const int esc_age = 256;
  const int64_t hold_end = 2100;
  const int64_t late_at = 1000;
  const int ctx_a = 3;
  const int ctx_b = 12;
  Bench bench(context);
  bench.reset(4);
  std::vector<int> weight(kContexts, 0);
  weight[ctx_a] = 1;
  weight[ctx_b] = 15;
  bench.set_weights(weight);
  bench.top->s_esc_age = esc_age;
  bench.top->s_eligible = 0xffff;

  // Slots 0 and 1 head the two lists from the first cycles. Slots 2 to 5 join
  // later, so their wait stays below 2048 cycles and their stamps do not wrap.
  std::vector<int> ctx_of(kSlots, -1);
  std::vector<int64_t> present(kSlots, -1);
  std::vector<bool> waiting(kSlots, false);
  std::vector<std::deque<int>> order(kContexts);
  std::deque<int> source0, source1;
  ctx_of[0] = ctx_a;
  ctx_of[1] = ctx_b;
  for (int slot = 2; slot < 6; slot++) ctx_of[slot] = slot < 4 ? ctx_a : ctx_b;
  source0.push_back(0);
  source1.push_back(1);

  std::vector<int> picked;
  int64_t held_idle = 0, held_young = 0, unescalated = 0;
  int errors = 0;
  std::string first_error;

  for (int64_t t = 0; t < hold_end + 64; t++) {
    if (t == late_at) {
      source0.push_back(2);
      source0.push_back(3);
      source1.push_back(4);
      source1.push_back(5);
    }
    uint32_t valid = 0, slots = 0, ctxs = 0;
    if (!source0.empty()) {
      valid |= 1;
      slots |= uint32_t(source0.front());
      ctxs |= uint32_t(ctx_of[source0.front()]);
    }
    if (!source1.empty()) {
      valid |= 2;
      slots |= uint32_t(source1.front()) << 8;
      ctxs |= uint32_t(ctx_of[source1.front()]) << 4;
    }
    bench.top->s_prio_valid = 0;
    bench.top->s_enq_valid = valid;
    bench.top->s_enq_slot = slots;
    bench.top->s_enq_ctx = ctxs;
    bench.top->m_pick_ready = t >= hold_end;
    bench.settle();

    // Oldest waiting head, its age saturated as the lists keep it
    int64_t oldest = -1;
    for (int c : {ctx_a, ctx_b}) {
      if (!order[c].empty()) {
        oldest = std::max(oldest, std::min<int64_t>(2047, t - (present[order[c].front()] + 1)));
      }
    }

    if (t < hold_end) {
      if (t >= 8 && !bench.top->m_pick_valid) held_idle++;
      if (t >= 8 && oldest >= esc_age + 2 && !bench.top->m_pick_escalated) held_young++;
    } else if (bench.top->m_pick_valid) {
      int ctx = bench.top->m_pick_ctx;
      int slot = bench.top->m_pick_slot;
      if (ctx_of[slot] != ctx || !waiting[slot] || order[ctx].empty() ||
          order[ctx].front() != slot) {
        if (errors++ == 0) first_error = "cycle " + std::to_string(t) + " slot " +
                                         std::to_string(slot) + " is not the head of ctx " +
                                         std::to_string(ctx);
      } else {
        order[ctx].pop_front();
      }
      waiting[slot] = false;
      if (oldest >= esc_age && !bench.top->m_pick_escalated) unescalated++;
      picked.push_back(slot);
    }

    auto enqueue = [&](std::deque<int> &source) {
      int slot = source.front();
      source.pop_front();
      present[slot] = t;
      waiting[slot] = true;
      order[ctx_of[slot]].push_back(slot);
    };
    if ((valid & bench.top->s_enq_ready) & 1) enqueue(source0);
    if (((valid & bench.top->s_enq_ready) >> 1) & 1) enqueue(source1);
    bench.clock();
  }

  int left = 0;
  for (int slot = 0; slot < 6; slot++) left += waiting[slot] ? 1 : 0;
  bool heads_first = picked.size() >= 2 && std::min(picked[0], picked[1]) == 0 &&
                     std::max(picked[0], picked[1]) == 1;
  std::string sequence;
  for (int slot : picked) sequence += (sequence.empty() ? "" : " ") + std::to_string(slot);
  check(errors == 0 && left == 0, "saturated ages order",
        errors ? first_error
               : "picks after the hold " + sequence + ", " + std::to_string(left) + " left");
  check(held_idle == 0 && held_young == 0 && unescalated == 0 && heads_first,
        "saturated ages escalate",
        "held " + std::to_string(hold_end) + " cycles, " + std::to_string(held_idle) +
            " cycles without a pick offered, " + std::to_string(held_young) +
            " old cycles not escalated, " + std::to_string(unescalated) +
            " old picks not escalated, both 2047 heads first " + std::to_string(heads_first));
}

// No ready ray waits more than ESC_AGE + 255 cycles
void test_wait_bound(VerilatedContext *context, const std::string &name, int esc_age,
                     const std::vector<int> &weight, const std::vector<int> &rays,
                     const std::vector<int> &toggled, const std::vector<int> &charge_ctx = {},
                     const std::vector<double> &charge_rate = {}) {
  std::mt19937 rng(g_seed + 7);
  LoopConfig config;
  config.name = name;
  config.weight = weight;
  config.rays = rays;
  config.prio_returns = true;
  config.start_stall = 300;
  config.warmup = 300;
  config.latency_min = 6;
  config.latency_max = 6;
  config.esc_age = esc_age;
  config.cycles = 60000;
  config.toggled = toggled;
  config.charge_ctx = charge_ctx;
  config.charge_rate = charge_rate;
  for (int c = 0; c < kContexts; c++) {
    if (std::find(toggled.begin(), toggled.end(), c) == toggled.end()) config.measured.push_back(c);
  }
  LoopResult result = run_loop(context, config, rng);
  check(result.errors == 0, "order " + name,
        result.errors ? result.first_error : "no loss, duplication or reordering");
  check_order(name, result);
  int64_t escalations = 0;
  for (int64_t e : result.escalations) escalations += e;
  // Charged cycles are not pick cycles, so with charges the bound is on pick cycles
  int64_t wait = charge_ctx.empty() ? result.max_wait : result.max_ready_wait;
  check(wait <= esc_age + 255 && result.escalated_young == 0, "wait bound " + name,
        "largest wait " + std::to_string(result.max_wait) + " cycles (" +
            std::to_string(result.max_ready_wait) + " pick cycles), bound " +
            std::to_string(esc_age + 255) + ", " + std::to_string(escalations) +
            " escalations, " + std::to_string(result.escalated_young) + " of them young, " +
            std::to_string(result.charged) + " charges");
  // A head whose context regains eligibility can be left out of the tree for a
  // cycle, so misses are only counted against configurations without toggles.
  check(result.oldest_mismatch == 0 && (!toggled.empty() || result.oldest_missed == 0),
        "oldest " + name,
        std::to_string(result.oldest_mismatch) + " cycles the candidate disagreed with the pick, " +
            std::to_string(result.oldest_missed) + " cycles an older head was left out");
}

// Random traffic on every lane, stalls, eligibility changes and a reset
void test_random_lists(VerilatedContext *context) {
  std::mt19937 rng(g_seed + 13);
  LoopConfig config;
  config.name = "random";
  config.weight.assign(kContexts, 0);
  config.rays.assign(kContexts, 0);
  int left = kSlots;
  for (int c = 0; c < kContexts; c++) {
    config.weight[c] = 1 + int(rng() % 15);
    config.rays[c] = std::min(left, 1 + int(rng() % 30));
    left -= config.rays[c];
  }
  config.latency_min = 0;
  config.latency_max = 12;
  config.esc_age = 24;
  config.pick_ready = 0.8;
  config.cycles = 40000;
  config.reset_at = 17000;
  for (int c = 0; c < kContexts; c += 3) config.toggled.push_back(c);
  LoopResult result = run_loop(context, config, rng);
  int64_t issues = 0, escalations = 0;
  for (int c = 0; c < kContexts; c++) {
    issues += result.issues[c];
    escalations += result.escalations[c];
  }
  check(result.errors == 0, "random lists",
        result.errors ? result.first_error
                      : std::to_string(issues) + " issues, " + std::to_string(escalations) +
                            " escalations, reset at cycle " + std::to_string(config.reset_at) +
                            ", FIFO per source, nothing lost or duplicated");
  check_order("random", result);
}

}  // namespace

// The oldest pair of heads against a sort of the valid contexts, with ages
// drawn from a few values so that ties are common. Equal ages go to the lower
// context in both places.
void test_oldest_pair(VerilatedContext *context) {
  Vtb_sched *top = new Vtb_sched(context);
  std::mt19937 rng(g_seed + 11);
  int wrong = 0;
  std::string first_wrong;
  const int kVectors = 20000;
  for (int v = 0; v < kVectors; v++) {
    uint32_t valid = rng() & 0xffff;
    if (v % 4 == 0) valid &= rng();
    int spread = v % 2 ? 4 : 2048;
    std::vector<int> age(kContexts);
    for (int c = 0; c < kContexts; c++) age[c] = int(rng() % uint32_t(spread)) * (spread == 4 ? 500 : 1);
    top->s_pair_valid = valid;
    for (int w = 0; w < 6; w++) top->s_pair_age[w] = 0;
    for (int c = 0; c < kContexts; c++) {
      for (int b = 0; b < 11; b++) {
        if (age[c] >> b & 1) top->s_pair_age[(c * 11 + b) / 32] |= 1u << ((c * 11 + b) % 32);
      }
    }
    top->eval();

    std::vector<int> order;
    for (int c = 0; c < kContexts; c++) {
      if (valid >> c & 1) order.push_back(c);
    }
    std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return age[a] > age[b]; });
    bool ok = top->m_first_valid == (order.size() > 0) && top->m_second_valid == (order.size() > 1);
    if (order.size() > 0) ok = ok && top->m_first_ctx == order[0] && top->m_first_age == age[order[0]];
    if (order.size() > 1) ok = ok && top->m_second_ctx == order[1] && top->m_second_age == age[order[1]];
    if (!ok && wrong++ == 0) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "vector %d, valid %04x: got contexts %d and %d, expected %d and %d", v, valid,
                    top->m_first_ctx, top->m_second_ctx, order.size() > 0 ? order[0] : -1,
                    order.size() > 1 ? order[1] : -1);
      first_wrong = text;
    }
  }
  top->final();
  delete top;
  check(wrong == 0, "two oldest heads",
        wrong ? first_wrong + " (" + std::to_string(wrong) + " wrong)"
              : std::to_string(kVectors) + " vectors, half of them with four distinct ages");
}

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const char *seed_arg = context.commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) g_seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 10));
  std::printf("sched: seed %u\n", g_seed);
  test_oldest_pair(&context);

  // Share tests
  std::vector<int> equal(kContexts, 1);
  test_shares(&context, "equal", equal, 256);
  std::vector<int> ramp(kContexts, 0);
  for (int c = 0; c < kContexts; c++) ramp[c] = std::min(15, c + 1);
  test_shares(&context, "ramp", ramp, 256);
  std::vector<int> four(kContexts, 0);
  four[2] = 1;
  four[5] = 3;
  four[9] = 7;
  four[14] = 15;
  test_shares(&context, "four", four, 256);
  std::vector<int> pair(kContexts, 0);
  pair[0] = 15;
  pair[15] = 1;
  test_shares(&context, "pair", pair, 256);
  std::vector<int> full(kContexts, 15);
  test_shares(&context, "full", full, 256);
  std::mt19937 weight_rng(g_seed + 3);
  std::vector<int> random_weight(kContexts, 0);
  for (int c = 0; c < kContexts; c++) random_weight[c] = 1 + int(weight_rng() % 15);
  test_shares(&context, "random", random_weight, 256);
  test_slot_limited_shares(&context);
  test_absence(&context);

  // Issues of other paths count against the context's share
  test_shares(&context, "pair charged", pair, 256, {0, 15}, {0.2, 0.03});
  std::vector<int> quad(kContexts, 0);
  quad[1] = 15;
  quad[6] = 15;
  quad[7] = 15;
  quad[11] = 1;
  test_shares(&context, "quad charged", quad, 256, {6, 11}, {0.1, 0.005});

  test_escalation(&context);
  test_age_saturation(&context);

  // Wait bound: one light context holds most slots
  std::vector<int> bound_weight(kContexts, 0);
  std::vector<int> bound_rays(kContexts, 0);
  bound_weight[0] = 1;
  bound_rays[0] = 150;
  for (int c = 1; c < kContexts; c++) {
    bound_weight[c] = 1 + int(weight_rng() % 15);
    bound_rays[c] = 7;
  }
  test_wait_bound(&context, "heavy 256", 256, bound_weight, bound_rays, {13, 14, 15});
  test_wait_bound(&context, "heavy 100", 100, bound_weight, bound_rays, {13, 14, 15});
  std::vector<int> two_weight(kContexts, 0);
  std::vector<int> two_rays(kContexts, 0);
  two_weight[3] = 1;
  two_rays[3] = 240;
  two_weight[4] = 15;
  two_rays[4] = 16;
  test_wait_bound(&context, "one context 256", 256, two_weight, two_rays, {});
  test_wait_bound(&context, "one context 100", 100, two_weight, two_rays, {});
  test_wait_bound(&context, "heavy 100 steady", 100, bound_weight, bound_rays, {});
  test_wait_bound(&context, "heavy 8", 8, bound_weight, bound_rays, {13, 14, 15});

  // A context charged past its share sits at the debt limit and still escalates
  test_wait_bound(&context, "debt 100", 100, bound_weight, bound_rays, {}, {0, 5}, {0.3, 0.3});
  test_wait_bound(&context, "debt 8", 8, two_weight, two_rays, {}, {3, 3}, {0.5, 0.5});

  test_random_lists(&context);

  std::printf("sched: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
