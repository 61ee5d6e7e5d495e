// Unit test of jrt_intake against the admission and validity rules of the specification
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vjrt_intake.h"
#include "jrt_regs.h"
#include "verilated.h"

namespace {

constexpr int kPorts = 4;
constexpr int kContexts = 16;
constexpr int kSlots = 256;
constexpr int kImmDepth = 8;
constexpr int kImmSpace = 4;     // space while the queue holds at most this many
constexpr int kConfigLag = 4;    // output cycle minus the configuration cycle it used
constexpr int kFreeLag = 3;      // a free driven in cycle j counts for outputs from j + 3
constexpr int kMaxReports = 20;

// Wide vector helpers over Verilator's 32-bit words
template <typename W>
void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

uint32_t fbits(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}

float bfloat(uint32_t u) {
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}

struct Ray {
  uint32_t beat0[8];  // org x y z, dir x y z, tmin, tmax
  uint32_t tag;
  int ctx;
  int flags;
  int mask;
  int port;
};

// Ray validity as the specification lists it, in float arithmetic
bool spec_invalid(const Ray& r) {
  for (int i = 0; i < 6; i++) {
    if (!std::isfinite(bfloat(r.beat0[i]))) return true;
  }
  float tmin = bfloat(r.beat0[6]);
  float tmax = bfloat(r.beat0[7]);
  if (std::isnan(tmin) || std::isnan(tmax)) return true;
  if (tmin < 0.0f) return true;
  if (tmin > tmax) return true;
  float largest = 0.0f;
  for (int i = 3; i < 6; i++) largest = std::fmax(largest, std::fabs(bfloat(r.beat0[i])));
  if (largest < 0x1p-100f) return true;
  if ((r.flags & (JRT_RAY_FORCE_OPAQUE | JRT_RAY_FORCE_NON_OPAQUE)) ==
      (JRT_RAY_FORCE_OPAQUE | JRT_RAY_FORCE_NON_OPAQUE)) {
    return true;
  }
  return (r.flags & 0x80) != 0;
}

struct Config {
  int state[kContexts];
  int weight[kContexts];
  int min[kContexts];
  int max[kContexts];
};

class Bench {
 public:
  explicit Bench(int seed) : rng_(seed), seed_(seed) {
    top_ = std::make_unique<Vjrt_intake>();
    for (int c = 0; c < kContexts; c++) {
      cfg_.state[c] = JRT_STATE_DISABLED;
      cfg_.weight[c] = 1;
      cfg_.min[c] = 0;
      cfg_.max[c] = 256;
    }
  }

  ~Bench() { top_->final(); }

  // Test statistics
  int passed = 0;
  int failed = 0;

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (failed <= kMaxReports) {
      std::printf("intake: FAIL seed %d cycle %ld: %s\n", seed_, cycle_, what.c_str());
    }
  }

  Config cfg_;
  std::mt19937 rng_;

  // Knobs
  double setup_ready_rate = 1.0;
  double adm_ready_rate = 1.0;
  double imm_drain_rate = 1.0;
  bool imm_blocked[kPorts] = {false, false, false, false};
  double valid_rate = 1.0;
  double free_rate = 0.0;
  int free_after = 0;   // cycles an admitted slot is held at least

  // Outcome counts since the last clear
  int admitted = 0;
  int admitted_seen = 0;  // admissions decided, named or not
  int status_count[16] = {};
  int decisions_by_port[kPorts] = {};
  long decisions = 0;
  std::vector<int> decision_ports;

  void clear_counts() {
    admitted = 0;
    admitted_seen = 0;
    decisions = 0;
    decision_ports.clear();
    for (int& n : status_count) n = 0;
    for (int& n : decisions_by_port) n = 0;
  }

  uint32_t next_tag() { return tag_counter_++; }

  void send(const Ray& r) { port_queue_[r.port].push_back(r); }

  bool idle() const {
    for (int p = 0; p < kPorts; p++) {
      if (!port_queue_[p].empty() || !in_flight_[p].empty()) return false;
    }
    return true;
  }

  void free_all() {
    free_rate = 1.0;
    free_after = 0;
    int n = 0;
    while ((!obs_slots_.empty() || !decisions_.empty()) && n < 100000) {
      step();
      n++;
    }
    for (int i = 0; i < 8; i++) step();
  }

