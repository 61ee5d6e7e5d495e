// Deep lists unit test: routing, pool room, order, and waits against a C++ model
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_deep.h"

namespace {

constexpr int kSlots = 256;
constexpr int kCtx = 16;
constexpr int kRunning = 1;
constexpr int kResetting = 3;
constexpr int kStageBlocks = 40;
constexpr int kStageShare = 24;
constexpr int kPickToWriteback = 23;  // the ray is routed again at writeback
constexpr int kPickToRelease = 24;
constexpr int kWaitBound = 512;
constexpr int kStagingPause = 26;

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

struct Ray {
  int ctx = 0;
  bool deep = false;
  int where = 0;  // 0 away, 1 box list, 2 deep list, 3 in flight
  int64_t entered = 0;
};

struct Bench {
  Vtb_deep *top;
  std::mt19937 rng;
  int64_t cycle = 0;
  int errors = 0;
  std::string first_error;

  std::vector<Ray> rays = std::vector<Ray>(kSlots);
  std::vector<std::deque<int>> box_fifo = std::vector<std::deque<int>>(kCtx);
  std::vector<std::deque<int>> deep_fifo = std::vector<std::deque<int>>(kCtx);
  std::vector<int> state = std::vector<int>(kCtx, 0);
  std::vector<int> weight = std::vector<int>(kCtx, 1);
  std::vector<int> held = std::vector<int>(kCtx, 0);
  std::vector<std::pair<int64_t, int>> frees;     // cycle, context
  std::vector<std::pair<int64_t, int>> returns;   // cycle, slot
  std::deque<int> enq_wait;                       // slots queued on source 1
  int pending_ctx = -1;                           // deep pick of the last cycle
  int admit_slot = -1;                            // new ray offered on source 0
  bool admitted = false;
  double deep_rate = 0.5;
  int spill_hold = 0;                             // extra cycles a spilled block stays
  double spill_rate = 0.0;
  std::vector<int> always_deep = std::vector<int>(kCtx, 0);
  bool reissue_stream = false;                    // a reissued ray offered in every cycle
  int64_t reissues = 0;
  std::vector<int64_t> pause = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> max_pause = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> lost = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> max_lost = std::vector<int64_t>(kCtx, 0);

  std::vector<int64_t> pick_cycle = std::vector<int64_t>(kSlots, -1);
  std::vector<int> pick_age = std::vector<int>(kSlots, -1);
  std::vector<int64_t> picks = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> deep_picks = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> max_shallow_wait = std::vector<int64_t>(kCtx, 0);
  std::vector<int64_t> max_deep_wait = std::vector<int64_t>(kCtx, 0);
  int most_held = 0;

