// Setup issue unit test: the order of world and object-space rays into setup
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>

#include "Vjrt_setup_ctrl.h"

namespace {

constexpr int kWorldQueue = 4;
constexpr int kObjectQueue = 4;
constexpr int kAgeMax = 2047;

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

// Origin word of a ray, so every setup input can be traced to its slot
uint32_t origin_word(int slot, int index) { return 0x40000000u | uint32_t(slot << 8) | uint32_t(index); }

struct Waiting {
  int slot;
  int64_t since;
};

struct Phase {
  const char *name;
  int esc_age;
  double world_rate;   // new world ray on the setup lists per cycle
  double object_rate;  // object-space ray entering its queue per cycle
  double setup_rate;   // jrt_setup ready per cycle
  int cycles;
};

struct Bench {
  Vjrt_setup_ctrl *top;
  std::mt19937 rng;
  std::uniform_real_distribution<double> unit{0.0, 1.0};
  int64_t cycle = 0;
  int errors = 0;
  std::string first_error;

  // Setup lists as the scheduler shows them, oldest first. A pick that is not
  // an escalation takes any of them, as deficit round robin over contexts can.
  std::deque<Waiting> lists;
  size_t pick_index = 0;
  int next_world = 0;
  int credits = kWorldQueue;
  std::deque<Waiting> picked;         // waiting for their REQ read
  Waiting req_ray{-1, 0};             // REQ data due this cycle
  std::deque<Waiting> world_queue;    // slot and the cycle it became ready
  std::deque<Waiting> object_queue;   // slot and the cycle it entered
  int next_object = 128;

  // Decisions of the last cycle, which the unit applies in this one
  bool world_first = false;
  bool object_first = false;
  bool world_older = false;
  bool world_escalated = false;

  int64_t held_cycles = 0;
  int64_t world_passes = 0;
  int64_t object_takes = 0;
  int64_t world_takes = 0;
  int64_t object_wait_max = 0;

