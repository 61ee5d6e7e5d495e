// Unit test of jrt_result against the result format and flow rules of the specification
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_result.h"
#include "jrt_regs.h"
#include "verilated.h"

namespace {

constexpr int kPorts = 4;
constexpr int kSlots = 256;
constexpr int kContexts = 16;
constexpr int kImmLatency = 3;   // intake presents a result three cycles after it saw space
constexpr int kPortQueue = 3;    // results a port holds once they have left its list
constexpr int kMaxReports = 20;

using Record = std::array<uint32_t, 8>;  // beat 0 in words 0-3, beat 1 in words 4-7

std::string hex(const Record& r) {
  char text[96];
  std::snprintf(text, sizeof text, "%08x_%08x_%08x_%08x:%08x_%08x_%08x_%08x", r[3], r[2], r[1], r[0],
                r[7], r[6], r[5], r[4]);
  return text;
}

struct Fields {
  int slot;
  int port;
  int status;
  uint32_t tag;
  int ctx;
  int seq;
  int front;
  uint32_t t, prim, u, v, inst;
};

// Result format as the specification gives it
Record format(const Fields& f) {
  Record r{};
  bool hit = f.status == JRT_ST_HIT || f.status == JRT_ST_ANYHIT;
  bool anyhit = f.status == JRT_ST_ANYHIT;
  r[0] = f.tag;
  r[1] = static_cast<uint32_t>(f.status) | (static_cast<uint32_t>(f.ctx) << 4) |
         (hit ? static_cast<uint32_t>(f.front) << 8 : 0u) |
         (anyhit ? static_cast<uint32_t>(f.slot) << 16 : 0u) |
         (anyhit ? static_cast<uint32_t>(f.seq) << 24 : 0u);
  r[2] = hit ? f.t : 0u;
  r[3] = hit ? f.prim : 0u;
  r[4] = hit ? f.u : 0u;
  r[5] = hit ? f.v : 0u;
  r[6] = hit ? f.inst : 0u;
  r[7] = 0;
  return r;
}

enum class SlotState { kFree, kAnyhitOut, kParked, kFinalOut, kAwaitFree };

struct Slot {
  SlotState state = SlotState::kFree;
  int port = 0;
  int ctx = 0;
  uint32_t tag = 0;
  int seq = 0;
  long busy_until = 0;
  long generation = 0;
};

struct Expected {
  Record record;
  int slot;  // -1 for an immediate result
  bool final;
  long generation;
  bool optional;  // an ANYHIT record that a later one of its ray may replace
  long since;     // cycle the record or result was taken
};

class Bench {
 public:
  explicit Bench(int seed) : rng_(seed), seed_(seed) { top_ = std::make_unique<Vjrt_result>(); }
  ~Bench() { top_->final(); }

  int passed = 0;
  int failed = 0;

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (failed <= kMaxReports) {
      std::printf("result: FAIL seed %d cycle %ld: %s\n", seed_, cycle_, what.c_str());
    }
  }

  std::mt19937 rng_;

  // Knobs
  double commit_rate = 0.5;
  double imm_rate = 0.3;
  bool imm_all_lanes = false;  // every port may get a result in the same cycle
  double anyhit_rate = 0.2;
  double busy_rate = 0.3;
  double ready_rate[kPorts] = {1.0, 1.0, 1.0, 1.0};
  int port_weight[kPorts] = {1, 1, 1, 1};
  bool expect_commit_ready = false;

  long outputs[kPorts] = {};
  long finals_sent = 0;
  long frees_seen = 0;
  long replaced = 0;
  long imm_wait_max = 0;  // longest wait of an immediate result, taken to delivered

