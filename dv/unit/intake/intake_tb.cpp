// Unit test of jrt_intake against the admission, pacing and validity rules of the specification
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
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
constexpr int kLimitLag = 130;   // oldest configuration a weighted slot limit may come from
constexpr int kSlotShare = 224;
constexpr int kSetupShare = 16;
constexpr int kTotalFree = kSlots - kSlotShare;  // free slots while 224 are held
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
  int tries;   // sends so far, for rays sent again after RETRY
  long taken;  // cycle in which beat 1 was taken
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

// The slots that the share rule divides among the contexts of the weight sum,
// 225 less those with a nonzero weight
int shared_slots(int weighted) { return kSlotShare + 1 - weighted; }

// Weighted slot limit: the slots a context reaches under held * W < S * w,
// with `weighted` contexts of nonzero weight in W
int slot_limit(int weight, int total, int weighted) {
  if (total == 0) return 0;
  return (shared_slots(weighted) * weight + total - 1) / total;
}

// Counts as the admission rules see them at the start of a cycle
struct Counts {
  int held[kContexts];
  int setup[kContexts];   // setup list and instance path
  int listed[kContexts];  // commit's divide list
  int credit[kContexts];
  int free;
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
    model_reset();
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
  bool room_off = false;  // res_room low on every port
  double valid_rate = 1.0;
  double free_rate = 0.0;
  int free_after = 0;          // cycles an admitted slot is held at least
  double issue_rate = 1.0;     // setup issues per cycle while a list has rays
  uint32_t issue_mask = 0xFFFF;  // contexts whose setup lists are issued
  int resend_limit = 0;        // sends of a ray refused with RETRY
  bool issue_weighted = false;   // lists issued in proportion to weight
  uint32_t free_mask = 0xFFFF;   // contexts whose slots are released
  int free_only = -1;            // the one slot to release, when set
  double inst_rate = 0.0;        // issued rays entering the instance path per cycle
  double inst_leave_rate = 0.0;  // rays leaving it per cycle, by object setup or exit
  double list_rate = 0.0;        // issued rays joining commit's divide list per cycle
  double list_leave_rate = 0.0;  // list heads taking a job entry per cycle

  // Per-cycle check of one context's slots against its weighted limit and of
  // the total against 224
  bool watch = false;
  int watch_ctx = 0;
  int watch_max_held = 0;
  int watch_max_total = 0;

  // Outcome counts since the last clear
  int admitted = 0;
  int admitted_seen = 0;  // admissions decided, named or not
  int status_count[16] = {};
  int decisions_by_port[kPorts] = {};
  int admitted_by_ctx[kContexts] = {};
  long decisions = 0;
  long issues = 0;
  long issue_misses = 0;  // issue turns with every allowed list empty
  long max_wait = 0;      // beat 1 to decision, over rays decided since the clear
  int max_lanes = 0;      // most immediate results in one cycle
  long lanes_with_admission = 0;  // cycles with three refusals and an admission under way
  long four_lanes_by_admission = 0;  // four refusals while an admission waits for its REQ write
  std::vector<int> admitted_ctx;  // contexts in admission order

  void clear_counts() {
    admitted = 0;
    admitted_seen = 0;
    decisions = 0;
    issues = 0;
    issue_misses = 0;
    max_wait = 0;
    max_lanes = 0;
    lanes_with_admission = 0;
    four_lanes_by_admission = 0;
    admitted_ctx.clear();
    for (int& n : status_count) n = 0;
    for (int& n : decisions_by_port) n = 0;
    for (int& n : admitted_by_ctx) n = 0;
  }

  uint32_t next_tag() { return tag_counter_++; }

  void send(const Ray& r) { port_queue_[r.port].push_back(r); }

  bool idle() const {
    for (int p = 0; p < kPorts; p++) {
      if (!port_queue_[p].empty() || !in_flight_[p].empty()) return false;
    }
    return true;
  }

