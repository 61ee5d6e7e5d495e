// Traversal stack unit test against a C++ stack model
#include <verilated.h>

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_stack.h"

namespace {

constexpr int kSlots = 256;
constexpr int kRing = 8;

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

float as_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t as_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// Entry distance as the box pipe delivers it: rounded toward minus infinity
// to 19 mantissa bits
uint32_t round_down_19(uint32_t bits) {
  if ((bits & 0xf) == 0) return bits;
  if ((bits >> 31) == 0) return bits & ~0xfu;
  return ((bits & 0x7fffffffu & ~0xfu) + 0x10) | 0x80000000u;
}

uint64_t make_entry(uint32_t offset, uint32_t code, uint32_t distance_bits) {
  return uint64_t(offset) | (uint64_t(code & 15) << 32) | (uint64_t(distance_bits >> 4) << 36);
}

float entry_distance(uint64_t entry) { return as_float(uint32_t(entry >> 36) << 4); }

// Reference stack of one slot
struct SlotModel {
  std::vector<uint64_t> entries;
  bool boundary_active = false;
  int boundary = 0;
};

struct PopResult {
  int slot;
  bool found;
  uint64_t entry;
  bool to_world;
};

PopResult model_pop(SlotModel &model, int slot, float cull) {
  PopResult result{slot, false, 0, false};
  int index = -1;
  while (!model.entries.empty()) {
    uint64_t entry = model.entries.back();
    int position = int(model.entries.size()) - 1;
    model.entries.pop_back();
    if (cull < entry_distance(entry)) continue;
    result.found = true;
    result.entry = entry;
    index = position;
    break;
  }
  if (model.boundary_active && (!result.found || index < model.boundary)) {
    result.to_world = true;
    model.boundary_active = false;
  }
  return result;
}

struct Bench {
  Vjrt_stack *top;
  std::vector<SlotModel> model;
  std::deque<std::pair<int64_t, PopResult>> expected;  // due cycle, result
  int64_t cycle = 0;
  int errors = 0;
  int64_t pops_checked = 0;
  std::string first_error;

  explicit Bench(VerilatedContext *context) : top(new Vjrt_stack(context)), model(kSlots) {
    idle();
  }
  ~Bench() {
    top->final();
    delete top;
  }

  void error(const std::string &text) {
    if (errors++ == 0) first_error = text;
  }