  void run_until_idle(int limit = 100000) {
    int n = 0;
    while (!idle() && n < limit) {
      step();
      n++;
    }
    check(idle(), "rays still outstanding after " + std::to_string(limit) + " cycles");
    for (int i = 0; i < 8; i++) step();
  }

  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      rst_n_ = 0;
      step();
    }
    rst_n_ = 1;
  }

  void step();

  long cycle() const { return cycle_; }
  int ready_seen(int p) const { return ready_seen_[p]; }

  // The cycle right after reset ends: every port must take a beat
  bool expect_ready_now = false;

 private:
  // One decision, in decision order. Admissions are seen when the free slot
  // count drops and are named when they leave the admission queue.
  struct Decision {
    long k;  // cycle in which an immediate result of the same decision would show
    bool admit;
    bool known;
    uint32_t tag;
    int slot;
    int status;
    int ctx_seen;
  };

  std::unique_ptr<Vjrt_intake> top_;
  int seed_;
  long cycle_ = 0;
  int rst_n_ = 1;
  int rst_prev_ = 0;
  uint32_t tag_counter_ = 1;

  std::deque<Ray> port_queue_[kPorts];   // rays not yet fully sent
  int beat_[kPorts] = {};
  std::deque<uint32_t> in_flight_[kPorts];  // sent, awaiting a decision, per port in order
  std::map<uint32_t, Ray> rays_;

  std::map<long, Config> history_;  // configuration by cycle
  std::deque<Decision> decisions_;

  // Model counts
  int held_count_[kContexts] = {};
  int free_count_ = kSlots;
  std::map<int, long> held_since_;   // slot -> cycle admitted
  std::deque<std::pair<long, int>> pending_frees_;  // cycle driven, context
  std::map<int, int> obs_slots_;  // slot -> context as seen at the ports, without the model's lag

  // Previous cycle's occupancy outputs and free
  int prev_free_slots_ = kSlots;
  int prev_held_[kContexts] = {};
  int prev_free_ctx_ = -1;

  std::deque<std::pair<int, int>> setup_expected_;
  int imm_count_[kPorts] = {};
  int ready_seen_[kPorts] = {};

  void model_reset();
  void decide(const Decision& d);
  void process_decisions();
};

void Bench::model_reset() {
  for (int p = 0; p < kPorts; p++) {
    port_queue_[p].clear();
    in_flight_[p].clear();
    beat_[p] = 0;
    imm_count_[p] = 0;
  }
  for (int c = 0; c < kContexts; c++) {
    held_count_[c] = 0;
    prev_held_[c] = 0;
  }
  free_count_ = kSlots;
  prev_free_slots_ = kSlots;
  prev_free_ctx_ = -1;
  obs_slots_.clear();
  held_since_.clear();
  pending_frees_.clear();
  setup_expected_.clear();
  decisions_.clear();
  rays_.clear();
}

void Bench::process_decisions() {
  while (!decisions_.empty() && decisions_.front().known) {
    decide(decisions_.front());
    decisions_.pop_front();
  }
  // With nothing open, releases old enough for any later decision are applied now
  if (decisions_.empty()) {
    while (!pending_frees_.empty() && pending_frees_.front().first <= cycle_ - kFreeLag) {
      held_count_[pending_frees_.front().second]--;
      free_count_++;
      pending_frees_.pop_front();
    }
  }

  // Keep the configuration the oldest open decision may still need
  long keep = decisions_.empty() ? cycle_ - kConfigLag : decisions_.front().k - kConfigLag;
  while (!history_.empty() && history_.begin()->first < keep - 2) history_.erase(history_.begin());
}

void Bench::decide(const Decision& d) {
  auto it = rays_.find(d.tag);
  if (it == rays_.end()) {
    check(false, "decision for unknown tag " + std::to_string(d.tag));
    return;
  }
  const Ray r = it->second;
  rays_.erase(it);
  std::deque<uint32_t>& order = in_flight_[r.port];
  check(!order.empty() && order.front() == d.tag,
        "port " + std::to_string(r.port) + " decided tag " + std::to_string(d.tag) + " out of order");
  if (!order.empty() && order.front() == d.tag) order.pop_front();
  if (d.admit) {
    check(d.ctx_seen == r.ctx, "held count of context " + std::to_string(d.ctx_seen) +
                                   " rose for a ray of context " + std::to_string(r.ctx));
  }

  // Counts and configuration as the decision saw them
  while (!pending_frees_.empty() && pending_frees_.front().first <= d.k - kFreeLag) {
    held_count_[pending_frees_.front().second]--;
    free_count_++;
    pending_frees_.pop_front();
  }
  auto cfg_it = history_.find(d.k - kConfigLag);
  const Config& cfg = cfg_it != history_.end() ? cfg_it->second : history_.begin()->second;

  int expect = -1;  // -1 admit
  int c = r.ctx;
  if (spec_invalid(r)) {
    expect = JRT_ST_INVALID;
  } else if (cfg.state[c] != JRT_STATE_RUNNING) {
    expect = JRT_ST_REJECTED;
  } else {
    long total_weight = 0;
    long reserved = 0;
    for (int k = 0; k < kContexts; k++) {
      if (cfg.state[k] != JRT_STATE_RUNNING) continue;
      total_weight += cfg.weight[k];
      if (k != c) reserved += std::max(0, cfg.min[k] - held_count_[k]);
    }
    long held = held_count_[c];
    bool ok = held < cfg.max[c] && free_count_ >= 1 && free_count_ > reserved &&
              (held < cfg.min[c] || held * total_weight < 256L * cfg.weight[c]);
    expect = ok ? -1 : JRT_ST_RETRY;
  }

  int got = d.admit ? -1 : d.status;
  char text[256];
  std::snprintf(text, sizeof text,
                "tag %u port %d ctx %d state %d held %d free %d min %d max %d weight %d: expected %d got %d",
                d.tag, r.port, c, cfg.state[c], held_count_[c], free_count_, cfg.min[c], cfg.max[c],
                cfg.weight[c], expect, got);
  check(expect == got, text);

  decisions++;
  decisions_by_port[r.port]++;
  decision_ports.push_back(r.port);
  if (d.admit) {
    admitted++;
    held_count_[c]++;
    free_count_--;
  } else {
    status_count[d.status & 15]++;
  }
}