  // Issues every setup list and frees every slot
  void free_all() {
    double saved_rate = issue_rate;
    uint32_t saved_mask = issue_mask;
    issue_rate = 1.0;
    issue_mask = 0xFFFF;
    free_rate = 1.0;
    free_after = 0;
    int n = 0;
    while ((!obs_slots_.empty() || !decisions_.empty()) && n < 100000) {
      step();
      n++;
    }
    for (int i = 0; i < 8; i++) step();
    issue_rate = saved_rate;
    issue_mask = saved_mask;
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
  int held(int c) const { return now_.held[c]; }
  // The count of the setup share rule
  int setup_count(int c) const { return now_.setup[c] + now_.listed[c]; }
  int weight_sum_at(long k) const {
    auto it = weight_sum_.find(k);
    return it == weight_sum_.end() ? 0 : it->second;
  }
  int weighted_at(long k) const {
    auto it = weighted_.find(k);
    return it == weighted_.end() ? 0 : it->second;
  }

  // Slots held by a context whose rays have left the setup list
  std::vector<int> issued_slots_of(int c) const {
    std::vector<int> list;
    for (auto& kv : obs_slots_) {
      if (kv.second == c && issued_slots_.count(kv.first)) list.push_back(kv.first);
    }
    return list;
  }

  // Instance path and divide list events for the next cycle, with up to two
  // joins in a cycle on the two join lanes
  enum PathEvent { kEnter, kExit, kObject, kJoin, kTake };
  void path_event(PathEvent kind, int slot) { path_next_.push_back({kind, slot}); }

  // The cycle right after reset ends: every port must take a beat
  bool expect_ready_now = false;

 private:
  // One decision, in the order seen. Admissions are seen when the free slot
  // count drops and are named when they leave the admission queue.
  struct Decision {
    long k;  // cycle in which it was seen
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
  long reset_end_ = 0;
  uint32_t tag_counter_ = 1;

  std::deque<Ray> port_queue_[kPorts];   // rays not yet fully sent
  int beat_[kPorts] = {};
  std::deque<uint32_t> in_flight_[kPorts];  // sent, awaiting a decision, per port in order
  std::map<uint32_t, Ray> rays_;

  std::map<long, Config> history_;  // configuration by cycle
  std::deque<Decision> decisions_;

  // Model counts by cycle, from observed admissions, releases and issues
  Counts now_{};
  std::map<long, Counts> snapshots_;
  std::map<int, long> held_since_;   // slot -> cycle admitted
  std::map<int, int> obs_slots_;     // slot -> context
  std::set<int> issued_slots_;       // slots whose ray left its setup list
  std::deque<int> setup_list_[kContexts];
  int issue_next_ = 0;
  int issue_turn_ = 0;
  int prev_admit_ctx_ = -1;    // admission seen in the previous cycle
  int last_issue_ctx_ = -1;    // issue driven in the previous cycle

  // Previous cycle's occupancy outputs and free
  int prev_free_slots_ = kSlots;
  int prev_held_[kContexts] = {};
  int prev_free_ctx_ = -1;
  bool prev_free_on_path_ = false;
  bool prev_free_on_list_ = false;

  // Effective weights for the next cycle and the weight sum of each cycle
  int effective_[kContexts] = {};
  std::map<long, int> weight_sum_;
  std::map<long, int> weighted_;  // contexts of nonzero weight in the sum

  // Instance path: slots on it, events to drive, events driven by cycle
  struct PathDriven {
    long k;
    PathEvent kind;
    int slot;
    int ctx;
  };
  std::set<int> path_slots_;
  std::set<int> list_slots_;
  std::map<int, long> path_changed_;  // slot -> cycle of its last event
  std::deque<std::pair<PathEvent, int>> path_next_;
  std::deque<PathDriven> path_driven_;

  std::deque<std::pair<int, int>> setup_expected_;
  int imm_count_[kPorts] = {};
  int ready_seen_[kPorts] = {};

  void model_reset();
  const Config& config_at(long k) const;
  int least_limit(int c, long k) const;
  void check_admission(long k, int ctx);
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
    prev_held_[c] = 0;
    setup_list_[c].clear();
  }
  now_ = Counts{};
  now_.free = kSlots;
  for (int& w : effective_) w = 0;
  path_slots_.clear();
  list_slots_.clear();
  path_changed_.clear();
  path_next_.clear();
  path_driven_.clear();
  snapshots_.clear();
  prev_free_slots_ = kSlots;
  prev_free_ctx_ = -1;
  prev_admit_ctx_ = -1;
  last_issue_ctx_ = -1;
  obs_slots_.clear();
  held_since_.clear();
  issued_slots_.clear();
  setup_expected_.clear();
  decisions_.clear();
  rays_.clear();
  reset_end_ = cycle_ + 1;
}

const Config& Bench::config_at(long k) const {
  auto it = history_.upper_bound(k);
  if (it != history_.begin()) --it;
  return it->second;
}

// The weighted limit is refreshed in turn for every context, so a decision may
// use one computed from any configuration of the last 130 cycles. The model
// takes the smallest, which gives the smallest reservation.
int Bench::least_limit(int c, long k) const {
  if (k - kLimitLag <= reset_end_) return 0;
  int least = kSlots;
  for (long t = k - kLimitLag; t <= k; t++) {
    least = std::min(least, slot_limit(config_at(t - 1).weight[c], weight_sum_at(t), weighted_at(t)));
  }
  return least;
}

// An admission seen in cycle k was decided in stage 2 in cycle k - 1 on the
// counts at the start of cycle k - 2, as if the admission seen in cycle k - 1
// came first, on the configuration of cycle k - 4 and on the weight sum of
// cycle k - 3.
void Bench::check_admission(long k, int c) {
  auto snap = snapshots_.find(k - 2);
  if (snap == snapshots_.end()) {
    check(false, "no counts for the admission of context " + std::to_string(c));
    return;
  }
  Counts n = snap->second;
  const Config& cfg = config_at(k - kConfigLag);
  int total = weight_sum_at(k - 3);
  if (prev_admit_ctx_ >= 0) {
    int x = prev_admit_ctx_;
    if (n.setup[x] != 0) n.credit[x] -= total;
    n.held[x]++;
    n.setup[x]++;
    n.free--;
  }
  long reserved = 0;
  for (int other = 0; other < kContexts; other++) {
    if (other == c || cfg.state[other] != JRT_STATE_RUNNING) continue;
    int floor = std::min(cfg.min[other], least_limit(other, k - kConfigLag));
    reserved += std::max(0, floor - n.held[other]);
  }
  bool running = cfg.state[c] == JRT_STATE_RUNNING;
  bool below_max = n.held[c] < cfg.max[c];
  bool slots = n.free - kTotalFree > reserved;
  bool share = static_cast<long>(n.held[c]) * total <
               static_cast<long>(shared_slots(weighted_at(k - 3))) * cfg.weight[c];
  const int counted = n.setup[c] + n.listed[c];
  bool setup = counted == 0 ||
               static_cast<long>(counted) * total < static_cast<long>(kSetupShare) * cfg.weight[c];
  bool credit = n.setup[c] == 0 || n.credit[c] >= total;
  char text[300];
  std::snprintf(text, sizeof text,
                "admission of context %d: running %d held %d max %d free %d reserved %ld W %d w %d "
                "setup %d listed %d credit %d after %d",
                c, running, n.held[c], cfg.max[c], n.free, reserved, total, cfg.weight[c], n.setup[c],
                n.listed[c], n.credit[c], prev_admit_ctx_);
  check(running && below_max && slots && share && setup && credit, text);
}

void Bench::process_decisions() {
  while (!decisions_.empty() && decisions_.front().known) {
    decide(decisions_.front());
    decisions_.pop_front();
  }
  long keep = cycle_ - kLimitLag - kConfigLag - 16;
  while (history_.size() > 1 && std::next(history_.begin())->first < keep) history_.erase(history_.begin());
  while (!weight_sum_.empty() && weight_sum_.begin()->first < keep) weight_sum_.erase(weight_sum_.begin());
  while (!weighted_.empty() && weighted_.begin()->first < keep) weighted_.erase(weighted_.begin());
  while (!snapshots_.empty() && snapshots_.begin()->first < cycle_ - 8) snapshots_.erase(snapshots_.begin());
}

void Bench::decide(const Decision& d) {
  auto it = rays_.find(d.tag);
  if (it == rays_.end()) {
    check(false, "decision for unknown tag " + std::to_string(d.tag));
    return;
  }
  Ray r = it->second;
  rays_.erase(it);
  std::deque<uint32_t>& order = in_flight_[r.port];
  check(!order.empty() && order.front() == d.tag,
        "port " + std::to_string(r.port) + " decided tag " + std::to_string(d.tag) + " out of order");
  if (!order.empty() && order.front() == d.tag) order.pop_front();
  max_wait = std::max(max_wait, d.k - r.taken);

  int c = r.ctx;
  if (d.admit) {
    check(d.ctx_seen == c, "held count of context " + std::to_string(d.ctx_seen) +
                               " rose for a ray of context " + std::to_string(c));
    check(!spec_invalid(r), "INVALID ray admitted, tag " + std::to_string(d.tag));
  } else {
    // A port refuses in cycle k - 1 on the state of cycle k - 3
    const Config& cfg = config_at(d.k - 3);
    int expect = spec_invalid(r) ? static_cast<int>(JRT_ST_INVALID)
                 : cfg.state[c] != JRT_STATE_RUNNING ? static_cast<int>(JRT_ST_REJECTED)
                                                     : static_cast<int>(JRT_ST_RETRY);
    char text[200];
    std::snprintf(text, sizeof text, "tag %u port %d ctx %d state %d: expected status %d got %d", d.tag,
                  r.port, c, cfg.state[c], expect, d.status);
    check(expect == d.status, text);
    if (d.status == static_cast<int>(JRT_ST_RETRY) && r.tries + 1 < resend_limit) {
      Ray again = r;
      again.tag = next_tag();
      again.tries = r.tries + 1;
      send(again);
    }
  }

  decisions++;
  decisions_by_port[r.port]++;
  if (d.admit) {
    admitted++;
    admitted_by_ctx[c]++;
    admitted_ctx.push_back(c);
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
  t.port_hold = !rst_n_;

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

  bool live = rst_n_ && rst_prev_;

  // Slot release, only of a slot whose ray has left its setup list
  t.s_free_valid = 0;
  int free_slot = -1;
  if (live && !obs_slots_.empty() && unit(rng_) < free_rate) {
    std::vector<int> candidates;
    for (auto& kv : obs_slots_) {
      auto changed = path_changed_.find(kv.first);
      bool settled = changed == path_changed_.end() || cycle_ - changed->second > 3;
      if (cycle_ - held_since_[kv.first] > free_after && issued_slots_.count(kv.first) &&
          ((free_mask >> kv.second) & 1) && settled && (free_only < 0 || kv.first == free_only)) {
        candidates.push_back(kv.first);
      }
    }
    if (!candidates.empty()) {
      free_slot = candidates[rng_() % candidates.size()];
      t.s_free_valid = 1;
      t.s_free_slot = free_slot;
    }
  }

  // Setup issue, lists taken in turn
  t.s_issue_valid = 0;
  int issue_ctx = -1;
  if (live && unit(rng_) < issue_rate) {
    // Lists taken in turn, or in weighted turns of weight issues each
    for (int i = 0; i < kContexts; i++) {
      int c = (issue_next_ + i) % kContexts;
      if (!setup_list_[c].empty() && ((issue_mask >> c) & 1)) {
        issue_ctx = c;
        break;
      }
    }
    if (issue_ctx < 0) issue_misses++;
    if (issue_ctx >= 0) {
      issue_turn_ = (issue_ctx == issue_next_) ? issue_turn_ + 1 : 1;
      if (!issue_weighted || issue_turn_ >= cfg_.weight[issue_ctx]) {
        issue_next_ = (issue_ctx + 1) % kContexts;
        issue_turn_ = 0;
      } else {
        issue_next_ = issue_ctx;
      }
      t.s_issue_valid = 1;
      t.s_issue_ctx = issue_ctx;
      issued_slots_.insert(setup_list_[issue_ctx].front());
      setup_list_[issue_ctx].pop_front();
      issues++;
    }
  }
  t.s_world_valid = t.s_issue_valid;

  // Instance path events, directed or random, on issued slots
  if (live) {
    if (unit(rng_) < inst_rate) {
      std::vector<int> off_path;
      for (auto& kv : obs_slots_) {
        if (issued_slots_.count(kv.first) && !path_slots_.count(kv.first) && !list_slots_.count(kv.first) &&
            kv.first != free_slot) {
          off_path.push_back(kv.first);
        }
      }
      if (!off_path.empty()) path_next_.push_back({kEnter, off_path[rng_() % off_path.size()]});
    }
    if (unit(rng_) < inst_leave_rate && !path_slots_.empty()) {
      auto it = path_slots_.begin();
      std::advance(it, rng_() % path_slots_.size());
      if (*it != free_slot) path_next_.push_back({rng_() % 2 ? kExit : kObject, *it});
    }
    if (unit(rng_) < list_rate) {
      std::vector<int> off_list;
      for (auto& kv : obs_slots_) {
        if (issued_slots_.count(kv.first) && !path_slots_.count(kv.first) && !list_slots_.count(kv.first) &&
            kv.first != free_slot) {
          off_list.push_back(kv.first);
        }
      }
      if (!off_list.empty()) path_next_.push_back({kJoin, off_list[rng_() % off_list.size()]});
    }
    if (unit(rng_) < list_leave_rate && !list_slots_.empty()) {
      auto it = list_slots_.begin();
      std::advance(it, rng_() % list_slots_.size());
      if (*it != free_slot) path_next_.push_back({kTake, *it});
    }
  }
  t.s_inst_enter_valid = 0;
  t.s_inst_exit_valid = 0;
  t.s_obj_issue_valid = 0;
  t.s_list_join_valid = 0;
  t.s_list_join_slot = 0;
  t.s_list_take_valid = 0;
  bool kind_used[5] = {false, false, false, false, false};
  int joins_used = 0;
  std::set<int> slot_used;
  for (auto it = path_next_.begin(); it != path_next_.end();) {
    PathEvent kind = it->first;
    int slot = it->second;
    bool known = obs_slots_.count(slot) != 0 && slot != free_slot;
    bool listed = kind == kJoin || kind == kTake;
    bool on = listed ? list_slots_.count(slot) != 0 : path_slots_.count(slot) != 0;
    bool entering = kind == kEnter || kind == kJoin;
    bool full = kind == kJoin ? joins_used == 2 : kind_used[kind];
    // A ray is never on the instance path and the divide list at once
    bool elsewhere = (kind == kEnter && list_slots_.count(slot)) || (kind == kJoin && path_slots_.count(slot));
    if (!live || full || slot_used.count(slot) || !known || entering == on || elsewhere) {
      // One event of each kind and one of each slot per cycle, and only a
      // change of the slot's state
      if (!live || !known || entering == on || elsewhere) {
        it = path_next_.erase(it);
      } else {
        ++it;
      }
      continue;
    }
    kind_used[kind] = true;
    slot_used.insert(slot);
    if (kind == kEnter) {
      t.s_inst_enter_valid = 1;
      t.s_inst_enter_slot = slot;
      path_slots_.insert(slot);
    } else if (kind == kExit) {
      t.s_inst_exit_valid = 1;
      t.s_inst_exit_slot = slot;
      path_slots_.erase(slot);
    } else if (kind == kJoin) {
      t.s_list_join_valid |= 1u << joins_used;
      t.s_list_join_slot |= static_cast<uint32_t>(slot) << (8 * joins_used);
      joins_used++;
      list_slots_.insert(slot);
    } else if (kind == kTake) {
      t.s_list_take_valid = 1;
      t.s_list_take_slot = slot;
      list_slots_.erase(slot);
    } else {
      t.s_obj_issue_valid = 1;
      t.s_obj_issue_slot = slot;
      path_slots_.erase(slot);
    }
    path_changed_[slot] = cycle_;
    path_driven_.push_back({cycle_, kind, slot, obs_slots_[slot]});
    it = path_next_.erase(it);
  }

  // Result side and ray buffer side
  uint32_t space = 0;
  for (int p = 0; p < kPorts; p++) {
    if (imm_count_[p] <= kImmSpace && !room_off) space |= 1u << p;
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
  if (expect_ready_now && live) {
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
      r.taken = cycle_;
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

    // Model counts for this cycle from last cycle's events
    int admit_ctx = admits == 1 ? rose : -1;
    snapshots_[cycle_ - 1] = now_;
    {
      const Config& cfg = config_at(cycle_ - 3);
      int total = weight_sum_at(cycle_ - 2);
      for (int c = 0; c < kContexts; c++) {
        bool running = cfg.state[c] == JRT_STATE_RUNNING;
        int credit = now_.credit[c];
        if (c == admit_ctx) {
          if (now_.setup[c] != 0) credit = std::max(0, credit - total);
          now_.held[c]++;
          now_.setup[c]++;
          now_.free--;
        }
        if (c == prev_free_ctx_) {
          now_.held[c]--;
          now_.free++;
          if (prev_free_on_path_) now_.setup[c]--;
          if (prev_free_on_list_) now_.listed[c]--;
        }
        if (c == last_issue_ctx_) now_.setup[c]--;
        if (last_issue_ctx_ >= 0 && running) credit += cfg.weight[c];
        now_.credit[c] = running ? std::min(credit, 4 * total) : 0;
      }
      // Instance path and divide list events count two cycles after they are driven
      while (!path_driven_.empty() && path_driven_.front().k <= cycle_ - 2) {
        const PathDriven& e = path_driven_.front();
        if (e.k == cycle_ - 2) {
          int& count = (e.kind == kJoin || e.kind == kTake) ? now_.listed[e.ctx] : now_.setup[e.ctx];
          count += (e.kind == kEnter || e.kind == kJoin) ? 1 : -1;
        }
        path_driven_.pop_front();
      }
    }
    bool match = now_.free == free_now;
    for (int c = 0; c < kContexts; c++) match = match && now_.held[c] == prev_held_[c];
    check(match, "held counts differ from the model");

    if (admit_ctx >= 0) {
      check_admission(cycle_, admit_ctx);
      decisions_.push_back(Decision{cycle_, true, false, 0, -1, 0, admit_ctx});
      admitted_seen++;
    }
    prev_admit_ctx_ = admit_ctx;

    // Immediate results, one lane per port
    int lanes = 0;
    for (int p = 0; p < kPorts; p++) {
      if (!((t.m_imm_valid >> p) & 1)) continue;
      lanes++;
      uint32_t tag = t.m_imm_tag[p];
      int status = static_cast<int>((t.m_imm_status >> (4 * p)) & 0xF);
      int ctx = static_cast<int>((t.m_imm_ctx >> (4 * p)) & 0xF);
      auto it = rays_.find(tag);
      if (it != rays_.end()) {
        check(ctx == it->second.ctx && p == it->second.port,
              "immediate result fields of tag " + std::to_string(tag));
      } else {
        check(false, "immediate result for unknown tag " + std::to_string(tag));
      }
      check(imm_count_[p] < kImmDepth, "immediate queue overflow on port " + std::to_string(p));
      imm_count_[p]++;
      decisions_.push_back(Decision{cycle_, false, true, tag, -1, status, -1});
    }
    max_lanes = std::max(max_lanes, lanes);
    if (lanes >= 3 && admits == 1) lanes_with_admission++;
    if (lanes == kPorts && t.m_adm_valid) four_lanes_by_admission++;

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
      int slot = static_cast<int>(t.m_setup_slot);
      int ctx = static_cast<int>(t.m_setup_ctx);
      bool ok = !setup_expected_.empty() && setup_expected_.front().first == slot &&
                setup_expected_.front().second == ctx;
      check(ok, "setup enqueue of slot " + std::to_string(slot));
      if (!setup_expected_.empty()) setup_expected_.pop_front();
      setup_list_[ctx].push_back(slot);
    }
  }

  // Weight sum of the slot limits and the effective weights, by the
  // specification's admission rules: a context counts while it is RUNNING or
  // holds a slot, a raised weight counts at once, and a lowered one steps
  // down by one only once the held slots fit under the step
  {
    const Config& prev = config_at(cycle_ - 1);
    int sum = 0;
    int weighted = 0;
    if (live) {
      for (int c = 0; c < kContexts; c++) {
        if (prev.state[c] == JRT_STATE_RUNNING || now_.held[c] > 0) {
          sum += effective_[c];
          if (effective_[c] > 0) weighted++;
        }
      }
    }
    weight_sum_[cycle_] = sum;
    weighted_[cycle_] = weighted;
    int older = weight_sum_at(cycle_ - 1);
    long older_shared = shared_slots(weighted_at(cycle_ - 1));
    for (int c = 0; c < kContexts; c++) {
      if (!rst_n_) {
        effective_[c] = 0;
      } else if (now_.held[c] == 0 || prev.weight[c] >= effective_[c]) {
        effective_[c] = prev.weight[c];
      } else if (static_cast<long>(now_.held[c]) * older <= older_shared * (effective_[c] - 1)) {
        effective_[c]--;
      }
    }
  }

  // Limits watched in every cycle. A count can follow weight sums of up to
  // six cycles before.
  if (watch && live && !in_reset_window) {
    int limit = 0;
    for (long k = cycle_ - 6; k <= cycle_; k++) {
      limit = std::max(limit, slot_limit(config_at(k - 1).weight[watch_ctx], weight_sum_at(k), weighted_at(k)));
    }
    int total = kSlots - now_.free;
    watch_max_held = std::max(watch_max_held, now_.held[watch_ctx]);
    watch_max_total = std::max(watch_max_total, total);
    char text[160];
    std::snprintf(text, sizeof text, "context %d holds %d slots against a limit of %d", watch_ctx,
                  now_.held[watch_ctx], limit);
    check(now_.held[watch_ctx] <= limit, text);
    check(total <= kSlotShare, "contexts hold " + std::to_string(total) + " slots in all");
  }

  // Release and issue bookkeeping
  prev_free_ctx_ = -1;
  prev_free_on_path_ = false;
  prev_free_on_list_ = false;
  if (free_slot >= 0) {
    int ctx = obs_slots_[free_slot];
    obs_slots_.erase(free_slot);
    issued_slots_.erase(free_slot);
    prev_free_ctx_ = ctx;
    prev_free_on_path_ = path_slots_.erase(free_slot) != 0;
    prev_free_on_list_ = list_slots_.erase(free_slot) != 0;
    path_changed_.erase(free_slot);
  }
  last_issue_ctx_ = issue_ctx;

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
  r.tries = 0;
  r.taken = 0;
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
  b.resend_limit = 100;
  for (int i = 0; i < 50; i++) {
    for (int c = 0; c < 5; c++) b.send(plain_ray(b, rng, static_cast<int>(rng() % kPorts), c));
  }
  b.run_until_idle();
  b.check(b.status_count[JRT_ST_REJECTED] == 200 && b.admitted == 50,
          "states: expected 200 REJECTED and 50 admitted, got " +
              std::to_string(b.status_count[JRT_ST_REJECTED]) + " and " + std::to_string(b.admitted));
  b.resend_limit = 0;
  b.free_all();
  for (int c = 0; c < kContexts; c++) b.cfg_.state[c] = JRT_STATE_DISABLED;
}

// Sends n rays of one context spread over the ports and waits for them. A ray
// refused with RETRY is sent again, as a saturated core would, so the count
// admitted is set by the slot rules and not by pacing.
void burst(Bench& b, int ctx, int n) {
  b.resend_limit = 40;
  for (int i = 0; i < n; i++) b.send(plain_ray(b, b.rng_, i % kPorts, ctx));
  b.run_until_idle();
  b.resend_limit = 0;
}

// Weighted limits are refreshed within 130 cycles of a change
void settle(Bench& b) {
  for (int i = 0; i < 150; i++) b.step();
  b.clear_counts();
}

void expect_admitted(Bench& b, const std::string& name, int expected) {
  b.check(b.admitted == expected,
          name + ": expected " + std::to_string(expected) + " admitted, got " + std::to_string(b.admitted));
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
  b.issue_rate = 1.0;
  b.issue_mask = 0xFFFF;
  settle(b);
}

void run_contexts(Bench& b, std::initializer_list<std::pair<int, int>> weights) {
  for (auto& cw : weights) {
    b.cfg_.state[cw.first] = JRT_STATE_RUNNING;
    b.cfg_.weight[cw.first] = cw.second;
  }
}

// Admission at each slot quota boundary. Setup lists are issued at once, so
// the setup list limit stays out of the way.
void test_quotas(Bench& b) {
  quota_reset(b);

  // Maximum slots
  run_contexts(b, {{1, 1}});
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

  // A lone context reaches 224 slots
  run_contexts(b, {{2, 1}});
  b.cfg_.state[1] = JRT_STATE_DRAINING;
  b.cfg_.min[1] = 100;
  settle(b);
  burst(b, 2, 240);
  expect_admitted(b, "lone context, reservation of a draining context ignored", kSlotShare);
  quota_reset(b);

  // Weight shares, W = 4 and W = 14
  run_contexts(b, {{1, 1}, {2, 3}});
  settle(b);
  burst(b, 1, 70);
  expect_admitted(b, "weight share 1 of 4", slot_limit(1, 4, 2));
  settle(b);
  burst(b, 2, 200);
  expect_admitted(b, "weight share 3 of 4", slot_limit(3, 4, 2));
  quota_reset(b);
  run_contexts(b, {{3, 7}, {4, 5}, {5, 2}});
  settle(b);
  burst(b, 3, 130);
  expect_admitted(b, "weight share 7 of 14", slot_limit(7, 14, 3));
  settle(b);
  burst(b, 5, 40);
  expect_admitted(b, "weight share 2 of 14", slot_limit(2, 14, 3));
  quota_reset(b);

  // Sixteen contexts of weight 15: held * 240 < 209 * 15 gives 14 each
  for (int c = 0; c < kContexts; c++) run_contexts(b, {{c, 15}});
  settle(b);
  burst(b, 9, 20);
  expect_admitted(b, "weight share 15 of 240", 14);
  quota_reset(b);

  // Admission stops at 224 slots held in all, even below the minimum.
  // Context 4 fills 224 slots alone, and contexts 6 and 3 joining later get
  // RETRY although 32 slots are free.
  run_contexts(b, {{4, 1}});
  settle(b);
  burst(b, 4, 230);
  expect_admitted(b, "first context alone", kSlotShare);
  run_contexts(b, {{6, 1}});
  settle(b);
  burst(b, 6, 40);
  expect_admitted(b, "second context at 224 held in all", 0);
  run_contexts(b, {{3, 1}});
  b.cfg_.min[3] = 10;
  settle(b);
  burst(b, 3, 5);
  expect_admitted(b, "224 held in all, below the minimum", 0);
  b.check(b.status_count[JRT_ST_RETRY] >= 5, "224 held in all gives RETRY");
  quota_reset(b);

  // A reservation that binds: context 1 holds 200, context 2 (minimum 5) joins,
  // and context 3 may take only the slots below 224 beyond context 2's five
  run_contexts(b, {{1, 1}});
  b.cfg_.max[1] = 200;
  settle(b);
  burst(b, 1, 230);
  run_contexts(b, {{2, 1}, {3, 1}});
  b.cfg_.min[2] = 5;
  settle(b);
  burst(b, 3, 40);
  expect_admitted(b, "slots below 224 beyond a reservation of 5", kSlotShare - 200 - 5);
  settle(b);
  burst(b, 2, 10);
  expect_admitted(b, "reserved slots for their context", 5);
  quota_reset(b);
}

// A minimum above the weighted limit is clamped to the limit, for admission
// and for the reservation
void test_min_clamp(Bench& b) {
  quota_reset(b);

  // Minimum 80 against a share of 56: the context stops at 56
  run_contexts(b, {{1, 1}, {2, 3}});
  b.cfg_.min[1] = 80;
  settle(b);
  burst(b, 1, 100);
  expect_admitted(b, "minimum 80 above a share of 56", slot_limit(1, 4, 2));
  quota_reset(b);

  // An idle context with minimum 200 and weight 1 reserves only its limit of 8
  // (W = 31), so one context of weight 15 reaches its share of 108 and the
  // other takes what is left below 224, which is its share as well
  run_contexts(b, {{1, 1}, {2, 15}, {3, 15}});
  b.cfg_.min[1] = 200;
  settle(b);
  burst(b, 2, 120);
  expect_admitted(b, "clamped reservation, first context of weight 15", slot_limit(15, 31, 3));
  settle(b);
  burst(b, 3, 120);
  expect_admitted(b, "clamped reservation, second context of weight 15",
                  std::min(slot_limit(15, 31, 3), kSlotShare - slot_limit(15, 31, 3) - slot_limit(1, 31, 3)));
  settle(b);
  burst(b, 1, 20);
  expect_admitted(b, "context with minimum 200 stops at its limit", slot_limit(1, 31, 3));
  quota_reset(b);

  // A weight change moves the clamp: weight 1 of 2 gives a limit of 112, and
  // after context 2 raises its weight to 15 the limit of context 1 is 14
  run_contexts(b, {{1, 1}, {2, 1}});
  b.cfg_.min[1] = 60;
  settle(b);
  burst(b, 2, 120);
  expect_admitted(b, "share 1 of 2 with a reservation of 60 inside it", slot_limit(1, 2, 2));
  b.free_all();
  b.free_rate = 0.0;
  b.cfg_.weight[2] = 15;
  settle(b);
  burst(b, 2, 250);
  expect_admitted(b, "weight 15 of 16 with the minimum of 60 clamped to 14", slot_limit(15, 16, 2));
  quota_reset(b);
}

// Sixteen contexts at weights 1 to 15 and 15 (W = 135), each filled to its
// weighted limit, which add up to 218. One slot of the weight-1 context is
// released, a ray of context 15 is sent first and one of context 0 after it,
// and the slot must go to context 0, as context 15 is at its own limit.
void test_sixteen_limits(Bench& b) {
  quota_reset(b);
  int weights[kContexts];
  int total = 0;
  for (int c = 0; c < kContexts; c++) {
    weights[c] = std::min(15, c + 1);
    total += weights[c];
    run_contexts(b, {{c, weights[c]}});
  }
  settle(b);
  int limits = 0;
  for (int c = 0; c < kContexts; c++) {
    int limit = slot_limit(weights[c], total, kContexts);
    limits += limit;
    b.clear_counts();
    burst(b, c, limit + 4);
    expect_admitted(b, "sixteen contexts, context " + std::to_string(c) + " at its limit", limit);
  }
  for (int i = 0; i < 8; i++) b.step();
  int held = 0;
  for (int c = 0; c < kContexts; c++) held += b.held(c);
  b.check(held == limits && limits <= kSlotShare,
          "sixteen contexts hold " + std::to_string(held) + " slots against limits adding up to " +
              std::to_string(limits));

  std::vector<int> slots = b.issued_slots_of(0);
  b.free_only = slots.empty() ? -1 : slots[0];
  b.free_mask = 1u << 0;
  b.free_rate = 1.0;
  b.free_after = 0;
  int before = b.held(0);
  for (int i = 0; i < 100 && b.held(0) == before; i++) b.step();
  b.free_rate = 0.0;
  b.free_mask = 0xFFFF;
  b.free_only = -1;
  for (int i = 0; i < 6; i++) b.step();
  b.check(b.held(0) == before - 1, "sixteen contexts: " + std::to_string(before - b.held(0)) +
                                       " slots of context 0 released instead of one");
  b.clear_counts();
  b.send(plain_ray(b, b.rng_, 1, 15));
  for (int i = 0; i < 12; i++) b.step();
  b.send(plain_ray(b, b.rng_, 0, 0));
  b.run_until_idle();
  b.check(b.admitted_by_ctx[0] == 1 && b.admitted_by_ctx[15] == 0,
          "sixteen contexts: after a release of context 0, " + std::to_string(b.admitted_by_ctx[0]) +
              " admitted for context 0 and " + std::to_string(b.admitted_by_ctx[15]) + " for context 15");
  quota_reset(b);
}

// Setup list limit, setup * W < 16 * w: context 1's list is never issued while
// context 2's rays flow, so context 1 stops once its list is at the limit.
void setup_limit_case(Bench& b, int weight1, int weight2) {
  quota_reset(b);
  run_contexts(b, {{1, weight1}, {2, weight2}});
  settle(b);
  b.issue_mask = 1u << 2;
  b.resend_limit = 1000000;
  for (int i = 0; i < 30; i++) b.send(plain_ray(b, b.rng_, 2 + (i % 2), 1));
  for (int i = 0; i < 400; i++) b.send(plain_ray(b, b.rng_, i % 2, 2));
  b.free_rate = 1.0;
  b.free_after = 0;
  for (int i = 0; i < 3000; i++) b.step();
  int total = weight1 + weight2;
  int expected = std::max(1, (kSetupShare * weight1 + total - 1) / total);
  b.check(b.setup_count(1) == expected && b.admitted_by_ctx[1] == expected,
          "setup limit, weights " + std::to_string(weight1) + " and " + std::to_string(weight2) +
              ": expected " + std::to_string(expected) + " in the list, got " +
              std::to_string(b.setup_count(1)) + " after " + std::to_string(b.admitted_by_ctx[1]) +
              " admissions");
  b.check(b.admitted_by_ctx[2] > 100, "setup limit: the other context kept going, " +
                                          std::to_string(b.admitted_by_ctx[2]) + " admitted");
  b.resend_limit = 0;
  // Drop the rays still being sent
  for (int c = 0; c < kContexts; c++) b.cfg_.state[c] = JRT_STATE_DISABLED;
  b.run_until_idle();
  quota_reset(b);
}

void test_setup_limit(Bench& b) {
  setup_limit_case(b, 1, 3);   // 4
  setup_limit_case(b, 3, 1);   // 12
  setup_limit_case(b, 1, 15);  // 1, the empty-list rule
  setup_limit_case(b, 2, 5);   // 32 / 7 -> 5
  setup_limit_case(b, 15, 1);  // 15
}

// Pacing credits: refill in proportion to weight, the cap of 2 W, and no stall
// with every credit and every list empty
void test_credits(Bench& b) {
  quota_reset(b);

  // Every list empty and every credit zero: with no setup issue, each context
  // gets exactly one ray admitted, and the rest get RETRY
  run_contexts(b, {{1, 1}, {2, 2}, {3, 4}});
  settle(b);
  b.issue_rate = 0.0;
  b.resend_limit = 5;
  for (int i = 0; i < 8; i++) {
    for (int c = 1; c <= 3; c++) b.send(plain_ray(b, b.rng_, (i + c) % kPorts, c));
  }
  b.run_until_idle();
  b.check(b.admitted_by_ctx[1] == 1 && b.admitted_by_ctx[2] == 1 && b.admitted_by_ctx[3] == 1,
          "empty lists and credits: " + std::to_string(b.admitted_by_ctx[1]) + ", " +
              std::to_string(b.admitted_by_ctx[2]) + ", " + std::to_string(b.admitted_by_ctx[3]) +
              " admitted instead of one each");

  // Setup issues resume, and every ray gets in
  b.issue_rate = 1.0;
  b.free_rate = 1.0;
  b.free_after = 4;
  settle(b);
  b.resend_limit = 1000;
  for (int i = 0; i < 40; i++) {
    for (int c = 1; c <= 3; c++) b.send(plain_ray(b, b.rng_, (i + c) % kPorts, c));
  }
  b.run_until_idle();
  expect_admitted(b, "no stall once setup issues resume", 120);
  b.resend_limit = 0;
  quota_reset(b);

  // Cap: context 1 (weight 15 of 16) is idle while context 2 keeps setup
  // busy. Its credit stops at 4 W = 64, so with setup issues stopped it gets
  // exactly five rays in (one on its empty list and four on credit), where an
  // uncapped credit would allow its setup limit of 15.
  run_contexts(b, {{1, 15}, {2, 1}});
  settle(b);
  b.resend_limit = 1000000;
  for (int i = 0; i < 400; i++) b.send(plain_ray(b, b.rng_, i % 2, 2));
  b.free_rate = 1.0;
  b.free_after = 0;
  for (int i = 0; i < 2000; i++) b.step();
  b.check(b.issues > 100, "cap: only " + std::to_string(b.issues) + " setup issues to refill with");
  b.resend_limit = 0;
  b.run_until_idle();
  b.issue_rate = 0.0;
  b.free_rate = 0.0;
  for (int i = 0; i < 8; i++) b.step();
  b.clear_counts();
  b.resend_limit = 3;
  for (int i = 0; i < 10; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  expect_admitted(b, "credit capped at four admissions", 5);
  b.resend_limit = 0;
  b.issue_rate = 1.0;
  quota_reset(b);

  // Refill in proportion to weight: both lists stay full, so the admissions
  // of the two contexts follow their weights 1 and 3
  run_contexts(b, {{1, 1}, {2, 3}});
  settle(b);
  b.issue_rate = 0.25;
  b.issue_weighted = true;
  b.free_rate = 1.0;
  b.free_after = 0;
  b.resend_limit = 1000000;
  for (int i = 0; i < 1500; i++) {
    b.send(plain_ray(b, b.rng_, i % 2, 1));
    b.send(plain_ray(b, b.rng_, 2 + (i % 2), 2));
  }
  for (int i = 0; i < 300; i++) b.step();
  b.clear_counts();
  for (int i = 0; i < 3000; i++) b.step();
  double share = static_cast<double>(b.admitted_by_ctx[1]) / std::max(1, b.admitted);
  b.check(b.admitted > 400 && share > 0.22 && share < 0.28,
          "pacing 1 against 3: context 1 got " + std::to_string(b.admitted_by_ctx[1]) + " of " +
              std::to_string(b.admitted) + " admissions");
  b.resend_limit = 0;
  b.issue_weighted = false;
  for (int c = 0; c < kContexts; c++) b.cfg_.state[c] = JRT_STATE_DISABLED;
  b.run_until_idle();
  quota_reset(b);
}

// Rays between their instance record and their object-space setup count
// against their context's setup list limit. Context 1 (weight 1 of 4) may
// have four rays in setup. Its list is not issued, so its count moves only
// by admissions and by the instance path.
void test_instance_path(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{1, 1}, {2, 3}});
  settle(b);
  burst(b, 1, 4);
  std::vector<int> slots = b.issued_slots_of(1);
  b.check(slots.size() == 4, "instance path: four rays of context 1 expected, got " + std::to_string(slots.size()));
  if (slots.size() != 4) {
    quota_reset(b);
    return;
  }

  // Context 2's traffic refills context 1's pacing credit to its cap
  b.free_mask = 1u << 2;
  b.free_rate = 1.0;
  b.free_after = 0;
  b.resend_limit = 1000;
  for (int i = 0; i < 100; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 2));
  b.run_until_idle();
  b.resend_limit = 0;
  b.issue_mask = 1u << 2;
  b.free_rate = 0.0;