  void step();

  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      rst_n_ = 0;
      step();
    }
    rst_n_ = 1;
  }

  bool drained() const {
    for (int p = 0; p < kPorts; p++) {
      for (const Expected& e : expected_[p]) {
        if (!e.optional) return false;
      }
    }
    for (const Slot& s : slots_) {
      if (s.state != SlotState::kFree && s.state != SlotState::kParked) return false;
    }
    return imm_schedule_.empty();
  }

  void drain(int limit = 20000) {
    double saved_commit = commit_rate;
    double saved_imm = imm_rate;
    commit_rate = 0.0;
    imm_rate = 0.0;
    int n = 0;
    while (!drained() && n < limit) {
      step();
      n++;
    }
    check(drained(), "results still outstanding after " + std::to_string(limit) + " cycles");
    // Replaced ANYHIT records that were never delivered
    for (int p = 0; p < kPorts; p++) {
      std::vector<Expected>& list = expected_[p];
      for (size_t i = 0; i < list.size();) {
        if (list[i].optional) {
          replaced++;
          list.erase(list.begin() + static_cast<long>(i));
        } else {
          i++;
        }
      }
    }
    commit_rate = saved_commit;
    imm_rate = saved_imm;
  }

  // Final results for every parked ray, then drain
  void finish_parked() {
    drain();
    double saved = commit_rate;
    commit_rate = 1.0;
    finish_parked_ = true;
    int n = 0;
    while (n < 20000) {
      bool parked = false;
      for (const Slot& s : slots_) {
        parked = parked || s.state == SlotState::kParked || s.state == SlotState::kAnyhitOut;
      }
      if (!parked) break;
      step();
      n++;
    }
    finish_parked_ = false;
    commit_rate = saved;
    drain();
  }

  void check_done_counts() {
    bool ok = true;
    for (int c = 0; c < kContexts; c++) ok = ok && done_counts_[c] == final_counts_[c];
    check(ok, "rays_done pulses differ from the final results sent");
  }

  // Slots of one port freed while their final result has not left the port
  int freed_not_out(int port) const { return freed_early_[port]; }

  long cycle() const { return cycle_; }

  uint32_t word() { return static_cast<uint32_t>(rng_()); }

  // Directed records: a new ray on a port, then records of it offered until taken
  int start_ray(int port) {
    for (int slot = 0; slot < kSlots; slot++) {
      Slot& s = slots_[slot];
      if (s.state != SlotState::kFree) continue;
      s.port = port;
      s.ctx = static_cast<int>(rng_() % kContexts);
      s.tag = tag_counter_++;
      s.seq = static_cast<int>(rng_() & 0xFF);
      s.generation = ++generation_;
      s.state = SlotState::kParked;  // owned by the test until its first record
      return slot;
    }
    return -1;
  }

  // Directed immediate result, presented in the next cycle as intake would
  void offer_immediate(int port) {
    Fields f{};
    f.port = port;
    f.status = JRT_ST_RETRY;
    f.tag = tag_counter_++;
    f.ctx = static_cast<int>(rng_() % kContexts);
    imm_schedule_[cycle_].push_back(f);
    step();
  }

  int room() const { return static_cast<int>(top_->res_room); }

  void offer(int slot, int status) {
    Slot& s = slots_[slot];
    s.seq = (s.seq + 1) & 0xFF;
    offer_ = Fields{slot, s.port, status, s.tag, s.ctx, s.seq, 1, word(), word(), word(), word(), word()};
    offer_valid_ = true;
    int n = 0;
    while (offer_valid_ && n < 100) {
      step();
      n++;
    }
    check(!offer_valid_, "directed record of slot " + std::to_string(slot) + " not taken");
  }

 private:
  std::unique_ptr<Vjrt_result> top_;
  int seed_;
  long cycle_ = 0;
  int rst_n_ = 1;
  int rst_prev_ = 0;
  uint32_t tag_counter_ = 100;
  bool finish_parked_ = false;
  bool offer_valid_ = false;
  Fields offer_{};

  Slot slots_[kSlots];
  int freed_early_[kPorts] = {};
  long generation_ = 0;
  std::vector<Expected> expected_[kPorts];
  std::map<long, std::vector<Fields>> imm_schedule_;  // cycle to present, results

  // Output beat tracking
  bool beat1_due_[kPorts] = {};
  Record partial_[kPorts] = {};
  bool prev_stall_[kPorts] = {};
  uint32_t prev_data_[kPorts][4] = {};
  int prev_last_[kPorts] = {};
  std::vector<bool> busy_prev_ = std::vector<bool>(kSlots, false);

  long done_counts_[kContexts] = {};
  long final_counts_[kContexts] = {};

  void model_reset() {
    for (Slot& s : slots_) s = Slot();
    for (int p = 0; p < kPorts; p++) {
      freed_early_[p] = 0;
      expected_[p].clear();
      beat1_due_[p] = false;
      prev_stall_[p] = false;
    }
    imm_schedule_.clear();
    offer_valid_ = false;
    for (int c = 0; c < kContexts; c++) {
      done_counts_[c] = 0;
      final_counts_[c] = 0;
    }
  }

  int pick_port() {
    int total = 0;
    for (int w : port_weight) total += w;
    int r = static_cast<int>(rng_() % total);
    for (int p = 0; p < kPorts; p++) {
      if (r < port_weight[p]) return p;
      r -= port_weight[p];
    }
    return 0;
  }
};