void Bench::step() {
  Vjrt_intake& t = *top_;

  // Configuration for this cycle
  history_[cycle_] = cfg_;
  uint64_t states = 0;
  uint64_t weights = 0;
  for (int c = 0; c < kContexts; c++) {
    states |= static_cast<uint64_t>(cfg_.state[c]) << (3 * c);
    weights |= static_cast<uint64_t>(cfg_.weight[c]) << (4 * c);
  }
  t.cfg_state = states;
  t.cfg_weight = weights;
  for (int c = 0; c < kContexts; c++) {
    set_bits(t.cfg_min, 9 * c, 9, cfg_.min[c]);
    set_bits(t.cfg_max, 9 * c, 9, cfg_.max[c]);
  }
  t.rst_n = rst_n_;

  // Request beats
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  uint32_t valid = 0;
  for (int p = 0; p < kPorts; p++) {
    if (port_queue_[p].empty() || unit(rng_) >= valid_rate) continue;
    const Ray& r = port_queue_[p].front();
    valid |= 1u << p;
    for (int w = 0; w < 8; w++) {
      uint32_t word = 0;
      if (beat_[p] == 0) {
        word = r.beat0[w];
      } else if (w == 0) {
        word = r.tag;
      } else if (w == 1) {
        // context, flags, mask, reserved bits set to show they are ignored
        word = static_cast<uint32_t>(r.ctx) | (0xAu << 4) | (static_cast<uint32_t>(r.flags) << 8) |
               (static_cast<uint32_t>(r.mask) << 16) | (0x5Au << 24);
      } else {
        word = 0xA5A5A5A5u;
      }
      t.s_ray_data[8 * p + w] = word;
    }
  }
  t.s_ray_valid = valid;

  // Slot release
  t.s_free_valid = 0;
  int free_slot = -1;
  if (rst_n_ && rst_prev_ && !obs_slots_.empty() && unit(rng_) < free_rate) {
    std::vector<int> candidates;
    for (auto& kv : obs_slots_) {
      if (cycle_ - held_since_[kv.first] > free_after) candidates.push_back(kv.first);
    }
    if (!candidates.empty()) {
      free_slot = candidates[rng_() % candidates.size()];
      t.s_free_valid = 1;
      t.s_free_slot = free_slot;
    }
  }

  // Result side and ray buffer side
  uint32_t space = 0;
  for (int p = 0; p < kPorts; p++) {
    if (imm_count_[p] <= kImmSpace) space |= 1u << p;
  }
  t.res_room = space;
  int setup_ready = unit(rng_) < setup_ready_rate;
  t.m_setup_ready = setup_ready;
  int adm_ready = unit(rng_) < adm_ready_rate;
  t.m_adm_ready = adm_ready;

  t.clk = 0;
  t.eval();

  // Ready outputs around reset
  bool in_reset_window = !rst_n_ || !rst_prev_;
  if (in_reset_window) {
    check(t.s_ray_ready == 0, "s_ray_ready high in reset or the cycle reset is released");
    check(t.m_adm_valid == 0 && t.m_imm_valid == 0 && t.m_setup_valid == 0,
          "valid output high in reset or the cycle reset is released");
  }
  if (expect_ready_now && rst_n_ && rst_prev_) {
    check(t.s_ray_ready == 0xF, "a port is not ready in the first cycle after reset");
    expect_ready_now = false;
  }

  // Beats taken
  for (int p = 0; p < kPorts; p++) {
    if (!((valid >> p) & 1) || !((t.s_ray_ready >> p) & 1)) continue;
    ready_seen_[p]++;
    if (beat_[p] == 1) {
      Ray r = port_queue_[p].front();
      port_queue_[p].pop_front();
      rays_[r.tag] = r;
      in_flight_[p].push_back(r.tag);
    }
    beat_[p] ^= 1;
  }

  if (!in_reset_window) {
    // An admission decided last cycle shows as one slot fewer and one more for its context
    int free_now = static_cast<int>(t.free_slots);
    int admits = prev_free_slots_ + (prev_free_ctx_ >= 0 ? 1 : 0) - free_now;
    int held_total = 0;
    int rose = -1;
    int rises = 0;
    for (int c = 0; c < kContexts; c++) {
      int held = static_cast<int>(get_bits(t.held_count, 9 * c, 9));
      held_total += held;
      int delta = held - prev_held_[c] + (prev_free_ctx_ == c ? 1 : 0);
      if (delta != 0) {
        rose = c;
        rises += delta;
      }
      if (held != 0 && ((t.slots_idle >> c) & 1)) check(false, "slots_idle with slots held");
      prev_held_[c] = held;
    }
    check(held_total + free_now == kSlots, "held counts and free slots do not add up to 256");
    check(admits == rises && (admits == 0 || admits == 1),
          "occupancy changed by " + std::to_string(admits) + " admissions");
    prev_free_slots_ = free_now;
    check(!(admits == 1 && t.m_imm_valid), "admission and immediate result in one cycle");
    if (admits == 1) {
      decisions_.push_back(Decision{cycle_, true, false, 0, -1, 0, rose});
      admitted_seen++;
    }
    if (t.m_imm_valid) {
      uint32_t tag = t.m_imm_tag;
      auto it = rays_.find(tag);
      if (it != rays_.end()) {
        check(t.m_imm_ctx == static_cast<uint32_t>(it->second.ctx) &&
                  t.m_imm_port == static_cast<uint32_t>(it->second.port),
              "immediate result fields of tag " + std::to_string(tag));
        int p = it->second.port;
        check(imm_count_[p] < kImmDepth, "immediate queue overflow on port " + std::to_string(p));
        imm_count_[p]++;
      }
      decisions_.push_back(Decision{cycle_, false, true, tag, -1, static_cast<int>(t.m_imm_status), -1});
    }

    // Admission queue
    if (t.m_adm_valid && adm_ready) {
      uint32_t tag = t.m_adm_tag;
      int slot = static_cast<int>(t.m_adm_slot);
      auto it = rays_.find(tag);
      if (it != rays_.end()) {
        const Ray& r = it->second;
        bool fields = t.m_adm_ctx == static_cast<uint32_t>(r.ctx) &&
                      t.m_adm_port == static_cast<uint32_t>(r.port) &&
                      t.m_adm_flags == static_cast<uint32_t>(r.flags) &&
                      t.m_adm_mask == static_cast<uint32_t>(r.mask);
        for (int w = 0; w < 8; w++) fields = fields && t.m_adm_req[w] == r.beat0[w];
        check(fields, "admission fields of tag " + std::to_string(tag));
        check(obs_slots_.count(slot) == 0, "slot " + std::to_string(slot) + " allocated while held");
        obs_slots_[slot] = r.ctx;
        held_since_[slot] = cycle_;
        setup_expected_.push_back({slot, r.ctx});
      }
      bool named = false;
      for (Decision& d : decisions_) {
        if (d.admit && !d.known) {
          d.known = true;
          d.tag = tag;
          d.slot = slot;
          named = true;
          break;
        }
      }
      check(named, "admission of tag " + std::to_string(tag) + " left the queue before it was decided");
    }
    process_decisions();

    // Setup enqueue
    if (t.m_setup_valid && setup_ready) {
      bool ok = !setup_expected_.empty() &&
                setup_expected_.front().first == static_cast<int>(t.m_setup_slot) &&
                setup_expected_.front().second == static_cast<int>(t.m_setup_ctx);
      check(ok, "setup enqueue of slot " + std::to_string(t.m_setup_slot));
      if (!setup_expected_.empty()) setup_expected_.pop_front();
    }
  }

  // Held counts against the model once nothing is in flight
  if (!in_reset_window && decisions_.empty() && idle() && pending_frees_.empty()) {
    bool ok = true;
    for (int c = 0; c < kContexts; c++) ok = ok && prev_held_[c] == held_count_[c];
    check(ok, "held counts differ from the model at rest");
  }

  // Release bookkeeping
  prev_free_ctx_ = -1;
  if (free_slot >= 0) {
    int ctx = obs_slots_[free_slot];
    pending_frees_.push_back({cycle_, ctx});
    obs_slots_.erase(free_slot);
    prev_free_ctx_ = ctx;
  }

  // Immediate queues drain
  for (int p = 0; p < kPorts; p++) {
    if (imm_count_[p] > 0 && !imm_blocked[p] && unit(rng_) < imm_drain_rate) imm_count_[p]--;
  }

  t.clk = 1;
  t.eval();
  if (Verilated::threadContextp()->gotError()) {
    // A failed assertion ends the run here, so its report is the last one
    check(false, "an assertion of the bound checker failed");
    std::printf("intake: %d passed, %d failed\n", passed, failed);
    std::exit(1);
  }
  if (!rst_n_) model_reset();
  rst_prev_ = rst_n_;
  cycle_++;
}