  for (int slot : slots) {
    b.path_event(Bench::kEnter, slot);
    b.step();
  }
  for (int i = 0; i < 6; i++) b.step();
  b.check(b.setup_count(1) == 4, "instance path: four rays on it count " + std::to_string(b.setup_count(1)));
  b.clear_counts();
  b.resend_limit = 3;
  for (int i = 0; i < 3; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  expect_admitted(b, "instance path at the setup limit", 0);

  // Two object-space setups leave room for two world rays
  b.path_event(Bench::kObject, slots[0]);
  b.step();
  b.path_event(Bench::kObject, slots[1]);
  for (int i = 0; i < 6; i++) b.step();
  b.clear_counts();
  b.resend_limit = 6;
  for (int i = 0; i < 4; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  expect_admitted(b, "after two object-space setups", 2);

  // An exit and a release of a slot on the path leave room for two more
  b.path_event(Bench::kExit, slots[2]);
  for (int i = 0; i < 6; i++) b.step();
  b.free_mask = 1u << 1;
  b.free_only = slots[3];
  b.free_rate = 1.0;
  int before = b.held(1);
  for (int i = 0; i < 100 && b.held(1) == before; i++) b.step();
  b.free_rate = 0.0;
  b.free_only = -1;
  for (int i = 0; i < 6; i++) b.step();
  b.clear_counts();
  for (int i = 0; i < 4; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  b.resend_limit = 0;
  expect_admitted(b, "after an exit and a release", 2);
  b.free_mask = 0xFFFF;
  quota_reset(b);
}

// Rays on commit's divide list count against their context's setup list limit
// in the same way. Context 1 (weight 1 of 4) may have four rays in setup, and
// its list is not issued.
void test_divide_list(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{1, 1}, {2, 3}});
  settle(b);
  burst(b, 1, 4);
  std::vector<int> slots = b.issued_slots_of(1);
  b.check(slots.size() == 4, "divide list: four rays of context 1 expected, got " + std::to_string(slots.size()));
  if (slots.size() != 4) {
    quota_reset(b);
    return;
  }

  // Context 2's traffic refills context 1's pacing credit to its cap
  b.free_mask = 1u << 2;
  b.free_rate = 1.0;
  b.free_after = 0;
  b.resend_limit = 1000;
  for (int i = 0; i < 100; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 2));
  b.run_until_idle();
  b.resend_limit = 0;
  b.issue_mask = 1u << 2;
  b.free_rate = 0.0;