void Bench::step() {
  Vjrt_result& t = *top_;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  t.rst_n = rst_n_;
  t.port_hold = !rst_n_;

  // Commit record, held until taken
  if (!offer_valid_ && rst_n_ && rst_prev_ && unit(rng_) < commit_rate) {
    std::vector<int> candidates;
    for (int s = 0; s < kSlots; s++) {
      const Slot& slot = slots_[s];
      bool parked_ready = slot.state == SlotState::kParked && (finish_parked_ || rng_() % 4 == 0);
      bool fresh = slot.state == SlotState::kFree && !finish_parked_;
      bool waiting = slot.state == SlotState::kAnyhitOut && !finish_parked_ && rng_() % 16 == 0;
      if (fresh || parked_ready || waiting) candidates.push_back(s);
    }
    int chosen = candidates.empty() ? -1 : candidates[rng_() % candidates.size()];
    int port = pick_port();
    // Intake admits no new ray for a port without room
    if (chosen >= 0 && slots_[chosen].state == SlotState::kFree && !((t.res_room >> port) & 1)) chosen = -1;
    if (chosen >= 0) {
      Slot& s = slots_[chosen];
      static const int finals[] = {JRT_ST_HIT, JRT_ST_MISS, JRT_ST_MEM_ERROR, JRT_ST_STACK_OVERFLOW,
                                   JRT_ST_BVH_ERROR, JRT_ST_ABORTED};
      int status = (!finish_parked_ && unit(rng_) < anyhit_rate) ? JRT_ST_ANYHIT : finals[rng_() % 6];
      if (s.state == SlotState::kFree) {
        s.port = port;
        s.ctx = static_cast<int>(rng_() % kContexts);
        s.tag = tag_counter_++;
        s.seq = static_cast<int>(rng_() & 0xFF);
        s.generation = ++generation_;
      } else if (s.state == SlotState::kAnyhitOut) {
        // Aborted while parked, or a resume that guessed the handle
        status = (rng_() & 1) ? JRT_ST_ABORTED : JRT_ST_ANYHIT;
        s.seq = (s.seq + 1) & 0xFF;
      } else {
        s.seq = (s.seq + 1) & 0xFF;
      }
      offer_ = Fields{chosen, s.port, status, s.tag, s.ctx, s.seq, static_cast<int>(rng_() & 1),
                      word(), word(), word(), word(), rng_() % 3 == 0 ? 0xFFFFFFFFu : word()};
      offer_valid_ = true;
    }
  }
  if (expect_commit_ready && rst_n_ && rst_prev_ && !offer_valid_) {
    // The first cycle after reset always carries a record
    int slot = static_cast<int>(rng_() % kSlots);
    Slot& s = slots_[slot];
    s.port = pick_port();
    s.ctx = 3;
    s.tag = tag_counter_++;
    s.generation = ++generation_;
    offer_ = Fields{slot, s.port, JRT_ST_MISS, s.tag, s.ctx, 0, 0, 1, 2, 3, 4, 5};
    offer_valid_ = true;
  }
  t.s_com_valid = offer_valid_;
  const Fields com = offer_;
  int com_slot = offer_valid_ ? com.slot : -1;
  if (offer_valid_) {
    t.s_com_slot = com.slot;
    t.s_com_port = com.port;
    t.s_com_status = com.status;
    t.s_com_tag = com.tag;
    t.s_com_ctx = com.ctx;
    t.s_com_seq = com.seq;
    t.s_com_front = com.front;
    t.s_com_t = com.t;
    t.s_com_prim = com.prim;
    t.s_com_u = com.u;
    t.s_com_v = com.v;
    t.s_com_inst = com.inst;
  }

  // Immediate result due this cycle
  t.s_imm_valid = 0;
  auto due = imm_schedule_.find(cycle_);
  if (due != imm_schedule_.end()) {
    uint32_t valid = 0;
    uint32_t status = 0;
    uint32_t ctx = 0;
    for (const Fields& f : due->second) {
      valid |= 1u << f.port;
      status |= static_cast<uint32_t>(f.status) << (4 * f.port);
      ctx |= static_cast<uint32_t>(f.ctx) << (4 * f.port);
      t.s_imm_tag[f.port] = f.tag;
    }
    t.s_imm_valid = valid;
    t.s_imm_status = status;
    t.s_imm_ctx = ctx;
  }

  // Spill writes outstanding
  for (int s = 0; s < kSlots; s++) {
    bool busy = slots_[s].busy_until > cycle_;
    t.spill_busy[s / 32] = busy ? (t.spill_busy[s / 32] | (1u << (s % 32)))
                                : (t.spill_busy[s / 32] & ~(1u << (s % 32)));
  }

  // Result port readiness
  uint32_t ready = 0;
  for (int p = 0; p < kPorts; p++) {
    if (unit(rng_) < ready_rate[p]) ready |= 1u << p;
  }
  t.m_res_ready = ready;

  t.clk = 0;
  t.eval();

  bool in_reset_window = !rst_n_ || !rst_prev_;
  if (in_reset_window) {
    check(t.m_res_valid == 0 && t.s_com_ready == 0 && t.m_free_valid == 0 && t.rays_done == 0,
          "valid or ready output high in reset or the cycle reset is released");
  } else {
    // Only a second ANYHIT record of a slot whose first one still waits may be held back
    bool may_wait = com_slot >= 0 && com.status == JRT_ST_ANYHIT &&
                    slots_[com_slot].state == SlotState::kAnyhitOut;
    check(com_slot < 0 || t.s_com_ready == 1 || may_wait,
          "commit not ready for slot " + std::to_string(com_slot) + " status " +
              std::to_string(com.status) + " state " +
              std::to_string(com_slot >= 0 ? static_cast<int>(slots_[com_slot].state) : -1));
    if (expect_commit_ready) expect_commit_ready = false;
  }

  // Commit taken
  if (com_slot >= 0 && t.s_com_ready) {
    offer_valid_ = false;
    Slot& s = slots_[com_slot];
    Expected e{format(com), com_slot, com.status != JRT_ST_ANYHIT, s.generation, false, cycle_};
    if (!e.final && s.state == SlotState::kAnyhitOut) {
      for (Expected& other : expected_[com.port]) {
        if (other.slot == com_slot && other.generation == s.generation && !other.final) other.optional = true;
      }
    }
    expected_[com.port].push_back(e);
    s.state = e.final ? SlotState::kFinalOut : SlotState::kAnyhitOut;
    if (e.final) {
      finals_sent++;
      final_counts_[com.ctx]++;
      if (unit(rng_) < busy_rate) s.busy_until = cycle_ + 1 + static_cast<long>(rng_() % 60);
    }
  }

  // Immediate result taken
  if (due != imm_schedule_.end()) {
    for (const Fields& f : due->second) {
      Record r{};
      r[0] = f.tag;
      r[1] = static_cast<uint32_t>(f.status) | (static_cast<uint32_t>(f.ctx) << 4);
      expected_[f.port].push_back(Expected{r, -1, true, 0, false, cycle_});
    }
    imm_schedule_.erase(due);
  }

  // Intake side: decide now, present three cycles later
  if (rst_n_ && rst_prev_) {
    static const int statuses[] = {JRT_ST_RETRY, JRT_ST_REJECTED, JRT_ST_INVALID};
    for (int lane = 0; lane < (imm_all_lanes ? kPorts : 1); lane++) {
      if (unit(rng_) >= imm_rate) continue;
      int p = imm_all_lanes ? lane : pick_port();
      if (!((t.res_room >> p) & 1)) continue;
      Fields f{};
      f.port = p;
      f.status = statuses[rng_() % 3];
      f.tag = tag_counter_++;
      f.ctx = static_cast<int>(rng_() % kContexts);
      imm_schedule_[cycle_ + kImmLatency].push_back(f);
    }
  }

  // Result beats
  for (int p = 0; p < kPorts; p++) {
    bool valid = (t.m_res_valid >> p) & 1;
    bool last = (t.m_res_last >> p) & 1;
    uint32_t data[4];
    for (int w = 0; w < 4; w++) data[w] = t.m_res_data[4 * p + w];
    if (prev_stall_[p] && !in_reset_window) {
      bool same = valid && last == static_cast<bool>(prev_last_[p]) &&
                  std::memcmp(data, prev_data_[p], sizeof data) == 0;
      check(same, "port " + std::to_string(p) + " changed a beat that was not taken");
    }
    prev_stall_[p] = valid && !((ready >> p) & 1);
    std::memcpy(prev_data_[p], data, sizeof data);
    prev_last_[p] = last;
    if (!valid || !((ready >> p) & 1)) continue;
    check(last == beat1_due_[p], "port " + std::to_string(p) + " beat order, last " +
                                     std::to_string(last) + " expected " +
                                     std::to_string(beat1_due_[p]));
    if (!last) {
      for (int w = 0; w < 4; w++) partial_[p][w] = data[w];
      beat1_due_[p] = true;
      continue;
    }
    for (int w = 0; w < 4; w++) partial_[p][4 + w] = data[w];
    beat1_due_[p] = false;
    outputs[p]++;
    std::vector<Expected>& list = expected_[p];
    size_t i = 0;
    while (i < list.size() && list[i].record != partial_[p]) i++;
    if (i == list.size()) {
      check(false, "port " + std::to_string(p) + " unexpected result " + hex(partial_[p]));
      continue;
    }
    passed++;
    Expected e = list[i];
    list.erase(list.begin() + static_cast<long>(i));
    if (e.slot < 0) imm_wait_max = std::max(imm_wait_max, cycle_ - e.since);
    if (e.slot >= 0) {
      Slot& s = slots_[e.slot];
      bool current = s.generation == e.generation;
      int anyhit_left = 0;
      for (const Expected& other : list) {
        if (other.slot == e.slot && other.generation == e.generation && !other.final && !other.optional) {
          anyhit_left++;
        }
      }
      if (e.final) {
        check(anyhit_left == 0, "final result of slot " + std::to_string(e.slot) +
                                    " overtook its ANYHIT record");
      }
      if (e.final && current && s.state == SlotState::kFinalOut) {
        s.state = SlotState::kAwaitFree;
      } else if (e.final) {
        // freed while it waited in the port queue
        freed_early_[p]--;
      } else if (current && s.state == SlotState::kAnyhitOut && anyhit_left == 0) {
        s.state = SlotState::kParked;
      }
    }
  }

  // Slot release
  if (t.m_free_valid && !in_reset_window) {
    int slot = static_cast<int>(t.m_free_slot);
    Slot& s = slots_[slot];
    bool owed = s.state == SlotState::kFinalOut || s.state == SlotState::kAwaitFree;
    check(owed, "slot " + std::to_string(slot) + " freed without a final result");
    check(!busy_prev_[slot], "slot " + std::to_string(slot) + " freed with a spill write outstanding");
    frees_seen++;
    if (owed) {
      if (s.state == SlotState::kFinalOut) freed_early_[s.port]++;
      s.state = SlotState::kFree;
      s.busy_until = 0;
    }
  }
  for (int s = 0; s < kSlots; s++) busy_prev_[s] = slots_[s].busy_until > cycle_;

  // Ray count pulses
  if (!in_reset_window) {
    for (int c = 0; c < kContexts; c++) {
      if ((t.rays_done >> c) & 1) done_counts_[c]++;
    }
  }

  t.clk = 1;
  t.eval();
  if (Verilated::threadContextp()->gotError()) {
    // A failed assertion ends the run here, so its report is the last one
    check(false, "an assertion of the bound checker failed");
    std::printf("result: %d passed, %d failed\n", passed, failed);
    std::exit(1);
  }
  if (!rst_n_) {
    model_reset();
    for (int s = 0; s < kSlots; s++) busy_prev_[s] = false;
  }
  rst_prev_ = rst_n_;
  cycle_++;
}