  explicit Bench(VerilatedContext *context, uint32_t seed) : top(new Vtb_deep(context)), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  void error(const std::string &text) {
    if (errors++ == 0) first_error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  int weight_sum() const {
    int sum = 0;
    for (int c = 0; c < kCtx; c++) sum += state[c] == kRunning ? weight[c] : 0;
    return sum;
  }
  int total() const {
    int sum = 0;
    for (int c = 0; c < kCtx; c++) sum += held[c];
    return sum;
  }
  // The pool rule: one more block while held * W <= 24 * w
  bool room(int c, int extra) const {
    return state[c] == kRunning && (held[c] + extra) * weight_sum() <= kStageShare * weight[c] &&
           total() + extra < kStageBlocks;
  }

  void reset() {
    top->rst_n = 0;
    top->s_prio_valid = 0;
    top->s_enq_valid = 0;
    top->s_reissue_valid = 0;
    top->s_stamp_valid = 0;
    for (int i = 0; i < 4; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
  }

  void drive() {
    uint64_t weights = 0, states = 0;
    for (int c = 0; c < kCtx; c++) {
      weights |= uint64_t(weight[c] & 15) << (4 * c);
      states |= uint64_t(state[c] & 7) << (3 * c);
    }
    top->s_ctx_weight = weights;
    top->s_ctx_state = states;
    top->s_esc_age = 256;
    for (int w = 0; w < 8; w++) top->s_deep[w] = 0;
    for (int s = 0; s < kSlots; s++) {
      if (rays[s].deep) top->s_deep[s / 32] |= 1u << (s % 32);
    }
    uint32_t ok = 0, ok2 = 0;
    for (int c = 0; c < kCtx; c++) {
      ok |= uint32_t(room(c, 0)) << c;
      ok2 |= uint32_t(room(c, 1)) << c;
    }
    top->s_deep_ok = ok;
    top->s_deep_ok2 = ok2;
  }

  void join(int slot) {
    Ray &ray = rays[slot];
    ray.entered = cycle;
    ray.where = ray.deep ? 2 : 1;
    (ray.deep ? deep_fifo : box_fifo)[ray.ctx].push_back(slot);
  }

  void step() {
    drive();
    top->s_reissue_valid = reissue_stream;
    // One writeback a cycle on the priority lane, the rest through source 1
    top->s_prio_valid = 0;
    int prio = -1;
    std::sort(returns.begin(), returns.end());
    for (size_t i = 0; i < returns.size(); i++) {
      if (returns[i].first > cycle) break;
      int slot = returns[i].second;
      returns.erase(returns.begin() + long(i));
      rays[slot].deep = always_deep[rays[slot].ctx] ||
                        std::uniform_real_distribution<double>(0, 1)(rng) < deep_rate;
      if (prio < 0) {
        prio = slot;
      } else {
        enq_wait.push_back(slot);
      }
      i--;
    }
    drive();
    if (prio >= 0) {
      top->s_prio_valid = 1;
      top->s_prio_slot = prio;
      top->s_prio_ctx = rays[prio].ctx;
    }
    top->s_enq_valid = (enq_wait.empty() ? 0 : 2) | (admit_slot >= 0 ? 1 : 0);
    top->s_enq_slot = 0;
    top->s_enq_ctx = 0;
    if (!enq_wait.empty()) {
      top->s_enq_slot = uint32_t(enq_wait.front()) << 8;
      top->s_enq_ctx = uint32_t(rays[enq_wait.front()].ctx) << 4;
    }
    if (admit_slot >= 0) {
      top->s_enq_slot |= uint32_t(admit_slot);
      top->s_enq_ctx |= uint32_t(rays[admit_slot].ctx);
    }
    top->clk = 0;
    top->eval();

    admitted = admit_slot >= 0 && (top->s_enq_ready & 1);
    if (admitted) join(admit_slot);
    if (prio >= 0) join(prio);
    if (!enq_wait.empty() && (top->s_enq_ready & 2)) {
      join(enq_wait.front());
      enq_wait.pop_front();
    }
    int reserve_ctx = -1;
    bool took = top->m_pick_valid && top->m_pick_ready;
    if (took) picked(reserve_ctx);
    bool reissued = top->m_reissue_take;
    if (reissued) reissues++;
    if (reissued && took) error("a pick and a reissue in one slot");

    // Staging pause: a deep head that is not offered. Every block here is only
    // reserved, so the pause ends within 26 cycles.
    for (int c = 0; c < kCtx; c++) {
      if (((top->m_deep_waiting & ~top->m_deep_offered) >> c) & 1) {
        pause[c]++;
        max_pause[c] = std::max(max_pause[c], pause[c]);
      } else {
        pause[c] = 0;
      }
    }

    // Cycles a deep head loses beside the reissue path: its pick is refused, or
    // it is kept out although its context has room in the model
    for (int c = 0; c < kCtx; c++) {
      bool waiting = (top->m_deep_waiting >> c) & 1;
      bool offered = (top->m_deep_offered >> c) & 1;
      bool refused = top->m_pick_valid && !top->m_pick_ready && top->m_pick_deep && int(top->m_pick_ctx) == c;
      bool kept = waiting && !offered && room(c, pending_ctx == c ? 1 : 0);
      lost[c] = refused || kept ? lost[c] + 1 : 0;
      max_lost[c] = std::max(max_lost[c], lost[c]);
    }

    top->clk = 1;
    top->eval();

    // Reservation one cycle after a deep pick, releases when due
    if (pending_ctx >= 0) {
      held[pending_ctx]++;
      most_held = std::max(most_held, total());
    }
    pending_ctx = reserve_ctx;
    for (size_t i = 0; i < frees.size(); i++) {
      if (frees[i].first != cycle) continue;
      held[frees[i].second]--;
      frees.erase(frees.begin() + long(i));
      i--;
    }
    cycle++;
  }

  void picked(int &reserve_ctx) {
    int c = top->m_pick_ctx;
    int slot = top->m_pick_slot;
    bool deep = top->m_pick_deep;
    auto &fifo = deep ? deep_fifo[c] : box_fifo[c];
    // Rays that join in the same cycle or one apart through the priority lane
    // and the skid-buffered sources may be linked in either order
    auto at = std::find(fifo.begin(), fifo.end(), slot);
    if (at == fifo.end() || at - fifo.begin() > 2) {
      error(std::string(deep ? "deep" : "box") + " pick of slot " + std::to_string(slot) +
            " for context " + std::to_string(c) + " is not at its list head");
      return;
    }
    fifo.erase(at);
    if (pick_cycle[slot] < 0) {
      pick_cycle[slot] = cycle;
      pick_age[slot] = top->m_pick_age;
    }
    Ray &ray = rays[slot];
    if (std::getenv("DEEP_TRACE")) {
      std::printf("%lld pick ctx %d slot %d deep %d\n", (long long)cycle, c, slot, int(deep));
    }
    int64_t wait = cycle - ray.entered;
    picks[c]++;
    if (deep) {
      deep_picks[c]++;
      max_deep_wait[c] = std::max(max_deep_wait[c], wait);
      bool stopped = state[c] != kRunning;
      int extra = pending_ctx == c ? 1 : 0;
      if (!stopped && !room(c, extra)) {
        error("deep pick of context " + std::to_string(c) + " holding " +
              std::to_string(held[c] + extra) + " blocks without room");
      }
      if (!stopped) {
        reserve_ctx = c;
        bool spill = std::uniform_real_distribution<double>(0, 1)(rng) < spill_rate;
        frees.push_back({cycle + kPickToRelease + (spill ? spill_hold : 0), c});
      }
    } else {
      max_shallow_wait[c] = std::max(max_shallow_wait[c], wait);
      if (ray.deep) error("deep ray " + std::to_string(slot) + " in a box list");
    }
    ray.where = 3;
    if (state[c] == kRunning) returns.push_back({cycle + kPickToWriteback, slot});
  }

  // Rays of a context join through setup (source 0) one per cycle
  void admit(int ctx, int first, int count) {
    for (int s = first; s < first + count; s++) {
      rays[s].ctx = ctx;
      rays[s].deep =
          always_deep[ctx] || std::uniform_real_distribution<double>(0, 1)(rng) < deep_rate;
      admit_slot = s;
      for (int guard = 0;; guard++) {
        step();
        if (admitted) break;
        if (guard > 100) {
          error("setup source never ready");
          break;
        }
      }
      admit_slot = -1;
    }
  }

  std::string share_text(int c) const {
    int64_t all = 0;
    for (auto p : picks) all += p;
    char text[64];
    std::snprintf(text, sizeof text, "%.1f%%", all ? 100.0 * double(picks[c]) / double(all) : 0.0);
    return text;
  }
  double share(int c) const {
    int64_t all = 0;
    for (auto p : picks) all += p;
    return all ? double(picks[c]) / double(all) : 0.0;
  }
};

std::string summary(const Bench &bench, const std::string &text) {
  return bench.errors ? bench.first_error : text;
}

// Weights 15 and 1 under saturation, blocks released at writeback
void test_saturated(VerilatedContext *context) {
  Bench bench(context, g_seed);
  bench.reset();
  bench.state[0] = kRunning;
  bench.state[1] = kRunning;
  bench.weight[0] = 15;
  bench.weight[1] = 1;
  bench.deep_rate = 2.0 / 3.0;
  bench.admit(0, 0, 60);
  bench.admit(1, 100, 12);
  std::fill(bench.picks.begin(), bench.picks.end(), 0);
  for (int i = 0; i < 20000; i++) bench.step();
  int64_t worst = std::max({bench.max_deep_wait[0], bench.max_deep_wait[1],
                            bench.max_shallow_wait[0], bench.max_shallow_wait[1]});
  bool shares = std::abs(bench.share(0) - 15.0 / 16.0) <= 0.05 * 15.0 / 16.0 &&
                std::abs(bench.share(1) - 1.0 / 16.0) <= 0.05 / 16.0;
  check(bench.errors == 0 && worst < kWaitBound && bench.deep_picks[1] > 0 && shares,
        "saturated deep lists",
        summary(bench, "weights 15 and 1 with 60 and 12 rays, two thirds deep, 20,000 cycles: shares " +
                           bench.share_text(0) + " and " + bench.share_text(1) +
                           ", longest deep wait " + std::to_string(bench.max_deep_wait[0]) +
                           " and " + std::to_string(bench.max_deep_wait[1]) +
                           " cycles, longest shallow wait " +
                           std::to_string(bench.max_shallow_wait[0]) + " and " +
                           std::to_string(bench.max_shallow_wait[1]) + ", at most " +
                           std::to_string(bench.most_held) + " blocks held"));
}

// A context whose spilled blocks stay staged behind its cap keeps issuing its
// shallow rays while its deep rays wait
void test_blocked_deep(VerilatedContext *context) {
  Bench bench(context, g_seed + 1);
  bench.reset();
  bench.state[0] = kRunning;
  bench.state[1] = kRunning;
  bench.weight[0] = 15;
  bench.weight[1] = 1;
  bench.deep_rate = 0.5;
  bench.spill_rate = 1.0;
  bench.spill_hold = 2000;
  bench.admit(0, 0, 60);
  bench.admit(1, 100, 12);
  for (int i = 0; i < 12000; i++) bench.step();
  size_t waiting = bench.deep_fifo[0].size();
  bool limited = bench.deep_picks[0] <= 23 * 6;
  check(bench.errors == 0 && waiting > 0 && limited && bench.max_shallow_wait[0] < 64,
        "shallow rays pass a blocked deep head",
        summary(bench, "every deep ray of context 0 spills and holds its block 2,000 cycles: " +
                           std::to_string(bench.deep_picks[0]) + " deep picks (limit 23 blocks), " +
                           std::to_string(waiting) + " deep rays waiting at the end, its "
                           "shallow rays waited at most " +
                           std::to_string(bench.max_shallow_wait[0]) + " cycles"));
}

// A deep head is not offered while its context has no room, and a stopped
// context's deep heads are offered whatever the room. Context 2 holds 25
// blocks, one above its share.
void test_stopped(VerilatedContext *context) {
  Bench bench(context, g_seed + 2);
  bench.reset();
  bench.state[2] = kRunning;
  bench.weight[2] = 4;
  bench.held[2] = 25;
  bench.deep_rate = 1.0;
  bench.admit(2, 10, 8);
  for (int i = 0; i < 50; i++) bench.step();
  bool none_picked = bench.deep_picks[2] == 0;
  bench.held[2] = 0;
  bench.state[2] = kResetting;
  for (int i = 0; i < 50; i++) bench.step();
  check(bench.errors == 0 && none_picked && bench.deep_picks[2] == 8 && bench.deep_fifo[2].empty(),
        "stopped context",
        summary(bench, "no deep pick without room, and all 8 deep rays of a RESETTING context "
                       "with no room picked for abort"));
}

// Context 1 at weight 1 beside four contexts at weight 15 may hold one block.
// With a reissued ray offered in every cycle its deep head must be offered
// whenever it has room and lose at most one cycle in a row to the reissue
// path, once with only its own deep rays ready and once with the other
// contexts' shallow rays keeping the scheduler busy.
void test_reissue_stream(VerilatedContext *context) {
  int64_t worst = 0;
  int64_t worst_lost = 0;
  int64_t picks = 0;
  int64_t fewest = -1;
  int64_t reissues = 0;
  int64_t cycles = 0;
  for (int busy = 0; busy < 2; busy++) {
    Bench bench(context, g_seed + 4 + uint32_t(busy));
    bench.reset();
    for (int c = 1; c <= 5; c++) {
      bench.state[c] = kRunning;
      bench.weight[c] = c == 1 ? 1 : 15;
    }
    bench.deep_rate = 0.0;
    bench.always_deep[1] = 1;
    bench.admit(1, 0, 4);
    if (busy) {
      for (int c = 2; c <= 5; c++) bench.admit(c, 16 * c, 12);
    }
    for (int i = 0; i < 100; i++) bench.step();
    std::fill(bench.max_pause.begin(), bench.max_pause.end(), 0);
    std::fill(bench.max_lost.begin(), bench.max_lost.end(), 0);
    int64_t picks_before = bench.deep_picks[1];
    bench.reissue_stream = true;
    for (int i = 0; i < 5000; i++) bench.step();
    bench.reissue_stream = false;
    for (int i = 0; i < 2; i++) bench.step();
    worst = std::max(worst, bench.max_pause[1]);
    worst_lost = std::max(worst_lost, bench.max_lost[1]);
    picks += bench.deep_picks[1] - picks_before;
    int64_t here = bench.deep_picks[1] - picks_before;
    fewest = fewest < 0 ? here : std::min(fewest, here);
    reissues += bench.reissues;
    cycles += 5000;
    if (bench.errors) {
      check(false, "deep head beside a reissue stream", bench.first_error);
      return;
    }
  }
  check(worst <= kStagingPause && worst_lost <= 1 && fewest > 0,
        "deep head beside a reissue stream",
        "context 1 may hold one block and a reissued ray is offered in every cycle: " +
            std::to_string(picks) + " deep picks and " + std::to_string(reissues) +
            " reissues in " + std::to_string(cycles) + " cycles, its deep head kept out for "
            "at most " + std::to_string(worst) + " cycles in a row against " +
            std::to_string(kStagingPause) + ", and its longest run of cycles lost to reissues " +
            std::to_string(worst_lost) + " against 1");
}

// A ray that comes back through the box queue keeps the age it had when it
// joined the queue, and its wait there counts too. One deep and one shallow
// ray are stamped with age 37, wait 100 cycles and then join on source 1.
// Their age at the first pick must be the cycles since they became ready,
// within one cycle for where the stamp is counted.
void test_queue_age(VerilatedContext *context) {
  Bench bench(context, g_seed + 3);
  bench.reset();
  bench.state[4] = kRunning;
  bench.weight[4] = 3;
  const int kStampAge = 37;
  const int kQueueWait = 100;
  const int slots[2] = {40, 41};
  bench.rays[slots[0]].ctx = 4;
  bench.rays[slots[0]].deep = true;
  bench.rays[slots[1]].ctx = 4;
  bench.rays[slots[1]].deep = false;
  for (int i = 0; i < 8; i++) bench.step();

  bench.top->s_stamp_valid = 3;
  bench.top->s_stamp_slot = uint32_t(slots[0]) | uint32_t(slots[1]) << 8;
  bench.top->s_stamp_age = uint32_t(kStampAge) | uint32_t(kStampAge) << 11;
  int64_t ready = bench.cycle - kStampAge;
  bench.step();
  bench.top->s_stamp_valid = 0;
  for (int i = 1; i < kQueueWait; i++) bench.step();
  bench.enq_wait.push_back(slots[0]);
  bench.enq_wait.push_back(slots[1]);
  for (int i = 0; i < 100; i++) bench.step();

  bool ok = bench.errors == 0;
  std::string detail;
  for (int slot : slots) {
    int64_t expected = bench.pick_cycle[slot] - ready;
    bool picked = bench.pick_cycle[slot] >= 0;
    ok = ok && picked && std::llabs(bench.pick_age[slot] - expected) <= 1;
    detail += std::string(detail.empty() ? "" : ", ") + (bench.rays[slot].deep ? "deep" : "shallow") +
              " ray age " + std::to_string(bench.pick_age[slot]) + " at its pick, " +
              (picked ? std::to_string(expected) : std::string("never picked")) + " cycles after it became ready";
  }
  check(ok, "age through the box queue", summary(bench, detail));
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const char *arg = context.commandArgsPlusMatch("seed=");
  if (arg && *arg) g_seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));
  std::printf("deep lists: seed %u\n", g_seed);
  test_saturated(&context);
  test_blocked_deep(&context);
  test_stopped(&context);
  test_queue_age(&context);
  test_reissue_stream(&context);
  std::printf("deep lists: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