  // Joins on both lanes, two of them in one cycle
  b.path_event(Bench::kJoin, slots[0]);
  b.step();
  b.path_event(Bench::kJoin, slots[1]);
  b.step();
  b.path_event(Bench::kJoin, slots[2]);
  b.path_event(Bench::kJoin, slots[3]);
  for (int i = 0; i < 8; i++) b.step();
  b.check(b.setup_count(1) == 4, "divide list: four rays on it count " + std::to_string(b.setup_count(1)));
  b.clear_counts();
  b.resend_limit = 3;
  for (int i = 0; i < 3; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  expect_admitted(b, "divide list at the setup limit", 0);

  // Two heads taking entries leave room for two rays
  b.path_event(Bench::kTake, slots[0]);
  b.step();
  b.path_event(Bench::kTake, slots[1]);
  for (int i = 0; i < 6; i++) b.step();
  b.clear_counts();
  b.resend_limit = 6;
  for (int i = 0; i < 4; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  expect_admitted(b, "after two list takes", 2);

  // A take and a release of a slot on the list leave room for two more
  b.path_event(Bench::kTake, slots[2]);
  for (int i = 0; i < 6; i++) b.step();
  b.free_mask = 1u << 1;
  b.free_only = slots[3];
  b.free_rate = 1.0;
  int before = b.held(1);
  for (int i = 0; i < 100 && b.held(1) == before; i++) b.step();
  b.free_rate = 0.0;
  b.free_only = -1;
  for (int i = 0; i < 6; i++) b.step();
  b.clear_counts();
  for (int i = 0; i < 4; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  b.resend_limit = 0;
  expect_admitted(b, "after a take and a release", 2);
  b.free_mask = 0xFFFF;
  quota_reset(b);
}

// Drain and weight decrease with weights 1 and 15: context 1 holds 210 slots,
// then is drained or lowered to weight 1 while both keep sending. Context 0
// never passes the limit that the weight sum of the specification gives, and
// the total never passes 224.
void mode_change_case(Bench& b, bool drain) {
  std::string name = drain ? "drain" : "weight decrease";
  quota_reset(b);
  run_contexts(b, {{0, 1}, {1, 15}});
  settle(b);
  burst(b, 1, 230);
  expect_admitted(b, name + ": context 1 at its share", slot_limit(15, 16, 2));
  b.clear_counts();
  burst(b, 0, 20);
  expect_admitted(b, name + ": context 0 at its share", slot_limit(1, 16, 2));

  b.watch = true;
  b.watch_ctx = 0;
  b.watch_max_held = 0;
  if (drain) {
    b.cfg_.state[1] = JRT_STATE_DRAINING;
  } else {
    b.cfg_.weight[1] = 1;
  }
  b.free_rate = 0.3;
  b.free_after = 10;
  b.resend_limit = 1000000;
  for (int i = 0; i < 3000; i++) {
    b.send(plain_ray(b, b.rng_, i % 2, 0));
    if (!drain) b.send(plain_ray(b, b.rng_, 2 + (i % 2), 1));
  }
  int held_while_other = 0;
  for (int i = 0; i < 4000; i++) {
    b.step();
    if (b.held(1) > 0) held_while_other = std::max(held_while_other, b.held(0));
  }
  if (drain) {
    b.check(held_while_other <= slot_limit(1, 16, 2),
            name + ": context 0 held " + std::to_string(held_while_other) + " slots while context 1 had any");
    b.check(b.held(1) == 0 && b.watch_max_held > slot_limit(1, 16, 2),
            name + ": context 0 did not grow once context 1 had drained");
  } else {
    b.check(b.held(0) > slot_limit(1, 16, 2) + 20,
            name + ": context 0 holds " + std::to_string(b.held(0)) + " slots at the end");
  }
  std::printf("intake: %s, context 0 held at most %d while context 1 held slots, %d in all\n", name.c_str(),
              held_while_other, b.watch_max_total);
  b.watch = false;
  b.resend_limit = 0;
  for (int c = 0; c < kContexts; c++) b.cfg_.state[c] = JRT_STATE_DISABLED;
  b.run_until_idle();
  quota_reset(b);
}

void test_mode_changes(Bench& b) {
  mode_change_case(b, true);
  mode_change_case(b, false);
}

// Refusals on three ports in the cycle of port 0's admission, and on all four
// ports in one cycle while an admission waits for its REQ write
void test_four_lanes(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{0, 1}, {2, 1}});
  b.cfg_.max[2] = 0;
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 2;
  b.resend_limit = 0;
  for (int i = 0; i < 60; i++) {
    b.send(plain_ray(b, b.rng_, 0, 0));
    Ray bad = plain_ray(b, b.rng_, 1, 0);
    bad.beat0[6] = fbits(-1.0f);
    b.send(bad);
    b.send(plain_ray(b, b.rng_, 2, 1));
    b.send(plain_ray(b, b.rng_, 3, 2));
  }
  b.run_until_idle();
  b.check(b.status_count[JRT_ST_INVALID] == 60 && b.status_count[JRT_ST_REJECTED] == 60,
          "three lanes: INVALID and REJECTED counts");
  b.check(b.lanes_with_admission > 0, "three lanes: no cycle with three refusals and an admission");
  b.check(b.admitted > 0, "three lanes: no admission on port 0");
  b.free_all();
  b.free_rate = 0.0;
  settle(b);

  // Port 0's admission waits in the admission queue while every port's queue
  // fills behind a low res_room, then all four heads are refused at once
  b.adm_ready_rate = 0.0;
  b.send(plain_ray(b, b.rng_, 0, 0));
  for (int i = 0; i < 20; i++) b.step();
  b.check(b.admitted_seen == 1, "four lanes: the admission was not decided");
  b.room_off = true;
  const int statuses[3] = {JRT_ST_INVALID, JRT_ST_REJECTED, JRT_ST_RETRY};
  for (int p = 0; p < kPorts; p++) {
    for (int i = 0; i < 2; i++) {
      Ray r = plain_ray(b, b.rng_, p, (p + i) % 3 == 0 ? 0 : ((p + i) % 3 == 1 ? 1 : 2));
      if ((p + i) % 3 == 0) r.beat0[7] = fbits(std::nanf(""));
      b.send(r);
    }
  }
  for (int i = 0; i < 20; i++) b.step();
  b.room_off = false;
  for (int i = 0; i < 20; i++) b.step();
  b.check(b.four_lanes_by_admission > 0, "four lanes: no cycle with four refusals while the admission waited");
  b.adm_ready_rate = 1.0;
  b.run_until_idle();
  expect_admitted(b, "four lanes", 1);
  b.check(b.status_count[statuses[0]] == 3 && b.status_count[statuses[1]] == 3 &&
              b.status_count[statuses[2]] == 2,
          "four lanes: 3 INVALID, 3 REJECTED and 2 RETRY expected, got " +
              std::to_string(b.status_count[statuses[0]]) + ", " + std::to_string(b.status_count[statuses[1]]) +
              ", " + std::to_string(b.status_count[statuses[2]]));
  quota_reset(b);
}

// Two ports race for the last slot of a context: one admission, and the other
// ray stays at its head and is refused shortly after
void test_race(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{1, 1}});
  b.cfg_.max[1] = 1;
  settle(b);
  for (int round = 0; round < 20; round++) {
    b.clear_counts();
    b.send(plain_ray(b, b.rng_, round % kPorts, 1));
    b.send(plain_ray(b, b.rng_, (round + 1) % kPorts, 1));
    b.run_until_idle();
    b.check(b.admitted == 1 && b.status_count[JRT_ST_RETRY] == 1,
            "race: " + std::to_string(b.admitted) + " admitted and " +
                std::to_string(b.status_count[JRT_ST_RETRY]) + " RETRY");
    b.check(b.max_wait <= 12, "race: the losing ray waited " + std::to_string(b.max_wait) + " cycles");
    b.free_all();
    b.free_rate = 0.0;
  }

  // Racing for the last slot under the share while slots are released: every
  // ray is decided within a bounded time
  quota_reset(b);
  run_contexts(b, {{1, 1}, {2, 15}});
  settle(b);
  b.free_rate = 0.5;
  b.free_after = 3;
  b.resend_limit = 3;
  for (int i = 0; i < 400; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 1));
  b.run_until_idle();
  b.check(b.max_wait <= 40, "race with releases: a ray waited " + std::to_string(b.max_wait) + " cycles");
  b.resend_limit = 0;
  quota_reset(b);
}