// Random traffic on every port
void test_traffic(Bench& b, int cycles) {
  for (int i = 0; i < cycles; i++) b.step();
  b.finish_parked();
  b.check_done_counts();
}

// One port stops taking results, the others and commit carry on
void test_backpressure(Bench& b) {
  b.commit_rate = 0.7;
  b.port_weight[1] = 3;
  b.ready_rate[1] = 0.0;
  long before[kPorts];
  for (int p = 0; p < kPorts; p++) before[p] = b.outputs[p];
  int worst = 0;
  for (int i = 0; i < 4000; i++) {
    b.step();
    worst = std::max(worst, b.freed_not_out(1));
  }
  b.check(b.outputs[1] == before[1], "blocked port 1 delivered results");
  for (int p = 0; p < kPorts; p++) {
    if (p == 1) continue;
    b.check(b.outputs[p] - before[p] > 300,
            "port " + std::to_string(p) + " delivered only " + std::to_string(b.outputs[p] - before[p]) +
                " results while port 1 was blocked");
  }
  b.check(worst <= kPortQueue, "blocked port freed " + std::to_string(worst) +
                                   " slots whose results had not left it");
  b.ready_rate[1] = 1.0;
  b.port_weight[1] = 1;
  b.commit_rate = 0.5;
  b.finish_parked();
  b.check_done_counts();
}