// Ray builders
Ray plain_ray(Bench& b, std::mt19937& rng, int port, int ctx) {
  Ray r;
  std::uniform_real_distribution<float> pos(-100.0f, 100.0f);
  for (int i = 0; i < 3; i++) r.beat0[i] = fbits(pos(rng));
  for (int i = 3; i < 6; i++) r.beat0[i] = fbits(pos(rng));
  r.beat0[3] = fbits(1.0f);
  r.beat0[6] = fbits(0.0f);
  r.beat0[7] = fbits(1000.0f);
  r.tag = b.next_tag();
  r.ctx = ctx;
  r.flags = static_cast<int>(rng() % 0x80) & ~JRT_RAY_FORCE_NON_OPAQUE;
  r.mask = static_cast<int>(rng() & 0xFF);
  r.port = port;
  return r;
}

const uint32_t kSpecialWords[] = {
    0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u, 0xFFC00001u, 0x7F800001u,
    0x00000001u, 0x80000001u, 0x007FFFFFu, 0x00800000u, 0x0D800000u, 0x0D7FFFFFu, 0x8D800000u,
    0x8D7FFFFFu, 0x3F800000u, 0xBF800000u, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x40000000u,
};

Ray random_ray(Bench& b, std::mt19937& rng, int ctx) {
  Ray r = plain_ray(b, rng, static_cast<int>(rng() % kPorts), ctx);
  int kind = static_cast<int>(rng() % 10);
  if (kind < 7) {
    // valid, with random direction and range
    std::uniform_real_distribution<float> pos(-10.0f, 10.0f);
    for (int i = 3; i < 6; i++) r.beat0[i] = fbits(pos(rng));
    r.beat0[3] = fbits(0.5f);
    r.beat0[6] = fbits(std::fabs(pos(rng)));
    r.beat0[7] = fbits(std::fabs(pos(rng)) + 10.0f);
  } else {
    // a special word in one field
    int field = static_cast<int>(rng() % 8);
    r.beat0[field] = kSpecialWords[rng() % (sizeof kSpecialWords / sizeof kSpecialWords[0])];
    if (rng() % 4 == 0) r.flags = static_cast<int>(rng() & 0xFF);
  }
  return r;
}