// Admissions rotate over contexts, not ports. Context 4 first keeps setup
// busy so that contexts 1 to 3 bank their credit, then with setup stopped
// context 1 on two ports gets no more turns than contexts 2 and 3 on one
// port each.
void test_context_rotation(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{1, 1}, {2, 1}, {3, 1}, {4, 1}});
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 0;
  for (int i = 0; i < 300; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 4));
  b.resend_limit = 1000000;
  b.run_until_idle();
  b.issue_rate = 0.0;
  b.free_rate = 0.0;
  b.resend_limit = 0;
  settle(b);
  const int port_ctx[kPorts] = {1, 1, 2, 3};
  for (int i = 0; i < 12; i++) b.send(plain_ray(b, b.rng_, i % kPorts, port_ctx[i % kPorts]));
  b.run_until_idle();
  // Each context has room for four rays in its setup list (4 * 4 < 16)
  bool rotated = b.admitted_ctx.size() >= 9;
  for (size_t i = 0; i < 9 && i < b.admitted_ctx.size(); i++) {
    rotated = rotated && b.admitted_ctx[i] == b.admitted_ctx[i % 3] &&
              (i < 3 ? std::count(b.admitted_ctx.begin(), b.admitted_ctx.begin() + 3, b.admitted_ctx[i]) == 1
                     : true);
  }
  std::string order;
  for (int c : b.admitted_ctx) order += std::to_string(c) + " ";
  b.check(rotated, "rotation over contexts: admissions in the order " + order);
  b.check(b.admitted_by_ctx[1] == 4 && b.admitted_by_ctx[2] == 3 && b.admitted_by_ctx[3] == 3,
          "rotation over contexts: admissions " + order);
  b.issue_rate = 1.0;
  quota_reset(b);
}