// A guessed resume's ANYHIT record replaces the one still waiting on a blocked port
void test_replace(Bench& b) {
  b.finish_parked();
  double saved_commit = b.commit_rate;
  double saved_imm = b.imm_rate;
  b.commit_rate = 0.0;
  b.imm_rate = 0.0;
  b.ready_rate[2] = 0.0;
  int ahead[3];
  for (int& slot : ahead) {
    slot = b.start_ray(2);
    b.offer(slot, JRT_ST_MISS);
  }
  int parked = b.start_ray(2);
  b.offer(parked, JRT_ST_ANYHIT);
  for (int i = 0; i < 10; i++) b.step();
  long before = b.replaced;
  b.offer(parked, JRT_ST_ANYHIT);
  for (int i = 0; i < 10; i++) b.step();
  b.ready_rate[2] = 1.0;
  b.drain();
  b.check(b.replaced == before + 1, "the waiting ANYHIT record was not replaced");
  b.commit_rate = saved_commit;
  b.imm_rate = saved_imm;
  b.finish_parked();
  b.check_done_counts();
}

// A guessed resume's ANYHIT record offered in each cycle around the pop of the
// waiting one, so one offer meets the pop itself. Commit is never held back, and
// the waiting record is either delivered or replaced.
void test_replace_at_pop(Bench& b) {
  double saved_commit = b.commit_rate;
  double saved_imm = b.imm_rate;
  b.commit_rate = 0.0;
  b.imm_rate = 0.0;
  for (int delay = 0; delay < 8; delay++) {
    b.finish_parked();
    b.commit_rate = 0.0;
    b.ready_rate[2] = 0.0;
    for (int i = 0; i < 3; i++) b.offer(b.start_ray(2), JRT_ST_MISS);
    int parked = b.start_ray(2);
    b.offer(parked, JRT_ST_ANYHIT);
    for (int i = 0; i < 10; i++) b.step();
    b.ready_rate[2] = 1.0;
    for (int i = 0; i < delay; i++) b.step();
    b.offer(parked, JRT_ST_ANYHIT);
    b.drain();
  }
  b.commit_rate = saved_commit;
  b.imm_rate = saved_imm;
  b.finish_parked();
  b.check_done_counts();
}