// Validity rules, one ray per case, on a running and a disabled context
void test_validity(Bench& b) {
  std::mt19937& rng = b.rng_;
  b.cfg_.state[0] = JRT_STATE_RUNNING;
  b.cfg_.state[1] = JRT_STATE_DISABLED;
  for (int i = 0; i < 8; i++) b.step();
  b.free_rate = 1.0;
  b.clear_counts();

  std::vector<Ray> cases;
  auto add = [&](int field, uint32_t word, int flags) {
    for (int ctx = 0; ctx < 2; ctx++) {
      Ray r = plain_ray(b, rng, static_cast<int>(rng() % kPorts), ctx);
      if (field >= 0) r.beat0[field] = word;
      if (flags >= 0) r.flags = flags;
      cases.push_back(r);
    }
  };
  // every field against every special word
  for (int field = 0; field < 8; field++) {
    for (uint32_t word : kSpecialWords) add(field, word, -1);
  }
  // range order
  Ray base = plain_ray(b, rng, 0, 0);
  (void)base;
  const uint32_t pairs[][2] = {
      {0x3F800000u, 0x3F000000u}, {0x3F800000u, 0x3F800000u}, {0x00000000u, 0x80000000u},
      {0x80000000u, 0x00000000u}, {0x00000000u, 0xBF800000u}, {0x7F800000u, 0x7F800000u},
      {0x7F800000u, 0x7F7FFFFFu}, {0x00000001u, 0x00000000u}, {0x00000000u, 0x00000001u},
      {0x80000000u, 0x80000000u}, {0x00000000u, 0x7F800000u}, {0x3F800001u, 0x3F800000u},
  };
  for (auto& pr : pairs) {
    for (int ctx = 0; ctx < 2; ctx++) {
      Ray r = plain_ray(b, rng, static_cast<int>(rng() % kPorts), ctx);
      r.beat0[6] = pr[0];
      r.beat0[7] = pr[1];
      cases.push_back(r);
    }
  }
  // direction magnitude around 2^-100 on each axis
  const uint32_t tiny[] = {0x0D800000u, 0x0D7FFFFFu, 0x8D800000u, 0x8D7FFFFFu, 0x00000000u,
                           0x80000000u, 0x00400000u};
  for (uint32_t x : tiny) {
    for (uint32_t y : tiny) {
      for (uint32_t z : tiny) {
        Ray r = plain_ray(b, rng, static_cast<int>(rng() % kPorts), static_cast<int>(rng() % 2));
        r.beat0[3] = x;
        r.beat0[4] = y;
        r.beat0[5] = z;
        cases.push_back(r);
      }
    }
  }
  // flags
  for (int flags = 0; flags < 256; flags++) add(-1, 0, flags);

  int expected_invalid = 0;
  for (const Ray& r : cases) {
    if (spec_invalid(r)) expected_invalid++;
    b.send(r);
  }
  b.run_until_idle();
  b.check(b.status_count[JRT_ST_INVALID] == expected_invalid,
          "validity: " + std::to_string(expected_invalid) + " INVALID expected, got " +
              std::to_string(b.status_count[JRT_ST_INVALID]));
  b.free_all();
}