// Frees and admissions meeting at the reservation boundary
void test_reserve_churn(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{1, 1}, {2, 15}});
  b.cfg_.min[1] = 100;
  b.cfg_.max[1] = 104;
  settle(b);
  run_contexts(b, {{3, 15}});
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

// Four saturated ports of one context with setup issuing at most one ray in
// four cycles: pacing must keep the setup list fed
void test_saturated_ports(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{0, 1}});
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 20;
  b.issue_rate = 0.25;
  b.resend_limit = 100000;
  for (int i = 0; i < 2000; i++) b.send(plain_ray(b, b.rng_, i % kPorts, 0));
  for (int i = 0; i < 100; i++) b.step();
  long before = b.issues;
  long misses = b.issue_misses;
  for (int i = 0; i < 4000; i++) b.step();
  long turns = b.issues - before + b.issue_misses - misses;
  long starved = b.issue_misses - misses;
  b.check(starved * 20 < turns, "saturated ports: the setup list was empty in " + std::to_string(starved) +
                                    " of " + std::to_string(turns) + " issue turns");
  int least = b.decisions_by_port[0];
  for (int p = 1; p < kPorts; p++) least = std::min(least, b.decisions_by_port[p]);
  b.check(least >= 100, "saturated ports: a port had only " + std::to_string(least) + " decisions");
  b.issue_rate = 1.0;
  b.run_until_idle();
  b.resend_limit = 0;
  b.check(b.admitted == 2000, "saturated ports: " + std::to_string(b.admitted) + " of 2000 admitted");
  quota_reset(b);
}