  void idle() {
    top->s_init_valid = 0;
    top->s_push_valid = 0;
    top->s_mark_valid = 0;
    top->s_pop_valid = 0;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    idle();
    for (int i = 0; i < cycles; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    for (auto &slot : model) slot = SlotModel();
    expected.clear();
  }

  // Compare the pop result of this cycle, then clock
  void step() {
    top->clk = 0;
    top->eval();
    bool due = !expected.empty() && expected.front().first == cycle;
    if (top->m_pop_valid != due) {
      error("cycle " + std::to_string(cycle) + ": pop valid " + std::to_string(top->m_pop_valid) +
            ", expected " + std::to_string(due));
    }
    if (due) {
      const PopResult &want = expected.front().second;
      bool same = top->m_pop_slot == uint32_t(want.slot) && top->m_pop_found == want.found &&
                  top->m_pop_to_world == want.to_world &&
                  (!want.found || top->m_pop_entry == want.entry);
      if (!same) {
        error("cycle " + std::to_string(cycle) + " slot " + std::to_string(want.slot) +
              ": expected found " + std::to_string(want.found) + " entry " + hex(want.entry) +
              " to_world " + std::to_string(want.to_world) + ", got slot " +
              std::to_string(top->m_pop_slot) + " found " + std::to_string(top->m_pop_found) +
              " entry " + hex(top->m_pop_entry) + " to_world " +
              std::to_string(top->m_pop_to_world));
      }
      pops_checked++;
      expected.pop_front();
    }
    top->clk = 1;
    top->eval();
    cycle++;
    idle();
  }

  // Requests are staged for the next step
  bool push(int slot, const std::vector<uint64_t> &entries) {
    top->s_push_valid = 1;
    top->s_push_slot = slot;
    top->s_push_count = uint32_t(entries.size());
    for (int i = 0; i < 6; i++) top->s_push_entries[i] = 0;
    for (size_t i = 0; i < entries.size(); i++) {
      top->s_push_entries[2 * i] = uint32_t(entries[i]);
      top->s_push_entries[2 * i + 1] = uint32_t(entries[i] >> 32);
    }
    top->clk = 0;
    top->eval();
    SlotModel &slot_model = model[slot];
    bool overflow = slot_model.entries.size() + entries.size() > size_t(kRing);
    if (top->m_push_overflow != overflow) {
      error("cycle " + std::to_string(cycle) + " slot " + std::to_string(slot) + ": push of " +
            std::to_string(entries.size()) + " at depth " +
            std::to_string(slot_model.entries.size()) + ", overflow " +
            std::to_string(top->m_push_overflow) + ", expected " + std::to_string(overflow));
    }
    if (!overflow) {
      for (uint64_t entry : entries) slot_model.entries.push_back(entry);
    }
    return overflow;
  }

  void pop(int slot, uint32_t cull_bits) {
    top->s_pop_valid = 1;
    top->s_pop_slot = slot;
    top->s_pop_cull = cull_bits;
    expected.push_back({cycle + 2, model_pop(model[slot], slot, as_float(cull_bits))});
  }

  void mark(int slot) {
    top->s_mark_valid = 1;
    top->s_mark_slot = slot;
    model[slot].boundary_active = true;
    model[slot].boundary = int(model[slot].entries.size());
  }

  void init(int slot) {
    top->s_init_valid = 1;
    top->s_init_slot = slot;
    model[slot] = SlotModel();
  }

  void drain() {
    for (int i = 0; i < 3; i++) step();
  }
};

const uint32_t kPlusInf = 0x7f800000u;
const uint32_t kMinusInf = 0xff800000u;

// Pushes of one to three entries, popped back in order
void test_three_entry_pushes(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  std::vector<uint64_t> all;
  for (int i = 0; i < 8; i++) {
    all.push_back(make_entry(0x1000 + i, i % 10, round_down_19(as_bits(1.0f + i))));
  }
  bench.init(5);
  bench.step();
  bench.push(5, {all[0], all[1], all[2]});
  bench.step();
  bench.push(5, {all[3], all[4], all[5]});
  bench.step();
  bench.push(5, {all[6], all[7]});
  bench.step();
  for (int i = 0; i < 9; i++) {
    bench.pop(5, kPlusInf);
    bench.step();
    bench.step();
  }
  bench.drain();
  check(bench.errors == 0 && bench.pops_checked == 9, "three-entry pushes",
        bench.errors ? bench.first_error
                     : "3 + 3 + 2 entries popped back top first, then an empty pop");
}

// The ninth entry overflows and leaves the stack as it was
void test_overflow(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  auto entry = [](int i) { return make_entry(i, 0, round_down_19(as_bits(float(i)))); };
  int overflows = 0;
  bench.init(9);
  bench.step();
  bench.push(9, {entry(1), entry(2), entry(3)});
  bench.step();
  bench.push(9, {entry(4), entry(5), entry(6)});
  bench.step();
  overflows += bench.push(9, {entry(7), entry(8), entry(9)});  // depth 6 + 3
  bench.step();
  overflows += !bench.push(9, {entry(7), entry(8)});           // depth 6 + 2 fits
  bench.step();
  overflows += bench.push(9, {entry(10)});                     // ninth entry
  bench.step();
  bench.pop(9, kPlusInf);
  bench.step();
  bench.step();
  bench.push(9, {entry(11)});                                  // back to eight
  bench.step();
  overflows += bench.push(9, {entry(12)});
  bench.step();
  bench.drain();
  check(bench.errors == 0 && overflows == 4, "overflow at the ninth entry",
        bench.errors ? bench.first_error
                     : "pushes to 9 entries refused, to 8 accepted, top unchanged after refusal");
}

// Culling distances equal to, and one unit above and below, the entry distance
void test_cull_boundary(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  std::mt19937 rng(g_seed + 5);
  std::vector<uint32_t> sources = {0x3f800000u, 0x3f800001u, 0x3f80000fu, 0x3f800010u,
                                   0x40490fdbu, 0x00000000u, 0x80000000u, 0x00000013u,
                                   0x807fffffu, 0xbf80000au, 0xc2c80007u, 0x7f7fffffu,
                                   0xff7ffff1u, 0x7f800000u, 0x3c23d70au, 0x00800000u};
  for (int i = 0; i < 200; i++) sources.push_back(rng() & 0x7fffffffu);
  for (int i = 0; i < 100; i++) sources.push_back(rng() | 0x80000000u);
  int cases = 0, rounding_errors = 0;
  const int slot = 17;
  for (uint32_t source : sources) {
    if ((source & 0x7f800000u) == 0x7f800000u && (source & 0x7fffffu)) continue;  // NaN
    uint32_t rounded = round_down_19(source);
    // The rounded distance is never above the box test's value and is the
    // largest 19-bit value that is not
    bool never_above = !(as_float(source) < as_float(rounded));
    float above_19 = as_float(rounded);
    if ((rounded >> 31) == 0) {
      above_19 = rounded == kPlusInf ? above_19 : as_float(rounded + 0x10);
    } else if ((rounded & 0x7fffffffu) != 0) {
      above_19 = as_float(rounded - 0x10);
    } else {
      above_19 = as_float(0x00000010u);
    }
    if (!never_above || !(above_19 > as_float(source) || rounded == kPlusInf)) rounding_errors++;

    std::vector<uint32_t> culls = {rounded};
    float value = as_float(rounded);
    culls.push_back(as_bits(std::nextafter(value, std::numeric_limits<float>::infinity())));
    culls.push_back(as_bits(std::nextafter(value, -std::numeric_limits<float>::infinity())));
    culls.push_back(as_bits(above_19));
    uint32_t below_19 = (rounded >> 31) == 0
                            ? ((rounded & 0x7fffffffu) >= 0x10 ? rounded - 0x10 : 0x80000010u)
                            : (rounded == kMinusInf ? kMinusInf : rounded + 0x10);
    culls.push_back(below_19);
    for (uint32_t cull : culls) {
      if ((cull & 0x7f800000u) == 0x7f800000u && (cull & 0x7fffffu)) continue;
      bench.init(slot);
      bench.step();
      bench.push(slot, {make_entry(1, 0, kMinusInf), make_entry(2, 3, rounded)});
      bench.step();
      bench.pop(slot, cull);
      bench.step();
      bench.step();
      cases++;
    }
  }
  bench.drain();
  check(rounding_errors == 0, "distance rounding",
        std::to_string(sources.size()) + " distances rounded toward minus infinity to 19 bits");
  check(bench.errors == 0, "pop culling at the rounding boundary",
        bench.errors ? bench.first_error
                     : std::to_string(cases) +
                           " pops with the culling distance equal, one FP32 unit and one 19-bit "
                           "unit above and below the entry distance");
}

// Instance boundary: pops above it stay in object space, the first one below returns to world
void test_boundary(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  auto entry = [](int i, float distance) {
    return make_entry(i, 0, round_down_19(as_bits(distance)));
  };
  const int slot = 200;
  bench.init(slot);
  bench.step();
  bench.push(slot, {entry(1, 1.0f), entry(2, 2.0f)});
  bench.step();
  bench.mark(slot);
  bench.step();
  bench.push(slot, {entry(3, 9.0f), entry(4, 8.0f), entry(5, 7.0f)});
  bench.step();
  bench.pop(slot, as_bits(100.0f));  // object entry 5
  bench.step();
  bench.step();
  bench.pop(slot, as_bits(5.0f));  // drops 4 and 3, crosses to world at entry 2
  bench.step();
  bench.step();
  bench.pop(slot, as_bits(5.0f));  // world entry 1
  bench.step();
  bench.step();
  bench.mark(slot);  // boundary at depth 0
  bench.step();
  bench.pop(slot, as_bits(5.0f));  // empty, crosses
  bench.step();
  bench.step();
  bench.drain();
  check(bench.errors == 0 && bench.pops_checked == 4, "instance boundary",
        bench.errors ? bench.first_error
                     : "object pops keep the boundary, the crossing pop returns to world");
}

// Random pushes, pops, marks and inits over all slots, with a reset in mid-traffic
void test_random(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  std::mt19937 rng(g_seed + 11);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<int64_t> busy_until(kSlots, -1);
  int64_t pushes = 0, overflows = 0, marks = 0, resets = 0;
  const int64_t cycles = 200000;
  // A small pool of distances so that culls land on and around entry values
  std::vector<uint32_t> pool;
  for (int i = 0; i < 64; i++) {
    float base = float(unit(rng) * 100.0 - 10.0);
    pool.push_back(round_down_19(as_bits(base)));
  }
  pool.push_back(kPlusInf);
  pool.push_back(0x80000000u);

  for (int64_t t = 0; t < cycles; t++) {
    if (t == cycles / 2) {
      bench.reset(2);
      std::fill(busy_until.begin(), busy_until.end(), -1);
      resets++;
    }
    std::vector<int> used;
    auto pick_slot = [&](int &slot) {
      for (int tries = 0; tries < 8; tries++) {
        int candidate = int(rng() % 24);  // few slots, so stacks grow
        if (busy_until[candidate] >= bench.cycle) continue;
        bool taken = false;
        for (int u : used) taken |= u == candidate;
        if (taken) continue;
        slot = candidate;
        used.push_back(candidate);
        return true;
      }
      return false;
    };
    int slot;
    if (unit(rng) < 0.55 && pick_slot(slot)) {
      int count = 1 + int(rng() % 3);
      std::vector<uint64_t> entries;
      for (int i = 0; i < count; i++) {
        entries.push_back(make_entry(rng(), rng() % 10, pool[rng() % pool.size()]));
      }
      overflows += bench.push(slot, entries);
      pushes++;
    }
    if (unit(rng) < 0.5 && pick_slot(slot)) {
      uint32_t cull;
      double r = unit(rng);
      if (r < 0.2) {
        cull = kPlusInf;
      } else if (r < 0.7) {
        uint32_t base = pool[rng() % pool.size()];
        int nudge = int(rng() % 3) - 1;
        cull = base + uint32_t(nudge * ((rng() & 1) ? 1 : 16));
        if ((cull & 0x7f800000u) == 0x7f800000u && (cull & 0x7fffffu)) cull = base;
      } else {
        cull = as_bits(float(unit(rng) * 100.0 - 10.0));
      }
      bench.pop(slot, cull);
      busy_until[slot] = bench.cycle + 1;
    }
    if (unit(rng) < 0.05 && pick_slot(slot)) {
      bench.mark(slot);
      marks++;
    }
    if (unit(rng) < 0.01 && pick_slot(slot)) bench.init(slot);
    bench.step();
  }
  bench.drain();
  check(bench.errors == 0, "random push and pop",
        bench.errors ? bench.first_error
                     : std::to_string(pushes) + " pushes (" + std::to_string(overflows) +
                           " overflows), " + std::to_string(bench.pops_checked) + " pops, " +
                           std::to_string(marks) + " marks, " + std::to_string(resets) +
                           " reset in mid-traffic");
}

// The first cycle after reset accepts a push and a pop
void test_after_reset(VerilatedContext *context) {
  Bench bench(context);
  bench.reset(3);
  bench.push(3, {make_entry(7, 0, kMinusInf)});
  bench.step();
  bench.reset(2);
  bench.top->clk = 0;
  bench.top->eval();
  bool quiet = !bench.top->m_pop_valid;
  bench.push(4, {make_entry(8, 1, as_bits(1.0f))});
  bench.pop(3, kPlusInf);  // slot 3 was emptied by the reset
  bench.step();
  bench.step();
  bench.pop(4, kPlusInf);
  bench.step();
  bench.step();
  bench.drain();
  check(quiet && bench.errors == 0 && bench.pops_checked == 2, "first cycle after reset",
        bench.errors ? bench.first_error
                     : "no pop result after reset, stacks empty, push and pop accepted at once");
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const char *seed_arg = context.commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) g_seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 10));
  std::printf("stack: seed %u\n", g_seed);

  test_three_entry_pushes(&context);
  test_overflow(&context);
  test_cull_boundary(&context);
  test_boundary(&context);
  test_random(&context);
  test_after_reset(&context);

  std::printf("stack: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