// Every state other than RUNNING rejects
void test_states(Bench& b) {
  std::mt19937& rng = b.rng_;
  const int states[] = {JRT_STATE_DISABLED, JRT_STATE_RUNNING, JRT_STATE_DRAINING,
                        JRT_STATE_RESETTING, JRT_STATE_ERROR};
  for (int c = 0; c < 5; c++) b.cfg_.state[c] = states[c];
  for (int i = 0; i < 8; i++) b.step();
  b.clear_counts();
  for (int i = 0; i < 50; i++) {
    for (int c = 0; c < 5; c++) b.send(plain_ray(b, rng, static_cast<int>(rng() % kPorts), c));
  }
  b.run_until_idle();
  b.check(b.status_count[JRT_ST_REJECTED] == 200 && b.admitted == 50,
          "states: expected 200 REJECTED and 50 admitted, got " +
              std::to_string(b.status_count[JRT_ST_REJECTED]) + " and " + std::to_string(b.admitted));
  b.free_all();
  for (int c = 0; c < kContexts; c++) b.cfg_.state[c] = JRT_STATE_DISABLED;
}

// Sends n rays of one context spread over the ports and waits for them
void burst(Bench& b, int ctx, int n) {
  for (int i = 0; i < n; i++) b.send(plain_ray(b, b.rng_, i % kPorts, ctx));
  b.run_until_idle();
}

void settle(Bench& b) {
  for (int i = 0; i < 8; i++) b.step();
  b.clear_counts();
}

void expect_admitted(Bench& b, const char* name, int expected) {
  b.check(b.admitted == expected, std::string(name) + ": expected " + std::to_string(expected) +
                                      " admitted, got " + std::to_string(b.admitted));
}

void quota_reset(Bench& b) {
  b.free_all();
  for (int c = 0; c < kContexts; c++) {
    b.cfg_.state[c] = JRT_STATE_DISABLED;
    b.cfg_.weight[c] = 1;
    b.cfg_.min[c] = 0;
    b.cfg_.max[c] = 256;
  }
  b.free_rate = 0.0;
  settle(b);
}

// Admission at each quota boundary
void test_quotas(Bench& b) {
  quota_reset(b);

  // Maximum slots
  b.cfg_.state[1] = JRT_STATE_RUNNING;
  b.cfg_.max[1] = 5;
  settle(b);
  burst(b, 1, 9);
  expect_admitted(b, "max 5", 5);
  b.cfg_.max[1] = 7;
  settle(b);
  burst(b, 1, 4);
  expect_admitted(b, "max raised to 7", 2);
  b.cfg_.max[1] = 3;
  settle(b);
  burst(b, 1, 2);
  expect_admitted(b, "max lowered below use", 0);
  quota_reset(b);

  // Reservations for another running context's minimum
  b.cfg_.state[1] = JRT_STATE_RUNNING;
  b.cfg_.state[2] = JRT_STATE_RUNNING;
  b.cfg_.weight[1] = 1;
  b.cfg_.weight[2] = 15;
  b.cfg_.min[1] = 100;
  settle(b);
  burst(b, 2, 200);
  expect_admitted(b, "reserved 100 for context 1", 156);
  settle(b);
  burst(b, 1, 120);
  expect_admitted(b, "context 1 up to its minimum", 100);
  quota_reset(b);

  // A reservation of a context that is not running does not count
  b.cfg_.state[2] = JRT_STATE_RUNNING;
  b.cfg_.state[1] = JRT_STATE_DRAINING;
  b.cfg_.min[1] = 100;
  settle(b);
  burst(b, 2, 260);
  expect_admitted(b, "reservation of a draining context", 256);
  quota_reset(b);

  // Weight share, W = 4
  b.cfg_.state[1] = JRT_STATE_RUNNING;
  b.cfg_.state[2] = JRT_STATE_RUNNING;
  b.cfg_.weight[1] = 1;
  b.cfg_.weight[2] = 3;
  settle(b);
  burst(b, 1, 100);
  expect_admitted(b, "weight share 1 of 4", 64);
  settle(b);
  burst(b, 2, 250);
  expect_admitted(b, "weight share 3 of 4", 192);
  b.cfg_.min[1] = 80;
  settle(b);
  burst(b, 1, 30);
  expect_admitted(b, "minimum above the weight share", 0);
  quota_reset(b);
  b.cfg_.state[1] = JRT_STATE_RUNNING;
  b.cfg_.state[2] = JRT_STATE_RUNNING;
  b.cfg_.weight[1] = 1;
  b.cfg_.weight[2] = 3;
  b.cfg_.min[1] = 80;
  settle(b);
  burst(b, 1, 100);
  expect_admitted(b, "minimum 80 above a share of 64", 80);
  quota_reset(b);

  // Weight share with odd weights, W = 7 + 5 + 2
  b.cfg_.state[3] = JRT_STATE_RUNNING;
  b.cfg_.state[4] = JRT_STATE_RUNNING;
  b.cfg_.state[5] = JRT_STATE_RUNNING;
  b.cfg_.weight[3] = 7;
  b.cfg_.weight[4] = 5;
  b.cfg_.weight[5] = 2;
  settle(b);
  burst(b, 3, 200);
  expect_admitted(b, "weight share 7 of 14", 128);
  settle(b);
  burst(b, 5, 100);
  expect_admitted(b, "weight share 2 of 14", 37);
  quota_reset(b);

  // All 256 slots in use gives RETRY, even below the minimum
  b.cfg_.state[4] = JRT_STATE_RUNNING;
  b.cfg_.min[3] = 10;
  settle(b);
  burst(b, 4, 270);
  expect_admitted(b, "all slots", 256);
  b.cfg_.state[3] = JRT_STATE_RUNNING;
  settle(b);
  burst(b, 3, 5);
  expect_admitted(b, "no free slot below the minimum", 0);
  b.check(b.status_count[JRT_ST_RETRY] == 5, "no free slot gives RETRY");
  quota_reset(b);
}