// The REQ write stalls: at most four admissions wait, and nothing is lost
void test_adm_backpressure(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{0, 1}});
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 5;
  b.resend_limit = 100000;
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
  b.resend_limit = 0;
  quota_reset(b);
}

// A port whose immediate queue is full stops alone
void test_blocked_port(Bench& b) {
  quota_reset(b);
  run_contexts(b, {{0, 1}});
  settle(b);
  b.free_rate = 1.0;
  b.free_after = 10;
  b.imm_blocked[2] = true;
  for (int i = 0; i < 400; i++) {
    int port = i % kPorts;
    b.send(plain_ray(b, b.rng_, port, port == 2 ? 1 : 0));
  }
  b.resend_limit = 100000;
  for (int i = 0; i < 3000; i++) b.step();
  int others = b.admitted;
  b.check(others == 300, "blocked port: other ports admitted " + std::to_string(others) + " of 300");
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
  b.resend_limit = 0;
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
  b.issue_rate = 0.5;
  b.inst_rate = 0.05;
  b.inst_leave_rate = 0.08;
  b.list_rate = 0.05;
  b.list_leave_rate = 0.08;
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
  b.inst_rate = 0.0;
  b.inst_leave_rate = 1.0;
  b.list_rate = 0.0;
  b.list_leave_rate = 1.0;
  b.free_rate = 1.0;
  b.run_until_idle();
  b.inst_leave_rate = 0.0;
  b.list_leave_rate = 0.0;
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
  // Line buffered, so the failures before a crash are still in the log
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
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
  test_min_clamp(b);
  test_sixteen_limits(b);
  test_setup_limit(b);
  test_instance_path(b);
  test_divide_list(b);
  test_mode_changes(b);
  test_credits(b);
  test_four_lanes(b);
  test_race(b);
  test_context_rotation(b);
  test_reserve_churn(b);
  test_saturated_ports(b);
  test_blocked_port(b);
  test_adm_backpressure(b);
  test_random(b, 60000);

  b.check(!Verilated::threadContextp()->gotError(), "an assertion of the bound checker failed");
  std::printf("intake: %d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