// Room toward intake at the limits of both queues, on a blocked port. The port
// holds three results in its output register and queue, so records sent beyond
// those wait on the list, and immediate results beyond the first one wait in
// the immediate queue.
void test_room(Bench& b) {
  b.finish_parked();
  double saved_commit = b.commit_rate;
  double saved_imm = b.imm_rate;
  b.commit_rate = 0.0;
  b.imm_rate = 0.0;
  constexpr int kPort = 3;
  constexpr int kListLimit = 8;
  constexpr int kImmOpen = 4;
  auto expect_room = [&b](const std::string& when, int expected) {
    for (int i = 0; i < 8; i++) b.step();
    int got = (b.room() >> kPort) & 1;
    b.check(got == expected, "res_room of port " + std::to_string(kPort) + " with " + when + ": expected " +
                                 std::to_string(expected) + " got " + std::to_string(got));
    b.check((b.room() | (1 << kPort)) == 0xF, "res_room of an idle port low with " + when);
  };

  // Records on the list only
  b.ready_rate[kPort] = 0.0;
  expect_room("nothing waiting", 1);
  for (int n = 1; n <= kPortQueue + kListLimit; n++) {
    int slot = b.start_ray(kPort);
    b.offer(slot, JRT_ST_MISS);
    int listed = std::max(0, n - kPortQueue);
    expect_room(std::to_string(listed) + " records listed", listed < kListLimit ? 1 : 0);
  }
  b.ready_rate[kPort] = 1.0;
  b.drain();
  expect_room("the list drained", 1);

  // Immediate results only
  b.ready_rate[kPort] = 0.0;
  for (int n = 1; n <= kImmOpen + 3; n++) {
    b.offer_immediate(kPort);
    int queued = n - 1;
    expect_room(std::to_string(queued) + " immediate results queued", queued <= kImmOpen ? 1 : 0);
  }
  b.ready_rate[kPort] = 1.0;
  b.drain();
  expect_room("the immediate queue drained", 1);

  b.commit_rate = saved_commit;
  b.imm_rate = saved_imm;
  b.finish_parked();
  b.check_done_counts();
}