// Frees and admissions meeting at the reservation boundary
void test_reserve_churn(Bench& b) {
  quota_reset(b);
  b.cfg_.state[1] = JRT_STATE_RUNNING;
  b.cfg_.state[2] = JRT_STATE_RUNNING;
  b.cfg_.weight[1] = 1;
  b.cfg_.weight[2] = 15;
  b.cfg_.min[1] = 100;
  b.cfg_.max[1] = 104;
  settle(b);
  b.cfg_.state[3] = JRT_STATE_RUNNING;
  b.cfg_.weight[3] = 15;
  settle(b);
  const int port_ctx[kPorts] = {1, 2, 3, 2};
  for (int i = 0; i < 2000; i++) b.send(plain_ray(b, b.rng_, i % kPorts, port_ctx[i % kPorts]));
  for (int i = 0; i < 300; i++) b.step();
  b.free_rate = 0.1;
  b.free_after = 2;
  b.run_until_idle();
  b.check(b.admitted > 200 && b.status_count[JRT_ST_RETRY] > 200,
          "reserve churn: " + std::to_string(b.admitted) + " admitted, " +
              std::to_string(b.status_count[JRT_ST_RETRY]) + " retried");
  quota_reset(b);
}

// One decision per cycle, ports in turn
void test_round_robin(Bench& b) {
  quota_reset(b);
  b.cfg_.state[0] = JRT_STATE_RUNNING;
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 20;
  for (int i = 0; i < 2000; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 0));
  long start = b.cycle();
  b.run_until_idle();
  long cycles = b.cycle() - start;
  // While every port has rays waiting, any four decisions in a row cover four ports
  int repeats = 0;
  for (size_t i = 0; i + 4 <= 1800 && i + 4 <= b.decision_ports.size(); i++) {
    int seen = 0;
    for (size_t k = i; k < i + 4; k++) seen |= 1 << b.decision_ports[k];
    if (seen != 0xF) repeats++;
  }
  b.check(b.decision_ports.size() == 2000 && repeats == 0,
          "round robin: " + std::to_string(repeats) + " windows of four decisions missed a port");
  b.check(cycles < 2100, "round robin: 2000 rays took " + std::to_string(cycles) + " cycles");
  b.check(b.admitted == 2000, "round robin: every ray admitted");
  quota_reset(b);
}

// The REQ write stalls: at most four admissions wait, and nothing is lost
void test_adm_backpressure(Bench& b) {
  quota_reset(b);
  b.cfg_.state[0] = JRT_STATE_RUNNING;
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 5;
  for (int i = 0; i < 400; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 0));
  b.adm_ready_rate = 0.0;
  for (int i = 0; i < 200; i++) b.step();
  b.check(b.admitted_seen <= 4, "admissions decided while the REQ write stalled: " +
                                    std::to_string(b.admitted_seen));
  b.adm_ready_rate = 0.2;
  for (int i = 0; i < 500; i++) b.step();
  b.adm_ready_rate = 1.0;
  b.run_until_idle();
  b.check(b.admitted == 400, "REQ write stall: " + std::to_string(b.admitted) + " of 400 admitted");
  quota_reset(b);
}