  explicit Bench(VerilatedContext *context, uint32_t seed)
      : top(new Vjrt_setup_ctrl(context)), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  void error(const std::string &text) {
    if (errors++ == 0) first_error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  void quiet() {
    top->s_pick_valid = 0;
    top->s_oldest_valid = 0;
    top->m_req_ready = 0;
    top->s_req_valid = 0;
    top->s_obj_enter = 0;
    top->s_obj_valid = 0;
    top->m_setup_ready = 0;
    top->s_setup_valid = 0;
    top->m_hit_init_ready = 1;
    top->m_enq_ready = 1;
  }

  void reset() {
    quiet();
    top->rst_n = 0;
    for (int i = 0; i < 3; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
  }

  int object_age() const { return int(cycle - object_queue.front().since); }

  void step(const Phase &phase) {
    top->s_esc_age = uint32_t(phase.esc_age);

    // Inputs of this cycle
    bool have_world = !lists.empty();
    int oldest_age = have_world ? int(std::min<int64_t>(cycle - lists.front().since, kAgeMax)) : 0;
    bool escalated_now = have_world && oldest_age >= phase.esc_age;
    pick_index = 0;
    if (have_world && !escalated_now) pick_index = size_t(rng() % lists.size());
    top->s_pick_valid = have_world;
    top->s_pick_slot = have_world ? uint32_t(lists[pick_index].slot) : 0;
    top->s_oldest_valid = have_world;
    top->s_oldest_age = uint32_t(oldest_age);
    top->m_req_ready = unit(rng) < 0.7;
    top->s_req_valid = req_ray.slot >= 0;
    for (int i = 0; i < 8; i++) top->s_req_data[i] = 0;
    if (req_ray.slot >= 0) {
      for (int i = 0; i < 6; i++) top->s_req_data[i] = origin_word(req_ray.slot, i);
    }
    bool have_object = !object_queue.empty();
    top->s_obj_valid = have_object;
    int object_slot = have_object ? object_queue.front().slot : 0;
    top->s_obj_slot = uint32_t(object_slot);
    for (int i = 0; i < 3; i++) {
      top->s_obj_org[i] = have_object ? origin_word(object_slot, i) : 0;
      top->s_obj_dir[i] = have_object ? origin_word(object_slot, i + 3) : 0;
    }
    bool enter = int(object_queue.size()) < kObjectQueue && unit(rng) < phase.object_rate;
    top->s_obj_enter = enter;
    top->m_setup_ready = unit(rng) < phase.setup_rate;
    top->clk = 0;
    top->eval();

    // World picks wait for room in the world queue and for an escalated object
    // head, and while a list head is older than a queued object-space ray they
    // are only escalations
    bool world_valid = !world_queue.empty();
    bool pick_ready_expected = credits > 0 && !object_first && (!world_older || world_escalated);
    if (bool(top->s_pick_ready) != pick_ready_expected) {
      error("pick ready " + std::to_string(top->s_pick_ready) + " with world queue room " +
            std::to_string(credits) + ", object head " +
            (have_object ? "of age " + std::to_string(object_age()) : std::string("absent")) +
            ", oldest world head of age " + std::to_string(oldest_age));
    }
    if (have_world && credits > 0 && !top->s_pick_ready) held_cycles++;
    if (top->m_req_valid && (picked.empty() || top->m_req_slot != uint32_t(picked.front().slot))) {
      error("REQ read of slot " + std::to_string(top->m_req_slot) + " out of pick order");
    }

    // Object-space rays go first unless the world head escalated and is older
    bool setup_valid = world_valid || have_object;
    bool take_object = have_object && !(world_first && world_valid);
    if (bool(top->m_setup_valid) != setup_valid) {
      error("setup valid " + std::to_string(top->m_setup_valid) + ", expected " +
            std::to_string(setup_valid));
    }
    if (top->m_setup_valid && top->m_setup_ready) {
      bool object = (top->m_setup_tag[2] >> 16) & 1;
      int slot = int((top->m_setup_tag[2] >> 8) & 0xff);
      int want = take_object ? object_slot : (world_valid ? world_queue.front().slot : -1);
      if (object != take_object || slot != want || top->m_setup_org[0] != origin_word(want, 0)) {
        error(std::string("setup took the ") + (object ? "object" : "world") + " ray of slot " +
              std::to_string(slot) + ", expected the " + (take_object ? "object" : "world") +
              " ray of slot " + std::to_string(want) + (have_object ? " with the object head at age " +
              std::to_string(object_age()) : std::string()) + " and the oldest world head at age " +
              std::to_string(oldest_age));
      }
    }
    bool took_object = top->s_obj_valid && top->s_obj_ready;
    bool took_world = top->m_setup_valid && top->m_setup_ready && !take_object;

    // A world ray that became ready after the object head entered its queue
    // never goes into setup ahead of it
    if (took_world && have_object && world_valid && world_queue.front().since > object_queue.front().since) {
      error("world ray of slot " + std::to_string(world_queue.front().slot) + ", ready at cycle " +
            std::to_string(world_queue.front().since) + ", went into setup ahead of the object-space ray of slot " +
            std::to_string(object_slot) + ", queued at cycle " + std::to_string(object_queue.front().since));
    }
    if (took_object != (top->m_setup_ready && take_object)) {
      error("object ready " + std::to_string(top->s_obj_ready) + " against the setup pick");
    }
    if (bool(top->m_world_valid) != took_world) error("world entry not flagged");

    // Decisions for the next cycle, with ages as they are now
    int object_age_now = have_object ? object_age() : 0;
    world_first = have_world && oldest_age >= phase.esc_age &&
                  (!have_object || oldest_age > object_age_now);
    object_first = have_object && object_age_now >= phase.esc_age &&
                   (!have_world || object_age_now >= oldest_age);
    bool pick_taken = top->s_pick_valid && top->s_pick_ready;
    world_older = have_world && have_object && oldest_age > int(cycle - object_queue.back().since);
    world_escalated = escalated_now && !pick_taken;

    // Clock, then the handshakes of this cycle
    bool req_taken = top->m_req_valid && top->m_req_ready;
    top->clk = 1;
    top->eval();
    cycle++;

    if (took_world) {
      if (have_object) world_passes++;
      world_queue.pop_front();
      credits++;
      world_takes++;
    }
    if (took_object) {
      object_wait_max = std::max<int64_t>(object_wait_max, object_age_now);
      object_queue.pop_front();
      object_takes++;
    }
    if (req_ray.slot >= 0) world_queue.push_back(req_ray);
    req_ray = {-1, 0};
    if (req_taken) {
      req_ray = picked.front();
      picked.pop_front();
    }
    if (pick_taken) {
      picked.push_back(lists[pick_index]);
      lists.erase(lists.begin() + std::ptrdiff_t(pick_index));
      credits--;
    }
    if (enter) {
      object_queue.push_back({next_object, cycle});
      next_object = next_object == 255 ? 128 : next_object + 1;
    }
    if (lists.size() < 32 && unit(rng) < phase.world_rate) {
      lists.push_back({next_world, cycle});
      next_world = (next_world + 1) % 128;
    }
  }
};

// Each phase runs on a fresh reset with its own escalation age and load
void run_phase(VerilatedContext *context, const Phase &phase, uint32_t seed) {
  Bench bench(context, seed);
  bench.reset();
  // The model stops following the unit after its first error, so the phase ends there
  for (int i = 0; i < phase.cycles && bench.errors == 0; i++) bench.step(phase);
  bool active = bench.world_takes > 0 && bench.object_takes > 0;
  check(bench.errors == 0 && active, phase.name,
        bench.errors ? bench.first_error
                     : std::to_string(bench.world_takes) + " world and " +
                           std::to_string(bench.object_takes) + " object-space setups, " +
                           std::to_string(bench.world_passes) + " world rays past a waiting "
                           "object head, picks held in " + std::to_string(bench.held_cycles) +
                           " cycles, object waits up to " +
                           std::to_string(bench.object_wait_max) + " cycles");
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const char *seed_arg = context.commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) g_seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 10));
  std::printf("setup_ctrl: seed %u\n", g_seed);

  // Escalation ages of 4 to 100 cycles, with setup slow enough that both paths
  // back up, and a load whose world heads often cross the escalation age while
  // an object-space ray waits
  const Phase phases[] = {
      {"light object load, escalation age 40", 40, 0.2, 0.05, 0.4, 20000},
      {"object queue kept full, escalation age 12", 12, 0.3, 0.5, 0.3, 20000},
      {"both paths saturated, escalation age 4", 4, 0.6, 0.6, 0.5, 20000},
      {"slow setup, escalation age 100", 100, 0.4, 0.3, 0.15, 20000},
      {"world heads about the escalation age of 20", 20, 0.2, 0.1, 0.35, 20000},
  };
  uint32_t seed = g_seed;
  for (const Phase &phase : phases) run_phase(&context, phase, seed++);

  std::printf("setup_ctrl: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