// Commit records and immediate results on one busy port take turns
void test_mixed_port(Bench& b) {
  b.finish_parked();
  for (int p = 0; p < kPorts; p++) b.port_weight[p] = (p == 0) ? 1 : 0;
  b.commit_rate = 1.0;
  b.imm_rate = 0.5;
  b.imm_wait_max = 0;
  for (int i = 0; i < 3000; i++) b.step();
  b.finish_parked();
  b.check(b.imm_wait_max <= 48, "an immediate result waited " + std::to_string(b.imm_wait_max) +
                                    " cycles behind commit records");
  for (int p = 0; p < kPorts; p++) b.port_weight[p] = 1;
  b.commit_rate = 0.5;
  b.imm_rate = 0.3;
  b.check_done_counts();
}

// Every port at full speed: one result per two cycles
void test_full_rate(Bench& b) {
  b.commit_rate = 0.0;
  b.imm_rate = 1.0;
  long before[kPorts];
  for (int p = 0; p < kPorts; p++) before[p] = b.outputs[p];
  for (int i = 0; i < 2000; i++) b.step();
  b.drain();
  long total = 0;
  for (int p = 0; p < kPorts; p++) total += b.outputs[p] - before[p];
  b.check(total > 1800, "immediate results at full rate: " + std::to_string(total) + " in 2000 cycles");
  b.imm_rate = 0.3;
  b.commit_rate = 0.5;
}