// A port whose immediate queue is full stops alone
void test_blocked_port(Bench& b) {
  quota_reset(b);
  b.cfg_.state[0] = JRT_STATE_RUNNING;
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 10;
  b.imm_blocked[2] = true;
  for (int i = 0; i < 400; i++) {
    int port = i % kPorts;
    b.send(plain_ray(b, b.rng_, port, port == 2 ? 1 : 0));
  }
  for (int i = 0; i < 600; i++) b.step();
  int others = b.decisions_by_port[0] + b.decisions_by_port[1] + b.decisions_by_port[3];
  b.check(others == 300, "blocked port: other ports decided " + std::to_string(others) + " of 300");
  int stuck = b.decisions_by_port[2];
  b.check(stuck > 0 && stuck <= kImmDepth,
          "blocked port: port 2 decided " + std::to_string(stuck) + " with a queue of 8");
  int before = b.ready_seen(2);
  for (int i = 0; i < 50; i++) b.step();
  b.check(b.ready_seen(2) == before && b.decisions_by_port[2] == stuck,
          "blocked port: port 2 still takes beats or decides rays");
  b.imm_blocked[2] = false;
  b.run_until_idle();
  b.check(b.decisions_by_port[2] == 100, "blocked port: port 2 finishes once drained");
  quota_reset(b);
}

void random_config(Bench& b) {
  std::mt19937& rng = b.rng_;
  int c = static_cast<int>(rng() % kContexts);
  int what = static_cast<int>(rng() % 4);
  if (what == 0) {
    b.cfg_.state[c] = (rng() % 3 == 0) ? static_cast<int>(rng() % 5) : JRT_STATE_RUNNING;
  } else if (what == 1) {
    b.cfg_.weight[c] = 1 + static_cast<int>(rng() % 15);
  } else {
    int sum = 0;
    for (int k = 0; k < kContexts; k++) sum += (k == c) ? 0 : b.cfg_.min[k];
    int mx = 1 + static_cast<int>(rng() % 256);
    int mn = static_cast<int>(rng() % (mx + 1));
    if (rng() % 2) mn = std::min(mn, 40);
    if (sum + mn > 256) mn = 256 - sum;
    b.cfg_.min[c] = mn;
    b.cfg_.max[c] = mx;
  }
}

// Random traffic, configuration changes and frees, with resets in mid-traffic
void test_random(Bench& b, int cycles) {
  quota_reset(b);
  std::mt19937& rng = b.rng_;
  for (int c = 0; c < 6; c++) {
    b.cfg_.state[c] = JRT_STATE_RUNNING;
    b.cfg_.weight[c] = 1 + c;
    b.cfg_.min[c] = 10 * c;
    b.cfg_.max[c] = 40 + 30 * c;
  }
  b.free_rate = 0.6;
  b.free_after = 30;
  b.setup_ready_rate = 0.7;
  b.adm_ready_rate = 0.6;
  b.imm_drain_rate = 0.5;
  b.valid_rate = 0.8;
  int resets = 0;
  for (int i = 0; i < cycles; i++) {
    if (rng() % 3 == 0) b.send(random_ray(b, rng, static_cast<int>(rng() % 8)));
    if (rng() % 40 == 0) random_config(b);
    if (i % 5000 == 2500) {
      // Global reset in mid-traffic, then a ray in the first cycle after it
      b.reset(1 + static_cast<int>(rng() % 4));
      b.step();  // reset released in this cycle
      for (int p = 0; p < kPorts; p++) b.send(plain_ray(b, rng, p, 0));
      double saved = b.valid_rate;
      b.valid_rate = 1.0;
      b.expect_ready_now = true;
      b.step();
      b.valid_rate = saved;
      resets++;
    }
    b.step();
  }
  b.free_rate = 1.0;
  b.run_until_idle();
  b.check(resets > 0, "random: no reset was applied");
  b.setup_ready_rate = 1.0;
  b.adm_ready_rate = 1.0;
  b.imm_drain_rate = 1.0;
  b.valid_rate = 1.0;
  quota_reset(b);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // A failing assertion is reported and counted rather than stopping the run
  Verilated::fatalOnError(false);
  int seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::atoi(argv[i] + 6);
  }
  Bench b(seed);
  b.reset(5);
  b.step();
  b.expect_ready_now = true;
  b.step();

  test_validity(b);
  test_states(b);
  test_quotas(b);
  test_reserve_churn(b);
  test_round_robin(b);
  test_blocked_port(b);
  test_adm_backpressure(b);
  test_random(b, 60000);

  b.check(!Verilated::threadContextp()->gotError(), "an assertion of the bound checker failed");
  std::printf("intake: %d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