// Immediate results on all four lanes in the same cycles, each port at full speed
void test_all_lanes(Bench& b) {
  b.commit_rate = 0.0;
  b.imm_rate = 1.0;
  b.imm_all_lanes = true;
  long before[kPorts];
  for (int p = 0; p < kPorts; p++) before[p] = b.outputs[p];
  for (int i = 0; i < 2000; i++) b.step();
  b.drain();
  for (int p = 0; p < kPorts; p++) {
    long n = b.outputs[p] - before[p];
    b.check(n > 900, "immediate results on lane " + std::to_string(p) + ": " + std::to_string(n) +
                         " in 2000 cycles");
  }
  b.imm_all_lanes = false;
  b.imm_rate = 0.3;
  b.commit_rate = 0.5;
}

// Global reset in mid-traffic, then a record in the first cycle after it
void test_reset(Bench& b, int rounds) {
  for (int r = 0; r < rounds; r++) {
    for (int i = 0; i < 300 + static_cast<int>(b.rng_() % 200); i++) b.step();
    b.reset(1 + static_cast<int>(b.rng_() % 4));
    b.step();
    b.expect_commit_ready = true;
    b.step();
    b.check(!b.expect_commit_ready, "no record offered in the first cycle after reset");
    for (int i = 0; i < 500; i++) b.step();
    b.finish_parked();
    b.check_done_counts();
  }
}

// A failing phase ends the run, because later phases can run the model off the
// rails (an index from a state that never left reset) before the summary prints
bool stop_on_failure(const Bench& b) {
  const bool asserted = Verilated::threadContextp()->gotError();
  if (b.failed == 0 && !asserted) return false;
  std::printf("result: %d passed, %d failed\n", b.passed, b.failed + (asserted ? 1 : 0));
  return true;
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

  for (int p = 0; p < kPorts; p++) b.ready_rate[p] = 0.4 + 0.2 * p;
  test_traffic(b, 20000);
  if (stop_on_failure(b)) return 1;
  for (int p = 0; p < kPorts; p++) b.ready_rate[p] = 1.0;
  test_traffic(b, 5000);
  if (stop_on_failure(b)) return 1;
  test_backpressure(b);
  if (stop_on_failure(b)) return 1;
  test_replace(b);
  if (stop_on_failure(b)) return 1;
  test_replace_at_pop(b);
  if (stop_on_failure(b)) return 1;
  test_room(b);
  if (stop_on_failure(b)) return 1;
  test_mixed_port(b);
  if (stop_on_failure(b)) return 1;
  test_full_rate(b);
  if (stop_on_failure(b)) return 1;
  test_all_lanes(b);
  if (stop_on_failure(b)) return 1;
  b.imm_all_lanes = true;
  test_traffic(b, 5000);
  if (stop_on_failure(b)) return 1;
  b.imm_all_lanes = false;
  test_reset(b, 4);
  if (stop_on_failure(b)) return 1;
  b.check(b.replaced > 0, "no ANYHIT record was replaced in place");
  b.check(!Verilated::threadContextp()->gotError(), "an assertion of the bound checker failed");
  std::printf("result: %d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
