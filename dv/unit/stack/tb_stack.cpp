// Traversal stack unit test against a C++ stack model and an AXI slave model
#include <verilated.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <limits>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_stack.h"

namespace {

constexpr int kSlots = 256;
constexpr int kRing = 8;
constexpr int kMaxBlocks = 32;
constexpr int kCtx = 16;
constexpr int kRunning = 1;
constexpr int kDraining = 2;
constexpr int kResetting = 3;
constexpr int kError = 4;
constexpr int kStMemError = 6;
constexpr int kStAborted = 9;
// Staging pool, landing gap and the top level's pick-to-push latency
constexpr int kStageBlocks = 40;
constexpr int kStageShare = 24;
// Cycles for new staging limits to be published after a change of weights
constexpr int kLimitSettle = 50;
constexpr int kGapDelay = 22;
// A returned block is in the ring this many cycles after its last read beat
constexpr int kFillLanding = 26;
// Liveness limits of the bench. A deep push waits at most the 511-cycle wait
// bound, and longer only while every block of its context is staged and waits
// for the slave. Only the directed cases wait here, with the default slave,
// and the run prints its longest waits so the margin stays visible.
constexpr int kStagingWait = 5000;
constexpr int kSettleWait = 20000;

int g_passed = 0;
int g_failed = 0;
uint32_t g_seed = 1;
int g_longest_staging = 0;
int g_longest_settle = 0;
int g_longest_landing = 0;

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

void set_field(uint32_t *words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t get_field(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

using Block = std::array<uint64_t, 8>;

// Reference stack of one slot: the whole stack, unbounded, and the ring and
// block split that the specification fixes for the memory traffic
struct SlotModel {
  std::vector<uint64_t> entries;
  bool boundary_active = false;
  int boundary = 0;
  int ring = 0;
  int ctx = 0;
  int spills_out = 0;      // spilled blocks whose write has not responded
  bool spill_failed = false;
  int wait = 0;            // 0 none, 1 waiting for a fill, 2 fill read taken
  uint32_t cull = 0;
  bool fill_error = false;
  int blocks() const { return int(entries.size() - ring) / kRing; }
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

// One spill write as the slave sees it
struct Write {
  int id = 0;
  uint64_t addr = 0;
  int user = 0;
  bool have_aw = false;
  std::array<uint32_t, 16> data{};
  int beats = 0;
  int64_t due = 0;
  bool error = false;
  int slot = -1;
};

struct Read {
  int id = 0;
  uint64_t addr = 0;
  int slot = -1;
  int64_t due = 0;
  int beat = 0;
  bool error = false;
  std::array<uint32_t, 16> data{};
};

struct Bench {
  Vtb_stack *top;
  std::mt19937 rng;
  std::vector<SlotModel> model;
  std::deque<std::pair<int64_t, PopResult>> expected;  // due cycle, result
  std::vector<PopResult> final_result;                 // per slot, for pops that fill
  std::vector<bool> final_pending;
  std::deque<std::pair<int, uint32_t>> pop_queue;      // slot, cull
  bool pop_staged = false;
  int staged_slot = 0;
  uint32_t staged_cull = 0;
  std::vector<std::deque<std::pair<int, Block>>> spill_expect;  // per slot: block, data
  int64_t cycle = 0;
  int errors = 0;
  int64_t pops_checked = 0;
  int64_t spills_checked = 0;
  int64_t fills_checked = 0;
  std::string first_error;

  // Configuration
  std::array<int, kCtx> ctx_state{};
  std::array<uint64_t, kCtx> spill_base{};
  std::array<int, kCtx> cap{};
  std::array<int, kCtx> weight{};

  // Admission's effective weight. The bench admits no rays, so no context
  // holds a slot and it is the programmed weight.
  int effective(int c) const { return weight[c]; }
  std::deque<int> releases;  // released one cycle after the writeback, as box control does
  std::set<int64_t> gap_cycles;
  std::vector<int64_t> wresp_cycle = std::vector<int64_t>(kSlots, -1);
  std::vector<int64_t> ar_cycle = std::vector<int64_t>(kSlots, -1);
  std::vector<int64_t> repop_cycle = std::vector<int64_t>(kSlots, -1);
  std::vector<int64_t> written_cycle = std::vector<int64_t>(kSlots, -1);
  int64_t gaps = 0;

  // AXI slave
  std::map<uint64_t, std::array<uint32_t, 16>> memory;
  std::deque<Write> aw_queue;                    // addresses waiting for data
  std::deque<std::array<uint32_t, 16>> w_queue;  // data waiting for an address
  std::array<uint32_t, 16> w_current{};
  int w_beat = 0;
  std::vector<Write> b_pending;
  std::array<int64_t, 64> b_last{};
  std::vector<Read> r_pending;
  std::set<int> r_ids;
  std::set<uint64_t> write_error_addr;
  std::set<uint64_t> read_error_addr;
  int b_delay_min = 1, b_delay_max = 40;
  int r_delay_min = 2, r_delay_max = 30;
  double aw_ready_rate = 0.7, w_ready_rate = 0.7, ar_ready_rate = 0.7;
  std::vector<std::pair<int, int>> ends;    // slot, status
  std::vector<int> err_ctx_write;           // context of each write error report
  std::vector<int> err_ctx_read;
  int64_t fill_reads = 0;
  int64_t max_fill_wait = 0;
  std::vector<int64_t> fill_ar_cycle;
  std::vector<int64_t> cull_until = std::vector<int64_t>(kSlots, -1);
  std::array<int, kCtx> state_before{};       // states driven in the previous cycle
  std::array<int64_t, kCtx> stop_cycle{};     // first cycle of the current stop
  std::vector<int64_t> last_beat = std::vector<int64_t>(kSlots, 0);
  bool ar_seen = false;
  double write_error_rate = 0.0, read_error_rate = 0.0;

  explicit Bench(VerilatedContext *context, uint32_t seed)
      : top(new Vtb_stack(context)),
        rng(seed),
        model(kSlots),
        final_result(kSlots),
        final_pending(kSlots, false),
        spill_expect(kSlots),
        fill_ar_cycle(kSlots, 0) {
    for (int c = 0; c < kCtx; c++) {
      ctx_state[c] = kRunning;
      state_before[c] = kRunning;
      spill_base[c] = ((uint64_t(rng()) << 16) ^ rng()) & 0xfffffffff800ull;
      cap[c] = 8;
      weight[c] = 1;
    }
    idle();
    drive_config();
  }
  ~Bench() {
    top->final();
    delete top;
  }

  void error(const std::string &text) {
    if (errors++ == 0) first_error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  // A design that has stopped would make every later case wait out its limit
  // again, and some cases loop until a push lands, so the run ends here.
  [[noreturn]] void watchdog(const std::string &text) {
    std::printf("stack: WATCHDOG seed %u, cycle %lld: %s\n", g_seed, (long long)cycle,
                text.c_str());
    std::printf("stack: %d passed, %d failed\n", g_passed, g_failed + 1);
    std::fflush(stdout);
    std::exit(1);
  }

  void drive_config() {
    uint64_t state = 0;
    for (int c = 0; c < kCtx; c++) state |= uint64_t(ctx_state[c] & 7) << (3 * c);
    top->s_ctx_state = state;
    for (int c = 0; c < kCtx; c++) {
      set_field(top->s_ctx_spill.data(), 48 * c, 48, spill_base[c]);
      set_field(top->s_ctx_cap.data(), 6 * c, 6, uint64_t(cap[c]));
      top->s_ctx_weight = (top->s_ctx_weight & ~(uint64_t(15) << (4 * c))) |
                          (uint64_t(weight[c] & 15) << (4 * c));
      top->s_ctx_effective = (top->s_ctx_effective & ~(uint64_t(15) << (4 * c))) |
                             (uint64_t(effective(c) & 15) << (4 * c));
    }
  }

  void idle() {
    top->s_init_valid = 0;
    top->s_push_valid = 0;
    top->s_mark_valid = 0;
    top->s_pop_valid = 0;
    top->s_reserve_valid = 0;
    top->s_release_valid = 0;
  }

  void clear_slave() {
    memory.clear();
    aw_queue.clear();
    w_queue.clear();
    w_beat = 0;
    b_pending.clear();
    b_last.fill(0);
    r_pending.clear();
    r_ids.clear();
  }

  void reset(int cycles) {
    top->rst_n = 0;
    idle();
    top->m_axi_awready = 0;
    top->m_axi_wready = 0;
    top->m_axi_bvalid = 0;
    top->m_axi_arready = 0;
    top->m_axi_rvalid = 0;
    for (int i = 0; i < cycles; i++) {
      top->clk = 0;
      top->eval();
      if (top->m_pop_valid || top->m_repop_valid || top->m_end_valid || top->s_pop_ready) {
        error("a valid or ready output is high in reset cycle " + std::to_string(i));
      }
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    for (auto &slot : model) slot = SlotModel();
    for (auto &queue : spill_expect) queue.clear();
    std::fill(final_pending.begin(), final_pending.end(), false);
    expected.clear();
    pop_queue.clear();
    pop_staged = false;
    releases.clear();
    gap_cycles.clear();
    clear_slave();
  }

  // Block address of a slot's block in its context's spill area
  uint64_t block_addr(int slot, int block) const {
    return (spill_base[model[slot].ctx] + uint64_t(slot) * 2048 + uint64_t(block) * 64) &
           0xffffffffffffull;
  }

  bool decode(uint64_t addr, int ctx, int &slot, int &block) const {
    uint64_t offset = (addr - spill_base[ctx]) & 0xffffffffffffull;
    slot = int(offset >> 11);
    block = int((offset >> 6) & 31);
    return offset < uint64_t(kSlots) * 2048 && (addr & 63) == 0;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  int between(int lo, int hi) { return lo + int(rng() % uint32_t(hi - lo + 1)); }

  // Slave outputs for this cycle, before the design is evaluated
  void slave_drive() {
    top->m_axi_awready = chance(aw_ready_rate);
    top->m_axi_wready = chance(w_ready_rate);
    top->m_axi_arready = chance(ar_ready_rate);

    // One response of any ID, the oldest of its own ID
    top->m_axi_bvalid = 0;
    std::vector<int> ready_b;
    for (size_t i = 0; i < b_pending.size(); i++) {
      if (b_pending[i].due > cycle) continue;
      bool oldest = true;
      for (size_t j = 0; j < b_pending.size(); j++) {
        if (j != i && b_pending[j].id == b_pending[i].id && b_pending[j].due < b_pending[i].due) {
          oldest = false;
        }
      }
      if (oldest) ready_b.push_back(int(i));
    }
    b_send = -1;
    if (!ready_b.empty()) {
      b_send = ready_b[rng() % ready_b.size()];
      top->m_axi_bvalid = 1;
      top->m_axi_bid = b_pending[b_send].id;
      top->m_axi_bresp = b_pending[b_send].error ? 2 : 0;
    }

    // One read beat of any due read, so beats of different IDs interleave
    top->m_axi_rvalid = 0;
    std::vector<int> ready_r;
    for (size_t i = 0; i < r_pending.size(); i++) {
      if (r_pending[i].due <= cycle) ready_r.push_back(int(i));
    }
    r_send = -1;
    if (!ready_r.empty()) {
      r_send = ready_r[rng() % ready_r.size()];
      Read &read = r_pending[r_send];
      top->m_axi_rvalid = 1;
      top->m_axi_rid = read.id;
      top->m_axi_rlast = read.beat == 1;
      top->m_axi_rresp = read.error ? 2 : 0;
      for (int w = 0; w < 8; w++) top->m_axi_rdata[w] = read.data[8 * read.beat + w];
    }
  }
  int b_send = -1;
  int r_send = -1;
  std::vector<int> write_ctx;        // AWUSER of every write address, in order
  std::vector<uint64_t> write_addr;  // and the address

  // Handshakes of this cycle, after the design is evaluated
  void slave_sample() {
    if (top->m_axi_awvalid && top->m_axi_awready) {
      write_ctx.push_back(int(top->m_axi_awuser));
      write_addr.push_back(top->m_axi_awaddr);
      Write write;
      write.id = top->m_axi_awid;
      write.addr = top->m_axi_awaddr;
      write.user = top->m_axi_awuser;
      write.have_aw = true;
      if (top->m_axi_awlen != 1 || top->m_axi_awsize != 5 || top->m_axi_awburst != 1) {
        error("write burst shape len " + std::to_string(top->m_axi_awlen));
      }
      aw_queue.push_back(write);
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      for (int w = 0; w < 8; w++) w_current[8 * w_beat + w] = top->m_axi_wdata[w];
      if (bool(top->m_axi_wlast) != (w_beat == 1)) error("WLAST on beat " + std::to_string(w_beat));
      w_beat ^= 1;
      if (w_beat == 0) w_queue.push_back(w_current);
    }
    while (!aw_queue.empty() && !w_queue.empty()) {
      Write write = aw_queue.front();
      aw_queue.pop_front();
      write.data = w_queue.front();
      w_queue.pop_front();
      complete_write(write);
    }
    if (b_send >= 0) {
      if (!top->m_axi_bready) error("BREADY low");
      respond_write(b_pending[b_send]);
      b_pending.erase(b_pending.begin() + b_send);
    }
    // A fill is issued by the master in the cycle before ARVALID rises
    if (top->m_axi_arvalid && !ar_seen) {
      int user = top->m_axi_aruser;
      if (state_before[user] != kRunning && state_before[user] != kDraining) {
        error("fill issued for context " + std::to_string(user) + " in state " +
              std::to_string(state_before[user]));
      }
      ar_seen = true;
    }
    if (top->m_axi_arvalid && top->m_axi_arready) {
      accept_read();
      ar_seen = false;
    }
    if (r_send >= 0) {
      if (!top->m_axi_rready) error("RREADY low");
      Read &read = r_pending[r_send];
      read.beat++;
      if (read.beat == 2 && read.slot >= 0) last_beat[read.slot] = cycle;
      if (read.beat == 2) {
        r_ids.erase(read.id);
        r_pending.erase(r_pending.begin() + r_send);
      }
    }
  }

  void complete_write(Write &write) {
    int slot, block;
    if (!decode(write.addr, write.user, slot, block)) {
      error("write " + hex(write.addr) + " outside context " + std::to_string(write.user) +
            "'s spill area");
      return;
    }
    write.slot = slot;
    if (write.id != slot % 32) {
      error("write of slot " + std::to_string(slot) + " on ID " + std::to_string(write.id));
    }
    if (model[slot].ctx != write.user) {
      error("write of slot " + std::to_string(slot) + " with AWUSER " + std::to_string(write.user));
    }
    auto &queue = spill_expect[slot];
    if (queue.empty()) {
      error("unexpected write of slot " + std::to_string(slot) + " block " + std::to_string(block));
    } else {
      // Blocks of one slot may leave the pool in any order
      auto match = queue.begin();
      while (match != queue.end() && match->first != block) ++match;
      if (match == queue.end()) match = queue.begin();
      auto want = *match;
      queue.erase(match);
      int differ = want.first == block ? -1 : 0;
      for (int i = 0; i < 8 && differ < 0; i++) {
        uint64_t got = uint64_t(write.data[2 * i]) | (uint64_t(write.data[2 * i + 1]) << 32);
        if (got != want.second[i]) differ = i;
      }
      if (differ >= 0) {
        uint64_t got = uint64_t(write.data[2 * differ]) |
                       (uint64_t(write.data[2 * differ + 1]) << 32);
        error("slot " + std::to_string(slot) + " wrote block " + std::to_string(block) +
              ", expected block " + std::to_string(want.first) + " with entry " +
              std::to_string(differ) + " " + hex(want.second[differ]) + ", got " + hex(got));
      }
      spills_checked++;
    }
    write.error = write_error_addr.count(write.addr) != 0;
    if (write.error) write_error_addr.erase(write.addr);
    int64_t due = cycle + between(b_delay_min, b_delay_max);
    due = std::max(due, b_last[write.id] + 1);
    b_last[write.id] = due;
    write.due = due;
    b_pending.push_back(write);
  }

  // The write lands in memory with its response
  void respond_write(const Write &write) {
    if (!write.error) memory[write.addr] = write.data;
    if (write.slot >= 0) {
      SlotModel &slot = model[write.slot];
      wresp_cycle[write.slot] = cycle;
      slot.spills_out--;
      if (write.error) slot.spill_failed = true;
    }
  }

  void accept_read() {
    Read read;
    read.id = top->m_axi_arid;
    read.addr = top->m_axi_araddr;
    int user = top->m_axi_aruser;
    if (read.id < 32 || read.id > 39) error("fill on read ID " + std::to_string(read.id));
    if (r_ids.count(read.id)) error("read ID " + std::to_string(read.id) + " reused");
    r_ids.insert(read.id);
    if (top->m_axi_arlen != 1) error("read burst length");
    int slot, block;
    if (!decode(read.addr, user, slot, block)) {
      error("fill " + hex(read.addr) + " outside context " + std::to_string(user) +
            "'s spill area");
      return;
    }
    read.slot = slot;
    SlotModel &model_slot = model[slot];
    std::string where = "slot " + std::to_string(slot) + " block " + std::to_string(block);
    if (model_slot.ctx != user) error("fill of " + where + " with ARUSER " + std::to_string(user));
    if (model_slot.wait != 1) error("fill of " + where + " that is not waiting for one");
    if (block != model_slot.blocks() - 1) {
      error("fill of " + where + ", top block is " + std::to_string(model_slot.blocks() - 1));
    }
    if (model_slot.spills_out != 0) {
      error("fill of " + where + " overtakes " + std::to_string(model_slot.spills_out) +
            " spill writes");
    }
    if (model_slot.spill_failed) error("fill of " + where + " after its spill write failed");
    model_slot.wait = 2;
    ar_cycle[slot] = cycle;
    fill_reads++;
    max_fill_wait = std::max(max_fill_wait, cycle - fill_ar_cycle[slot]);
    read.error = read_error_addr.count(read.addr) != 0;
    if (read.error) {
      read_error_addr.erase(read.addr);
      model_slot.fill_error = true;
    }
    auto it = memory.find(read.addr);
    if (it != memory.end()) {
      read.data = it->second;
    } else if (!read.error) {
      error("fill of " + where + " that memory never received");
    }
    read.due = cycle + between(r_delay_min, r_delay_max);
    r_pending.push_back(read);
  }

  // Compare the outputs of this cycle, then clock
  void step() {
    if (!pop_staged && !pop_queue.empty()) {
      pop_staged = true;
      staged_slot = pop_queue.front().first;
      staged_cull = pop_queue.front().second;
      pop_queue.pop_front();
    }
    top->s_pop_valid = pop_staged;
    top->s_pop_slot = staged_slot;
    top->s_pop_cull = staged_cull;
    drive_config();
    slave_drive();
    top->clk = 0;
    top->eval();

    if (std::getenv("STACK_TRACE")) {
      std::printf("%lld push %d/%d ovf %d pop %d/%d rdy %d res %d/%d f%d repop %d/%d end %d aw %d "
                  "w %d b %d ar %d r %d\n",
                  (long long)cycle, top->s_push_valid, top->s_push_slot, top->m_push_overflow,
                  top->s_pop_valid, top->s_pop_slot, top->s_pop_ready, top->m_pop_valid,
                  top->m_pop_slot, top->m_pop_found, top->m_repop_valid, top->m_repop_slot,
                  top->m_end_valid, top->m_axi_awvalid && top->m_axi_awready,
                  top->m_axi_wvalid && top->m_axi_wready, top->m_axi_bvalid,
                  top->m_axi_arvalid && top->m_axi_arready, top->m_axi_rvalid);
    }
    if (pop_staged && top->s_pop_ready) {
      accept_pop(staged_slot, staged_cull);
      pop_staged = false;
    }
    bool due = !expected.empty() && expected.front().first == cycle;
    if (top->m_pop_valid != due) {
      error("pop valid " + std::to_string(top->m_pop_valid) + ", expected " +
            std::to_string(due) + (top->m_pop_valid ? " slot " + std::to_string(top->m_pop_slot)
                                                      : std::string()));
    }
    if (due) {
      const PopResult &want = expected.front().second;
      bool same = top->m_pop_slot == uint32_t(want.slot) && top->m_pop_found == want.found &&
                  top->m_pop_to_world == want.to_world &&
                  (!want.found || top->m_pop_entry == want.entry);
      if (!same) {
        error("slot " + std::to_string(want.slot) + ": expected found " +
              std::to_string(want.found) + " entry " + hex(want.entry) + " to_world " +
              std::to_string(want.to_world) + ", got slot " + std::to_string(top->m_pop_slot) +
              " found " + std::to_string(top->m_pop_found) + " entry " +
              hex(top->m_pop_entry) + " to_world " + std::to_string(top->m_pop_to_world));
      }
      pops_checked++;
      expected.pop_front();
    }
    if (top->m_gap_valid) {
      gap_cycles.insert(cycle + kGapDelay);
      gaps++;
    }
    for (int t = 0; t < 8; t++) {
      if ((top->m_land_written >> t) & 1) written_cycle[(top->m_land_slots >> (8 * t)) & 0xff] = cycle;
    }
    if (top->m_repop_valid) landed(top->m_repop_slot);
    if (top->m_end_valid) ended(top->m_end_slot, top->m_end_status);
    if (top->m_err_valid) {
      if (top->m_err_write) {
        err_ctx_write.push_back(top->m_err_ctx);
      } else {
        err_ctx_read.push_back(top->m_err_ctx);
      }
    }
    slave_sample();

    top->clk = 1;
    top->eval();
    for (int c = 0; c < kCtx; c++) {
      bool was = state_before[c] == kRunning || state_before[c] == kDraining;
      bool now = ctx_state[c] == kRunning || ctx_state[c] == kDraining;
      if (was && !now) stop_cycle[c] = cycle;
      state_before[c] = ctx_state[c];
    }
    cycle++;
    idle();
    if (!releases.empty()) {
      top->s_release_valid = 1;
      top->s_release_slot = releases.front();
      releases.pop_front();
    }
  }

  // Box issue leaves no writeback in the cycle that a landing asked for
  bool gap_now() const { return gap_cycles.count(cycle) != 0; }

  void accept_pop(int slot, uint32_t cull_bits) {
    SlotModel &m = model[slot];
    cull_until[slot] = cycle + 1;
    float cull = as_float(cull_bits);
    if (m.wait != 0) error("pop of slot " + std::to_string(slot) + " while it waits for a fill");
    if (!final_pending[slot]) {
      SlotModel copy = m;
      final_result[slot] = model_pop(copy, slot, cull);
    }
    // Ring entries from the top, as the specification splits the stack
    int base = int(m.entries.size()) - m.ring;
    bool in_ring = false;
    for (int p = int(m.entries.size()) - 1; p >= base; p--) {
      if (!(cull < entry_distance(m.entries[p]))) {
        in_ring = true;
        break;
      }
    }
    int blocks = m.blocks();
    if (in_ring || blocks == 0) {
      PopResult result = model_pop(m, slot, cull);
      if (final_pending[slot]) {
        const PopResult &first = final_result[slot];
        if (first.found != result.found || first.entry != result.entry ||
            first.to_world != result.to_world) {
          error("slot " + std::to_string(slot) + ": ring model and unbounded model disagree");
        }
      }
      m.ring = int(m.entries.size()) - blocks * kRing;
      final_pending[slot] = false;
      expected.push_back({cycle + 2, result});
    } else {
      m.entries.resize(size_t(blocks * kRing));
      m.ring = 0;
      m.wait = 1;
      m.cull = cull_bits;
      final_pending[slot] = true;
      fill_ar_cycle[slot] = cycle;
      if (chance(read_error_rate)) read_error_addr.insert(block_addr(slot, blocks - 1));
    }
  }

  void landed(int slot) {
    SlotModel &m = model[slot];
    if (m.wait != 2 || m.fill_error) {
      error("slot " + std::to_string(slot) + " popped again without a good fill");
      return;
    }
    // The stack looks at the context two cycles after the last read beat
    bool stopped = ctx_state[m.ctx] != kRunning && ctx_state[m.ctx] != kDraining;
    if (stopped && stop_cycle[m.ctx] <= last_beat[slot] + 2) {
      error("slot " + std::to_string(slot) + " filled for a stopped context");
    }
    if (written_cycle[slot] <= last_beat[slot]) {
      error("slot " + std::to_string(slot) + " popped again before its block was written");
    }
    int landing = int(written_cycle[slot] - last_beat[slot]);
    g_longest_landing = std::max(g_longest_landing, landing);
    if (landing > kFillLanding) {
      error("slot " + std::to_string(slot) + " block in the ring " + std::to_string(landing) +
            " cycles after its last read beat");
    }
    m.wait = 0;
    m.ring = kRing;
    repop_cycle[slot] = cycle;
    fills_checked++;
    pop_queue.push_front({slot, m.cull});
  }

  void ended(int slot, int status) {
    SlotModel &m = model[slot];
    ends.push_back({slot, status});
    bool stopped = ctx_state[m.ctx] != kRunning && ctx_state[m.ctx] != kDraining;
    bool allowed = m.wait != 0 &&
                   ((status == kStMemError && (m.fill_error || m.spill_failed)) ||
                    (status == kStAborted && stopped));
    if (!allowed) {
      error("slot " + std::to_string(slot) + " ended with status " + std::to_string(status) +
            " (wait " + std::to_string(m.wait) + ", fill error " + std::to_string(m.fill_error) +
            ", spill failed " + std::to_string(m.spill_failed) + ", stopped " +
            std::to_string(stopped) + ")");
    }
    m.wait = 0;
    m.entries.clear();
    m.ring = 0;
    final_pending[slot] = false;
  }

  // Requests are staged for the next step
  bool push(int slot, const std::vector<uint64_t> &entries) {
    while (gap_now()) step();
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
    SlotModel &m = model[slot];
    int count = int(entries.size());
    bool spill = m.ring + count > kRing;
    bool overflow = spill && m.blocks() == kMaxBlocks;
    if (top->m_push_overflow != overflow) {
      error("slot " + std::to_string(slot) + ": push of " + std::to_string(count) +
            " at ring depth " + std::to_string(m.ring) + " with " + std::to_string(m.blocks()) +
            " blocks, overflow " + std::to_string(top->m_push_overflow) + ", expected " +
            std::to_string(overflow));
    }
    if (!overflow) {
      int block = m.blocks();
      for (uint64_t entry : entries) m.entries.push_back(entry);
      if (spill) {
        Block data;
        for (int i = 0; i < 8; i++) data[i] = m.entries[size_t(block * kRing + i)];
        spill_expect[slot].push_back({block, data});
        m.spills_out++;
        if (chance(write_error_rate)) write_error_addr.insert(block_addr(slot, block));
        m.ring = m.ring + count - kRing;
      } else {
        m.ring += count;
      }
    }
    return overflow;
  }

  void pop(int slot, uint32_t cull_bits) { pop_queue.push_back({slot, cull_bits}); }

  void mark(int slot) {
    top->s_mark_valid = 1;
    top->s_mark_slot = slot;
    model[slot].boundary_active = true;
    model[slot].boundary = int(model[slot].entries.size());
  }

  void init(int slot, int ctx = 0) {
    top->s_init_valid = 1;
    top->s_init_slot = slot;
    top->s_init_ctx = ctx;
    SlotModel fresh;
    fresh.ctx = ctx;
    fresh.spills_out = model[slot].spills_out;
    model[slot] = fresh;
    final_pending[slot] = false;
  }

  void reserve(int slot) {
    top->s_reserve_valid = 1;
    top->s_reserve_slot = slot;
  }

  void release(int slot) { releases.push_back(slot); }

  bool deep(int slot) {
    top->clk = 0;
    top->eval();
    return (top->m_deep[slot / 32] >> (slot % 32)) & 1;
  }

  bool deep_ok(int ctx) {
    top->clk = 0;
    top->eval();
    return (top->m_deep_ok >> ctx) & 1;
  }

  int ctx_blocks(int ctx) {
    top->clk = 0;
    top->eval();
    return int(get_field(top->m_ctx_blocks.data(), 6 * ctx, 6));
  }

  int ctx_fills(int ctx) {
    top->clk = 0;
    top->eval();
    return int(get_field(top->m_ctx_fills.data(), 6 * ctx, 6));
  }

  // Blocks a context may hold: its share floor(24 e / W) + 1, with e its
  // effective weight, and its part of the idle blocks by largest remainders,
  // ties to the lower context
  int stage_limit(int ctx) const {
    auto runs = [&](int c) { return ctx_state[c] == kRunning || ctx_state[c] == kDraining; };
    int sum = 0;
    for (int c = 0; c < kCtx; c++) {
      if (runs(c)) sum += effective(c);
    }
    if (sum == 0 || !runs(ctx)) return 0;
    int idle = kStageBlocks;
    for (int c = 0; c < kCtx; c++) {
      if (runs(c)) idle -= kStageShare * effective(c) / sum + 1;
    }
    int extra = idle;
    std::vector<std::pair<int, int>> order;  // (-remainder, context)
    for (int c = 0; c < kCtx; c++) {
      if (!runs(c)) continue;
      extra -= idle * effective(c) / sum;
      order.push_back({-(idle * effective(c) % sum), c});
    }
    std::sort(order.begin(), order.end());
    int bonus = 0;
    for (int k = 0; k < extra; k++) {
      if (order[k].second == ctx) bonus = 1;
    }
    return kStageShare * effective(ctx) / sum + 1 + idle * effective(ctx) / sum + bonus;
  }

  bool spill_busy(int slot) {
    top->clk = 0;
    top->eval();
    return (top->m_spill_busy[slot / 32] >> (slot % 32)) & 1;
  }

  // A stopped context drops its staged blocks, which the slave never sees. The
  // stack's count falls only after the slave's response, so a count of zero
  // with writes still expected means they were dropped.
  void forget_dropped(int slot) {
    SlotModel &m = model[slot];
    bool stopped = ctx_state[m.ctx] != kRunning && ctx_state[m.ctx] != kDraining;
    if (!stopped || m.spills_out == 0 || spill_busy(slot)) return;
    for (auto &w : b_pending) {
      if (w.slot == slot) return;
    }
    dropped_blocks += int(spill_expect[slot].size());
    spill_expect[slot].clear();
    m.spills_out = 0;
    m.spill_failed = true;
  }
  int dropped_blocks = 0;

  // A push that may spill: wait for the staging, reserve it, push with the release
  bool push_reserved(int slot, const std::vector<uint64_t> &entries, int limit = kStagingWait) {
    int ctx = model[slot].ctx;
    if (deep(slot) != (model[slot].ring >= 6)) {
      error("slot " + std::to_string(slot) + " deep flag " + std::to_string(deep(slot)) +
            " at ring depth " + std::to_string(model[slot].ring));
    }
    if (model[slot].ring >= 6) {
      int waited = 0;
      while (!deep_ok(ctx)) {
        step();
        if (++waited > limit) {
          watchdog("staging of context " + std::to_string(ctx) + " not free after " +
                   std::to_string(limit) + " cycles");
        }
      }
      g_longest_staging = std::max(g_longest_staging, waited);
      reserve(slot);
      step();
      bool overflow = push(slot, entries);
      release(slot);
      return overflow;
    }
    return push(slot, entries);
  }

  // Run until every pop has answered and every fill has landed or ended
  void settle(int limit = kSettleWait, bool writes = false) {
    for (int i = 0; i < limit; i++) {
      bool busy = pop_staged || !pop_queue.empty() || !expected.empty();
      for (auto &m : model) busy |= m.wait != 0;
      if (writes) {
        busy |= !b_pending.empty() || !r_pending.empty();
        for (auto &queue : spill_expect) busy |= !queue.empty();
      }
      if (!busy) {
        g_longest_settle = std::max(g_longest_settle, i);
        for (int k = 0; k < 4; k++) step();
        return;
      }
      step();
    }
    watchdog("stack did not settle in " + std::to_string(limit) + " cycles");
  }

  // Pop until the slot is empty, with an infinite culling distance
  int pop_all(int slot) {
    int count = 0;
    while (!model[slot].entries.empty()) {
      pop(slot, 0x7f800000u);
      settle();
      count++;
    }
    pop(slot, 0x7f800000u);
    settle();
    return count;
  }

  void drain() {
    for (int i = 0; i < 3; i++) step();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }
};

const uint32_t kPlusInf = 0x7f800000u;
const uint32_t kMinusInf = 0xff800000u;

std::string summary(const Bench &bench, const std::string &text) {
  return bench.errors ? bench.first_error : text;
}

// Pushes of one to three entries, popped back in order
void test_three_entry_pushes(VerilatedContext *context) {
  Bench bench(context, g_seed);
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
        summary(bench, "3 + 3 + 2 entries popped back top first, then an empty pop"));
}

// The ninth entry spills the first eight as block 0, and popping reads it back
void test_ninth_entry(VerilatedContext *context) {
  Bench bench(context, g_seed + 1);
  bench.reset(3);
  auto entry = [](int i) { return make_entry(i, 0, round_down_19(as_bits(float(i)))); };
  bench.init(9, 2);
  bench.step();
  bench.push(9, {entry(1), entry(2), entry(3)});
  bench.step();
  bench.push(9, {entry(4), entry(5), entry(6)});
  bench.step();
  bench.push_reserved(9, {entry(7), entry(8)});
  bench.step();
  int overflows = bench.push_reserved(9, {entry(9)});
  bench.step();
  bench.settle(20000, true);
  bool one_block = bench.spills_checked == 1 && bench.model[9].ring == 1;
  int popped = bench.pop_all(9);
  check(bench.errors == 0 && overflows == 0 && one_block && popped == 9 &&
            bench.fills_checked == 1,
        "ninth entry spills",
        summary(bench, "eight entries written as block 0 at the spill base of context 2, "
                       "nine pops through one fill"));
}

// Pushes of one to three entries onto rings of six to eight entries
void test_boundary_pushes(VerilatedContext *context) {
  Bench bench(context, g_seed + 2);
  bench.reset(3);
  int cases = 0;
  const int slot = 77;
  for (int depth = 6; depth <= 8; depth++) {
    for (int count = 1; count <= 3; count++) {
      for (int below = 0; below <= 2; below++) {
        bench.init(slot, 5);
        bench.step();
        int value = 1;
        auto fresh = [&]() {
          value++;
          return make_entry(0x100 * depth + value, value % 10, round_down_19(as_bits(float(value))));
        };
        // Each block below: the ring up to eight, then one entry that spills it
        auto push_to = [&](int ring) {
          while (bench.model[slot].ring < ring) {
            int n = std::min(ring - bench.model[slot].ring, 1 + int(bench.rng() % 3));
            std::vector<uint64_t> entries;
            for (int i = 0; i < n; i++) entries.push_back(fresh());
            bench.push_reserved(slot, entries);
            bench.step();
          }
        };
        for (int b = 0; b < below; b++) {
          push_to(8);
          bench.push_reserved(slot, {fresh()});
          bench.step();
        }
        push_to(depth);
        bench.settle();
        bool at_depth = bench.model[slot].ring == depth && bench.model[slot].blocks() == below;
        if (!at_depth) bench.error("stack not built to the case");
        std::vector<uint64_t> entries;
        for (int i = 0; i < count; i++) {
          entries.push_back(make_entry(0x9000 + value, 3, round_down_19(as_bits(float(value)))));
          value++;
        }
        bench.push_reserved(slot, entries);
        bench.step();
        bench.settle();
        bench.pop_all(slot);
        bench.settle(20000, true);
        cases++;
      }
    }
  }
  check(bench.errors == 0 && cases == 27, "pushes across the ring boundary",
        summary(bench, std::to_string(cases) + " stacks with 0 to 2 blocks below, rings of 6 "
                       "to 8, pushes of 1 to 3, " + std::to_string(bench.spills_checked) +
                       " blocks written, " + std::to_string(bench.fills_checked) + " filled"));
}

// 32 blocks and a full ring, then the push that needs block 33 is refused
void test_overflow(VerilatedContext *context) {
  Bench bench(context, g_seed + 3);
  bench.reset(3);
  const int slot = 130;
  bench.init(slot, 7);
  bench.step();
  int value = 0;
  auto next = [&]() {
    value++;
    return make_entry(uint32_t(value), uint32_t(value % 10), round_down_19(as_bits(float(value))));
  };
  int overflows = 0;
  while (bench.model[slot].blocks() < kMaxBlocks || bench.model[slot].ring < kRing) {
    int n = 1 + int(bench.rng() % 3);
    if (bench.model[slot].blocks() == kMaxBlocks) n = std::min(n, kRing - bench.model[slot].ring);
    std::vector<uint64_t> entries;
    for (int i = 0; i < n; i++) entries.push_back(next());
    overflows += bench.push_reserved(slot, entries);
    bench.step();
  }
  bench.settle();
  size_t full = bench.model[slot].entries.size();
  int refused = 0;
  refused += bench.push_reserved(slot, {next()});
  bench.step();
  refused += bench.push_reserved(slot, {next(), next(), next()});
  bench.step();
  bench.settle();
  int popped = bench.pop_all(slot);
  check(bench.errors == 0 && overflows == 0 && refused == 2 && full == 264 && popped == 264 &&
            bench.fills_checked == 32,
        "32 blocks then overflow",
        summary(bench, "264 entries held (32 blocks and the ring), pushes needing block 33 "
                       "refused, all 264 popped back through 32 fills"));
}

// Culling distances equal to, and one unit above and below, the entry distance
void test_cull_boundary(VerilatedContext *context) {
  Bench bench(context, g_seed + 5);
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
        summary(bench, std::to_string(cases) +
                           " pops with the culling distance equal, one FP32 unit and one 19-bit "
                           "unit above and below the entry distance"));
}

// Instance boundary: pops above it stay in object space, the first one below returns to world
void test_boundary(VerilatedContext *context) {
  Bench bench(context, g_seed + 6);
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
  bool ring_ok = bench.errors == 0 && bench.pops_checked == 4;

  // The same with the boundary in a spilled block: world entries 0 to 9,
  // object entries 10 to 19, and a pop that culls the object ring and block 1
  bench.init(slot, 3);
  bench.step();
  int value = 0;
  for (int i = 0; i < 10; i++) {
    bench.push_reserved(slot, {entry(++value, 1.0f)});
    bench.step();
  }
  bench.mark(slot);
  bench.step();
  for (int i = 0; i < 10; i++) {
    bench.push_reserved(slot, {entry(++value, 9.0f)});
    bench.step();
  }
  bench.settle();
  bench.pop(slot, as_bits(5.0f));
  bench.settle();
  bool crossed = bench.model[slot].entries.size() == 9 && !bench.model[slot].boundary_active;
  bench.pop_all(slot);
  check(ring_ok && crossed && bench.errors == 0, "instance boundary",
        summary(bench, "object pops keep the boundary, the crossing pop returns to world, also "
                       "when the crossing pop fills two blocks"));
}

// Deep flag, reservations against the pool rule and release by the reserving slot
void test_reservation(VerilatedContext *context) {
  Bench bench(context, g_seed + 7);
  bench.reset(3);
  bench.run(kLimitSettle);
  const int slot = 40, other = 41, third = 42;
  bench.init(slot, 12);
  bench.step();
  bench.init(other, 12);
  bench.step();
  bench.init(third, 12);
  bench.step();
  auto entry = [](int i) { return make_entry(i, 1, round_down_19(as_bits(float(i)))); };
  for (int s : {slot, other, third}) {
    bench.push(s, {entry(1), entry(2), entry(3)});
    bench.step();
    bench.push(s, {entry(4), entry(5)});
    bench.step();
  }
  bool shallow = !bench.deep(slot) && bench.deep_ok(12);
  for (int s : {slot, other, third}) {
    bench.push(s, {entry(6)});
    bench.step();
  }
  bool deep = bench.deep(slot);
  // Sixteen running contexts of weight 1: two blocks each, and the eight idle
  // blocks go to contexts 0 to 7, whose remainders tie with the others'
  int limit = bench.stage_limit(12);
  bench.reserve(slot);
  bench.step();
  bool one = bench.deep_ok(12) && bench.ctx_blocks(12) == 1;
  bench.reserve(other);
  bench.step();
  bool held = !bench.deep_ok(12) && bench.deep_ok(13) && bench.ctx_blocks(12) == 2;
  bench.release(third);  // holds no reservation
  bench.run(2);
  bool still = !bench.deep_ok(12) && bench.ctx_blocks(12) == 2;
  bench.release(slot);  // writeback without a push
  bench.run(2);
  bool freed = bench.deep_ok(12) && bench.ctx_blocks(12) == 1;
  bench.release(other);
  bench.run(2);
  // A spilling push keeps its block until the AXI master takes the write,
  // which a context at a cap of zero holds back
  bench.cap[12] = 0;
  bench.reserve(slot);
  bench.step();
  bench.push(slot, {entry(7), entry(8), entry(9)});
  bench.release(slot);
  bench.step();
  for (int i = 0; i < 30; i++) bench.step();
  bool staged = bench.ctx_blocks(12) == 1 && bench.deep_ok(12);
  bench.reserve(other);
  bench.step();
  bool full_again = !bench.deep_ok(12);
  bench.release(other);
  bench.cap[12] = 8;
  int waited = 0;
  while (bench.ctx_blocks(12) != 0 && waited < 100) {
    bench.step();
    waited++;
  }
  bench.settle(20000, true);
  bench.pop_all(slot);
  check(bench.errors == 0 && limit == 2 && shallow && deep && one && held && still && freed &&
            staged && full_again && waited < 100,
        "staging reservation",
        summary(bench, "deep flag at six entries, two blocks per context of weight 1 among "
                       "sixteen, release by the reserving slot only, a staged block counts "
                       "until its write is taken (" + std::to_string(waited) +
                       " cycles after the cap is raised)"));
}

// Every context reaches its own limit of the pool whatever the others hold
void test_pool_shares(VerilatedContext *context) {
  Bench bench(context, g_seed + 17);
  bench.reset(3);
  struct Case {
    std::vector<int> weights;  // running contexts 0.., the rest disabled
  };
  std::vector<Case> cases = {{{15, 1}},
                             {{1, 15}},
                             {{15}},
                             {std::vector<int>(16, 1)},
                             {{15, 14, 13, 12, 11, 10, 9, 8, 7, 6, 5, 4, 3, 2, 1, 1}},
                             {{15, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}},
                             {{8, 8, 1}},
                             {{2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1}}};
  int checked = 0, most = 0, fewest = kStageBlocks;
  std::string detail;
  for (size_t k = 0; k < cases.size(); k++) {
    const Case &c = cases[k];
    for (int x = 0; x < kCtx; x++) {
      bool on = x < int(c.weights.size());
      bench.ctx_state[x] = on ? kRunning : 0;
      bench.weight[x] = on ? c.weights[x] : 1;
    }
    bench.run(kLimitSettle);
    // Each slot reserves once, so reserving slots never repeat
    int next_slot = 0, total = 0;
    std::vector<std::vector<int>> held(kCtx);
    // Contexts take blocks in turn, each up to its limit, so the last ones
    // find their share left by the others
    for (int x = 0; x < int(c.weights.size()); x++) {
      int want = bench.stage_limit(x);
      int got = 0;
      while (bench.deep_ok(x) && got < kStageBlocks) {
        int s = next_slot++;
        bench.init(s, x);
        bench.step();
        bench.reserve(s);
        bench.step();
        bench.step();
        held[x].push_back(s);
        got++;
      }
      total += got;
      checked++;
      if (got != want) {
        bench.error("case " + std::to_string(k) + ": context " + std::to_string(x) +
                    " of weight " + std::to_string(c.weights[x]) + " took " + std::to_string(got) +
                    " blocks, its limit is " + std::to_string(want));
      }
    }
    most = std::max(most, total);
    fewest = std::min(fewest, total);
    if (total > kStageBlocks) bench.error("pool overcommitted");
    for (auto &list : held) {
      for (int s : list) {
        bench.release(s);
        bench.step();
      }
    }
    bench.run(3);
    for (int x = 0; x < kCtx; x++) {
      if (bench.ctx_blocks(x) != 0) bench.error("blocks left after release");
    }
  }
  for (int x = 0; x < kCtx; x++) {
    bench.ctx_state[x] = kRunning;
    bench.weight[x] = 1;
  }
  size_t contexts = 0;
  for (auto &c : cases) contexts += c.weights.size();
  check(bench.errors == 0 && checked == int(contexts) && most == kStageBlocks &&
            fewest == kStageBlocks,
        "pool shares",
        summary(bench, std::to_string(cases.size()) + " weight sets, " + std::to_string(checked) +
                           " contexts taking blocks in turn each took exactly its share and its "
                           "part of the idle blocks, " + std::to_string(fewest) + " to " +
                           std::to_string(most) + " of 40 held"));
}

// Build a stack of the given size on a fresh slot
void build(Bench &bench, int slot, int ctx, int size, int &value) {
  bench.init(slot, ctx);
  bench.step();
  while (int(bench.model[slot].entries.size()) < size) {
    int n = std::min(3, size - int(bench.model[slot].entries.size()));
    std::vector<uint64_t> entries;
    for (int i = 0; i < n; i++) {
      value++;
      entries.push_back(make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value)))));
    }
    bench.push_reserved(slot, entries);
    bench.step();
  }
}

// Cap 1, one fill read out and a staged spill, the cap written to zero and then
// the context reset: the staged block is dropped and the reset can complete,
// while another context keeps filling
void test_reset_at_cap_zero(VerilatedContext *context) {
  Bench bench(context, g_seed + 18);
  bench.reset(3);
  const int ctx_a = 2, ctx_b = 3;
  const int a_fill = 20, a_spill = 21, b_fill = 22;
  int value = 0;
  bench.cap[ctx_a] = 1;
  build(bench, a_fill, ctx_a, 9, value);
  build(bench, a_spill, ctx_a, 8, value);
  build(bench, b_fill, ctx_b, 9, value);
  bench.settle(20000, true);
  bench.r_delay_min = 300;
  bench.r_delay_max = 300;
  bench.pop(a_fill, kMinusInf);
  int guard = 0;
  while (bench.model[a_fill].wait != 2 && guard++ < 1000) bench.step();
  bench.r_delay_min = 2;
  bench.r_delay_max = 30;
  value++;
  bench.push_reserved(a_spill, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
  bench.step();
  bench.run(20);
  bool staged = bench.ctx_blocks(ctx_a) == 1 && bench.spill_busy(a_spill);
  bench.cap[ctx_a] = 0;
  bench.run(20);
  bool still_staged = bench.ctx_blocks(ctx_a) == 1;
  // The other context fills while the staged write waits
  bench.pop(b_fill, kMinusInf);
  guard = 0;
  while (bench.fills_checked == 0 && guard++ < 500) bench.step();
  bool other_filled = bench.fills_checked == 1;
  bench.ctx_state[ctx_a] = kResetting;
  int drop_cycles = 0;
  while (bench.spill_busy(a_spill) && drop_cycles < 100) {
    bench.step();
    drop_cycles++;
  }
  // The dropped block never reaches memory
  bool dropped = !bench.spill_busy(a_spill) && bench.ctx_blocks(ctx_a) == 0 &&
                 bench.spill_expect[a_spill].size() == 1;
  bench.spill_expect[a_spill].clear();
  bench.model[a_spill].spills_out = 0;
  bench.model[a_spill].spill_failed = true;
  // The ray with the dropped block ends at its fill, the fill read out ends
  // when it returns
  bench.pop(a_spill, kMinusInf);
  bench.settle(2000);
  bench.run(10);
  int aborted = 0;
  for (auto &e : bench.ends) {
    aborted += (e.first == a_fill || e.first == a_spill) && e.second == kStAborted;
  }
  bool quiet = get_field(bench.top->m_ctx_outstanding.data(), 6 * ctx_a, 6) == 0 &&
               bench.ctx_fills(ctx_a) == 0 && bench.ctx_blocks(ctx_a) == 0 &&
               !bench.spill_busy(a_fill) && !bench.spill_busy(a_spill);
  bench.pop_all(b_fill);
  check(bench.errors == 0 && staged && still_staged && other_filled && dropped && aborted == 2 &&
            quiet,
        "reset at a cap of zero",
        summary(bench, "cap 1 with a fill read out and a staged spill, cap 0, then RESETTING: "
                       "the staged block dropped " + std::to_string(drop_cycles) +
                       " cycles after the reset without a write, both rays ABORTED, nothing "
                       "outstanding, the other context filled meanwhile"));
}

// A staged spill keeps one unit of a cap of 1, so a later fill of the same
// context waits for the spill to leave and be answered
void test_staged_spill_unit(VerilatedContext *context) {
  Bench bench(context, g_seed + 19);
  bench.reset(3);
  const int ctx = 6;
  const int first = 50, spiller = 51, second = 52;
  int value = 0;
  bench.cap[ctx] = 1;
  build(bench, first, ctx, 9, value);
  build(bench, spiller, ctx, 8, value);
  build(bench, second, ctx, 9, value);
  bench.settle(20000, true);
  bench.r_delay_min = 100;
  bench.r_delay_max = 100;
  bench.pop(first, kMinusInf);
  int guard = 0;
  while (bench.model[first].wait != 2 && guard++ < 1000) bench.step();
  bench.r_delay_min = 2;
  bench.r_delay_max = 30;
  value++;
  bench.push_reserved(spiller, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
  bench.step();
  bench.pop(second, kMinusInf);
  bench.settle(5000, true);
  bool order = bench.wresp_cycle[spiller] >= 0 && bench.ar_cycle[second] > bench.wresp_cycle[spiller];
  bench.pop_all(first);
  bench.pop_all(spiller);
  bench.pop_all(second);
  check(bench.errors == 0 && order && bench.fills_checked >= 2, "staged spill keeps a cap unit",
        summary(bench, "at a cap of 1 the staged spill leaves when the fill read out returns, "
                       "and the next fill of the context is read " +
                       std::to_string(bench.ar_cycle[second] - bench.wresp_cycle[spiller]) +
                       " cycles after the spill's response"));
}

// Staged writes should leave by weighted rotation over contexts. With weights
// 1 and 15, twenty blocks of context 1 are staged ahead of two of context 0
// while the write address channel is stalled. Once it opens, each block of
// context 0 must leave after at most 15 writes of context 1, where a rotation
// over the pool sends it behind every block staged before it.
void test_write_order(VerilatedContext *context) {
  Bench bench(context, g_seed + 31);
  bench.reset(3);
  const int light = 0, heavy = 1;
  for (int x = 0; x < kCtx; x++) bench.ctx_state[x] = (x == light || x == heavy) ? kRunning : 0;
  bench.weight[light] = 1;
  bench.weight[heavy] = 15;
  bench.cap[light] = 16;
  bench.cap[heavy] = 16;
  bench.run(3);
  int value = 0;
  std::vector<int> heavy_slots, light_slots;
  for (int i = 0; i < 20; i++) {
    build(bench, 100 + i, heavy, 8, value);
    heavy_slots.push_back(100 + i);
  }
  for (int i = 0; i < 2; i++) {
    build(bench, 140 + i, light, 8, value);
    light_slots.push_back(140 + i);
  }
  bench.settle(20000, true);
  bench.aw_ready_rate = 0.0;
  for (int s : heavy_slots) {
    value++;
    bench.push_reserved(s, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
    bench.step();
  }
  for (int s : light_slots) {
    value++;
    bench.push_reserved(s, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
    bench.step();
  }
  bench.run(20);
  int staged = bench.ctx_blocks(heavy) + bench.ctx_blocks(light);
  bench.write_ctx.clear();
  bench.aw_ready_rate = 1.0;
  bench.settle(20000, true);
  std::vector<int> light_at;
  for (size_t i = 0; i < bench.write_ctx.size(); i++) {
    if (bench.write_ctx[i] == light) light_at.push_back(int(i));
  }
  bool order = light_at.size() == 2 && bench.write_ctx.size() == 22;
  int most_ahead = 0, previous = -1;
  for (int at : light_at) {
    most_ahead = std::max(most_ahead, at - previous - 1);
    previous = at;
  }
  order = order && most_ahead <= 15;
  for (int s : heavy_slots) bench.pop_all(s);
  for (int s : light_slots) bench.pop_all(s);
  for (int x = 0; x < kCtx; x++) {
    bench.ctx_state[x] = kRunning;
    bench.weight[x] = 1;
    bench.cap[x] = 8;
  }
  check(bench.errors == 0 && order && staged >= 20, "staged writes by weight",
        summary(bench, std::to_string(staged) + " blocks staged behind a stalled write channel, "
                       "context 0's blocks left as writes " +
                       (light_at.size() == 2 ? std::to_string(light_at[0] + 1) + " and " +
                                                   std::to_string(light_at[1] + 1)
                                             : std::string("?")) +
                       " of " + std::to_string(bench.write_ctx.size()) + ", at most " +
                       std::to_string(most_ahead) + " writes of context 1 ahead of each"));
}

// A context's blocks leave in the order it staged them. With the write
// address channel stalled, the master buffers a first write and the next
// block is offered. The context's cap then falls to its count, so that offer
// is withdrawn, and a third block is staged in a pool entry above it. Once the
// cap is back, the withdrawn block must be written before the third.
void test_withdrawn_order(VerilatedContext *context) {
  Bench bench(context, g_seed + 33);
  bench.reset(3);
  const int ctx = 3;
  const std::vector<int> slots = {60, 61, 62};
  bench.cap[ctx] = 2;
  int value = 0;
  for (int s : slots) build(bench, s, ctx, 8, value);
  bench.settle(20000, true);
  bench.write_addr.clear();
  bench.aw_ready_rate = 0.0;
  auto spill = [&](int s) {
    value++;
    bench.push_reserved(s, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
    bench.step();
    bench.run(20);
  };
  spill(slots[0]);
  spill(slots[1]);
  bench.cap[ctx] = 1;
  bench.run(20);
  spill(slots[2]);
  bench.run(100);
  bench.cap[ctx] = 2;
  bench.aw_ready_rate = 1.0;
  bench.settle(20000, true);
  std::vector<int> order;
  for (uint64_t addr : bench.write_addr) {
    int slot, block;
    if (bench.decode(addr, ctx, slot, block)) order.push_back(slot);
  }
  std::string written;
  for (int s : order) written += (written.empty() ? "" : ", ") + std::to_string(s);
  for (int s : slots) bench.pop_all(s);
  bench.cap[ctx] = 8;
  check(bench.errors == 0 && order == slots, "withdrawn offer keeps its place",
        summary(bench, "blocks staged by slots 60, 61 and 62, the offer of 61 withdrawn at a "
                       "cap of 1 before 62 was staged, written in the order " + written));
}

// Four contexts of weight 1 have shares of 7 and leave 12 blocks to lend, 3
// to each. With the write channel stalled, context 0 stages its blocks and
// then reserves up to its limit of 10 and no further, and every other context
// still reaches its own limit.
void test_lent_blocks(VerilatedContext *context) {
  Bench bench(context, g_seed + 32);
  bench.reset(3);
  const int contexts = 4;
  for (int x = 0; x < kCtx; x++) {
    bench.ctx_state[x] = x < contexts ? kRunning : 0;
    bench.weight[x] = 1;
    bench.cap[x] = 8;
  }
  bench.run(kLimitSettle);
  int value = 0;
  int limit = bench.stage_limit(0);
  std::vector<int> spillers;
  for (int i = 0; i < limit; i++) {
    build(bench, 100 + i, 0, 8, value);
    spillers.push_back(100 + i);
  }
  bench.settle(20000, true);
  bench.aw_ready_rate = 0.0;
  for (int s : spillers) {
    value++;
    bench.push_reserved(s, {make_entry(uint32_t(value), 0, as_bits(float(value)))});
    bench.step();
  }
  bench.run(20);
  int staged = bench.ctx_blocks(0);

  // Reservations that never spill, taken one at a time
  int next_slot = 0;
  std::vector<int> held;
  auto take = [&](int x) {
    int got = 0;
    while (bench.deep_ok(x) && got < kStageBlocks) {
      int s = next_slot++;
      bench.init(s, x);
      bench.step();
      bench.reserve(s);
      bench.step();
      bench.step();
      held.push_back(s);
      got++;
    }
    return got;
  };
  // The AXI master takes one write into its own buffer, so a block can be
  // free below the limit
  int taken = take(0);
  int share = kStageShare / contexts + 1;
  bool others = true;
  int total = staged + taken;
  for (int x = 1; x < contexts; x++) {
    int got = take(x);
    total += got;
    others = others && got == bench.stage_limit(x);
  }
  for (int s : held) {
    bench.release(s);
    bench.step();
  }
  bench.aw_ready_rate = 1.0;
  bench.settle(20000, true);
  for (int s : spillers) bench.pop_all(s);
  for (int x = 0; x < kCtx; x++) {
    bench.ctx_state[x] = kRunning;
    bench.weight[x] = 1;
    bench.cap[x] = 8;
  }
  check(bench.errors == 0 && limit == share + 3 && staged >= limit - 1 &&
            staged + taken == limit && others && total <= kStageBlocks,
        "lent blocks",
        summary(bench, "context 0 staged " + std::to_string(staged) + " blocks with a limit of " +
                           std::to_string(limit) + " (share " + std::to_string(share) +
                           "), reserved " + std::to_string(taken) +
                           " more, the other contexts reached their limits, " +
                           std::to_string(total) + " of 40 held"));
}

// Eight contexts whose cap falls to zero hold no fill tracker, and a ninth
// context still fills
void test_trackers_at_cap_zero(VerilatedContext *context) {
  Bench bench(context, g_seed + 20);
  bench.reset(3);
  int value = 0;
  for (int x = 0; x < 9; x++) {
    bench.cap[x] = 1;
    build(bench, 100 + x, x, 9, value);
  }
  bench.settle(20000, true);
  // The slave takes no read address, so one read waits in the master
  bench.ar_ready_rate = 0.0;
  for (int x = 0; x < 8; x++) bench.pop(100 + x, kMinusInf);
  bench.run(50);
  for (int x = 0; x < 8; x++) bench.cap[x] = 0;
  bench.run(20);
  int held_before = 0;
  for (int x = 0; x < 8; x++) held_before += bench.ctx_fills(x);
  bench.ar_ready_rate = 0.7;
  bench.run(100);
  int held_after = 0;
  for (int x = 0; x < 8; x++) held_after += bench.ctx_fills(x);
  int filled_before = int(bench.fills_checked);
  bench.pop(108, kMinusInf);
  int guard = 0;
  while (bench.fills_checked == filled_before && guard++ < 500) bench.step();
  bool ninth = bench.fills_checked == filled_before + 1 && bench.model[108].wait == 0;
  int still_waiting = 0;
  for (int x = 0; x < 8; x++) still_waiting += bench.model[100 + x].wait == 1;
  for (int x = 0; x < 8; x++) bench.cap[x] = 8;
  bench.settle();
  for (int x = 0; x < 9; x++) bench.pop_all(100 + x);
  check(bench.errors == 0 && held_before <= 1 && held_after == 0 && ninth && still_waiting == 7 &&
            bench.fills_checked == 9,
        "fill trackers at a cap of zero",
        summary(bench, "eight contexts with fills waiting and their caps lowered to zero hold " +
                           std::to_string(held_before) + " tracker (the read the master had "
                           "taken) and none once it returns, a ninth context fills, all fill "
                           "once the caps are raised"));
}

// Entry i of slot s sits in bank (i + s) mod 8, so streams that start at these
// depths all push bank 3 with their next entry
int stream_depth(int s) { return (3 - s) & 7; }

// A landing block under a push to its busiest bank in every cycle
void test_landing_under_pushes(VerilatedContext *context) {
  Bench bench(context, g_seed + 21);
  bench.reset(3);
  const int target = 200;
  const int streams = 150;
  int value = 0;
  build(bench, target, 1, 9, value);
  for (int s = 0; s < streams; s++) build(bench, s, 1 + s % 4, stream_depth(s), value);
  bench.settle(20000, true);
  int64_t gaps_before = bench.gaps;
  // One entry per cycle from each stream in turn, so bank 3 takes a push in
  // every cycle except the requested gaps
  int pushes = 0;
  for (int s = 0; s < streams; s++) {
    value++;
    bench.push(s, {make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))))});
    pushes++;
    if (s == 5) bench.pop(target, kMinusInf);
    bench.step();
  }
  bench.settle();
  int64_t wait = bench.written_cycle[target] - bench.last_beat[target];
  bool landed = bench.fills_checked == 1 && bench.repop_cycle[target] > bench.written_cycle[target];
  bench.pop_all(target);
  for (int s = 0; s < streams; s += 29) bench.pop_all(s);
  check(bench.errors == 0 && landed && bench.gaps > gaps_before && wait <= kFillLanding,
        "fill landing under pushes",
        summary(bench, std::to_string(pushes) + " pushes, one bank busy in every cycle: the "
                       "block was in the ring " + std::to_string(wait) + " cycles after its "
                       "last read beat with " + std::to_string(bench.gaps - gaps_before) +
                       " gap requested, against " + std::to_string(kFillLanding)));
}

// Three blocks that return together under a push to one bank in every cycle,
// so each block needs a gap of its own
void test_landings_together(VerilatedContext *context) {
  Bench bench(context, g_seed + 27);
  bench.reset(3);
  const int targets[3] = {200, 201, 202};
  const int streams = 150;
  int value = 0;
  for (int target : targets) build(bench, target, 1, 9, value);
  for (int s = 0; s < streams; s++) build(bench, s, 1 + s % 4, stream_depth(s), value);
  bench.settle(20000, true);
  int64_t gaps_before = bench.gaps;
  bench.r_delay_min = 40;
  bench.r_delay_max = 40;
  int pushes = 0;
  for (int s = 0; s < streams; s++) {
    value++;
    bench.push(s, {make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))))});
    pushes++;
    if (s >= 5 && s < 8) bench.pop(targets[s - 5], kMinusInf);
    bench.step();
  }
  bench.settle();
  bench.r_delay_min = 2;
  bench.r_delay_max = 30;
  int64_t longest = 0;
  bool landed = bench.fills_checked == 3;
  for (int target : targets) {
    landed = landed && bench.repop_cycle[target] > bench.written_cycle[target];
    longest = std::max(longest, bench.written_cycle[target] - bench.last_beat[target]);
  }
  for (int target : targets) bench.pop_all(target);
  for (int s = 0; s < streams; s += 29) bench.pop_all(s);
  check(bench.errors == 0 && landed && longest <= kFillLanding,
        "fills landing together under pushes",
        summary(bench, std::to_string(pushes) + " pushes, three blocks back: the last in the "
                       "ring " + std::to_string(longest) + " cycles after its last read beat "
                       "with " + std::to_string(bench.gaps - gaps_before) +
                       " gaps requested, against " + std::to_string(kFillLanding)));
}

// A spill at exactly eight entries while a fill of the same context is pending
void test_spill_during_fill(VerilatedContext *context) {
  Bench bench(context, g_seed + 8);
  bench.reset(3);
  const int a = 12, b = 44;  // one write ID
  bench.init(a, 6);
  bench.step();
  bench.init(b, 6);
  bench.step();
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  // Slot a: nine entries, so block 0 is in memory, then pop into it
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(a, {entry(), entry(), entry()});
    bench.step();
  }
  bench.settle();
  bench.r_delay_min = 200;
  bench.r_delay_max = 200;
  bench.pop(a, kPlusInf);
  bench.run(10);
  bench.pop(a, kPlusInf);
  // Slot b: exactly eight entries, then a push of one while a's fill is out
  for (int i = 0; i < 4; i++) {
    bench.push_reserved(b, {entry(), entry()});
    bench.step();
  }
  int guard = 0;
  while (bench.model[a].wait != 2 && guard++ < 1000) bench.step();
  bool pending = bench.model[a].wait == 2 && bench.model[b].ring == 8;
  bench.push_reserved(b, {entry()});
  bench.step();
  bench.r_delay_min = 2;
  bench.r_delay_max = 30;
  bench.settle();
  bench.pop_all(a);
  bench.pop_all(b);
  check(bench.errors == 0 && pending && bench.spills_checked == 2 && bench.fills_checked == 2,
        "spill at eight entries during a fill",
        summary(bench, "slot 44 spills block 0 while slot 12 of the same context and write ID "
                       "waits 200 cycles for its fill, both stacks pop back whole"));
}

// Depth oscillating around eight with slow, reordered write responses
void test_oscillate(VerilatedContext *context) {
  Bench bench(context, g_seed + 9);
  bench.reset(3);
  bench.b_delay_min = 20;
  bench.b_delay_max = 300;
  std::vector<int> slots = {3, 35, 67, 8, 9};  // three slots share write ID 3
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), uint32_t(value % 10), round_down_19(as_bits(float(value))));
  };
  for (size_t i = 0; i < slots.size(); i++) {
    bench.init(slots[i], int(i % 3));
    bench.step();
    for (int k = 0; k < 4; k++) {
      bench.push(slots[i], {entry(), entry()});
      bench.step();
    }
  }
  int64_t rounds = 0;
  for (int round = 0; round < 40; round++) {
    for (int slot : slots) {
      // Up past eight and down again, so each round spills and fills
      bench.push_reserved(slot, {entry()});
      bench.step();
      bench.pop(slot, kPlusInf);
      bench.settle();
      bench.pop(slot, kPlusInf);
      bench.settle();
      bench.push_reserved(slot, {entry()});
      bench.step();
      rounds++;
    }
  }
  bench.settle();
  for (int slot : slots) bench.pop_all(slot);
  check(bench.errors == 0 && bench.fills_checked >= 200 && bench.spills_checked >= 200,
        "depth oscillating around eight",
        summary(bench, std::to_string(rounds) + " rounds over 5 slots (3 on one write ID), "
                       "write responses delayed 20 to 300 cycles and reordered between IDs, " +
                       std::to_string(bench.spills_checked) + " spills, " +
                       std::to_string(bench.fills_checked) +
                       " fills, none issued before its slot's responses"));
}

// A slot reused by another context while the previous ray's spill is outstanding
void test_slot_reuse(VerilatedContext *context) {
  Bench bench(context, g_seed + 10);
  bench.reset(3);
  const int slot = 5;
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  bench.init(slot, 1);
  bench.step();
  bench.b_delay_min = 400;
  bench.b_delay_max = 400;
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(slot, {entry(), entry(), entry()});
    bench.step();
  }
  // The old write fails, which belongs to context 1 only
  bench.write_error_addr.insert(bench.block_addr(slot, 0));
  int64_t ended = bench.cycle;
  bool busy_held = true;
  while (bench.model[slot].spills_out > 0 && bench.cycle - ended < 2000) {
    bench.step();
    if (bench.model[slot].spills_out > 0 && bench.cycle - ended > 10) {
      busy_held &= bench.spill_busy(slot);
    }
  }
  int lag = 0;
  while (bench.spill_busy(slot) && lag < 20) {
    bench.step();
    lag++;
  }
  bench.b_delay_min = 1;
  bench.b_delay_max = 40;
  bench.init(slot, 2);
  bench.step();
  for (int i = 0; i < 4; i++) {
    bench.push_reserved(slot, {entry(), entry(), entry()});
    bench.step();
  }
  bench.settle();
  int popped = bench.pop_all(slot);
  for (int i = 0; i < 40; i++) bench.step();
  bool error_routed = bench.err_ctx_write.size() == 1 && bench.err_ctx_write[0] == 1;
  check(bench.errors == 0 && busy_held && lag < 6 && popped == 12 && error_routed &&
            bench.ends.empty(),
        "slot reused after an outstanding spill",
        summary(bench, "slot 5 stays busy for 400 cycles until its failed write responds, the "
                       "error goes to context 1, the next ray of context 2 spills and fills "
                       "normally"));
}

// A first-hit ray finishes after one pop while its own spill write waits 300
// cycles for a failing response. The slot must stay busy until that
// response, the error must go to the ray's context, and the next ray in the
// slot starts empty.
void test_finish_with_spill_out(VerilatedContext *context) {
  Bench bench(context, g_seed + 22);
  bench.reset(3);
  const int slot = 77;
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  bench.init(slot, 12);
  bench.step();
  bench.b_delay_min = 300;
  bench.b_delay_max = 300;
  bench.write_error_addr.insert(bench.block_addr(slot, 0));
  for (int i = 0; i < 4; i++) {
    bench.push_reserved(slot, {entry(), entry(), entry()});
    bench.step();
  }

  // Last pop of the ray, answered from the ring
  bench.pop(slot, kPlusInf);
  bench.settle();
  bool found = bench.pops_checked == 1 && bench.model[slot].spills_out == 1;
  int64_t finished = bench.cycle;
  bool busy_held = true;
  while (bench.model[slot].spills_out > 0 && bench.cycle - finished < 1000) {
    busy_held &= bench.spill_busy(slot);
    bench.step();
  }
  int64_t answered = bench.wresp_cycle[slot];
  int lag = 0;
  while (bench.spill_busy(slot) && lag < 20) {
    bench.step();
    lag++;
  }

  // Next ray in the slot, of another context
  bench.b_delay_min = 1;
  bench.b_delay_max = 40;
  bench.init(slot, 13);
  bench.step();
  bench.push(slot, {entry()});
  bench.step();
  bench.settle();
  int popped = bench.pop_all(slot);
  bench.run(20);
  bool error_routed = bench.err_ctx_write.size() == 1 && bench.err_ctx_write[0] == 12;
  check(bench.errors == 0 && found && busy_held && answered - finished >= 250 && lag < 4 &&
            popped == 1 && error_routed && bench.ends.empty(),
        "ray finishing with its spill write outstanding",
        summary(bench, "slot busy for " + std::to_string(answered - finished) +
                           " cycles after the ray's last pop until its failed write answered, "
                           "free " + std::to_string(lag) + " cycles later, the error reported "
                           "for the ray's context, the next ray starts empty"));
}

// A failed fill read and a failed spill write
void test_errors(VerilatedContext *context) {
  Bench bench(context, g_seed + 11);
  bench.reset(3);
  const int read_slot = 20, write_slot = 21;
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  bench.init(read_slot, 8);
  bench.step();
  bench.init(write_slot, 9);
  bench.step();
  bench.read_error_addr.insert(bench.block_addr(read_slot, 0));
  bench.write_error_addr.insert(bench.block_addr(write_slot, 0));
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(read_slot, {entry(), entry(), entry()});
    bench.step();
    bench.push_reserved(write_slot, {entry(), entry(), entry()});
    bench.step();
  }
  bench.settle();
  for (int i = 0; i < 2; i++) {
    bench.pop(read_slot, kPlusInf);
    bench.pop(write_slot, kPlusInf);
    bench.settle();
  }
  for (int i = 0; i < 40; i++) bench.step();
  int read_end = -1, write_end = -1;
  for (auto &e : bench.ends) {
    if (e.first == read_slot) read_end = e.second;
    if (e.first == write_slot) write_end = e.second;
  }
  bool reports = bench.err_ctx_read.size() == 1 && bench.err_ctx_read[0] == 8 &&
                 bench.err_ctx_write.size() == 1 && bench.err_ctx_write[0] == 9;
  check(bench.errors == 0 && read_end == kStMemError && write_end == kStMemError && reports &&
            bench.fill_reads == 1,
        "fill read error and spill write error",
        summary(bench, "SLVERR on a fill ends its ray with MEM_ERROR, SLVERR on a spill is "
                       "reported for its context and its stale block is never read"));
}

// Contexts that leave RUNNING with a fill outstanding or waiting
void test_context_stop(VerilatedContext *context) {
  Bench bench(context, g_seed + 12);
  bench.reset(3);
  const int reading = 60, waiting = 61, draining = 62;
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  bench.init(reading, 10);
  bench.step();
  bench.init(waiting, 11);
  bench.step();
  bench.init(draining, 12);
  bench.step();
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(reading, {entry(), entry(), entry()});
    bench.step();
    bench.push_reserved(draining, {entry(), entry(), entry()});
    bench.step();
  }
  bench.settle();
  // The fill of slot 60 is issued and held by the slave
  bench.r_delay_min = 300;
  bench.r_delay_max = 300;
  bench.pop(reading, kPlusInf);
  bench.run(10);
  bench.pop(reading, kPlusInf);
  int guard = 0;
  while (bench.model[reading].wait != 2 && guard++ < 500) bench.step();
  bool issued = bench.model[reading].wait == 2;
  bench.ctx_state[10] = kResetting;
  // Slot 61 spills with a slow response, then waits for its fill
  bench.b_delay_min = 200;
  bench.b_delay_max = 200;
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(waiting, {entry(), entry(), entry()});
    bench.step();
  }
  for (int i = 0; i < 20; i++) bench.step();
  bench.pop(waiting, kPlusInf);
  bench.run(10);
  bench.pop(waiting, kPlusInf);
  for (int i = 0; i < 10; i++) bench.step();
  bench.ctx_state[11] = kError;
  // A draining context keeps filling
  bench.ctx_state[12] = kDraining;
  bench.r_delay_min = 2;
  bench.r_delay_max = 30;
  int reads_before = int(bench.fill_reads);
  bench.settle();
  int popped = bench.pop_all(draining);
  for (int i = 0; i < 20; i++) bench.step();
  int reading_end = -1, waiting_end = -1;
  for (auto &e : bench.ends) {
    if (e.first == reading) reading_end = e.second;
    if (e.first == waiting) waiting_end = e.second;
  }
  check(bench.errors == 0 && issued && reading_end == kStAborted && waiting_end == kStAborted &&
            popped == 9 && bench.fill_reads == reads_before + 1,
        "context leaving RUNNING",
        summary(bench, "fill data returning to a RESETTING context is dropped and the ray "
                       "ABORTED, a waiting ray of a context in ERROR is ABORTED without a "
                       "read, a DRAINING context still fills"));
}

// A fill held at the AXI master's busy read address when its context stops
void test_stop_before_issue(VerilatedContext *context) {
  Bench bench(context, g_seed + 15);
  bench.reset(3);
  const int first = 90, second = 91;
  int value = 0;
  auto entry = [&]() {
    value++;
    return make_entry(uint32_t(value), 0, round_down_19(as_bits(float(value))));
  };
  bench.init(first, 13);
  bench.step();
  bench.init(second, 14);
  bench.step();
  for (int i = 0; i < 3; i++) {
    bench.push_reserved(first, {entry(), entry(), entry()});
    bench.step();
    bench.push_reserved(second, {entry(), entry(), entry()});
    bench.step();
  }
  bench.settle(20000, true);
  bench.pop(first, kPlusInf);
  bench.pop(second, kPlusInf);
  bench.run(10);
  // The first fill takes the read address register and the slave holds it
  bench.ar_ready_rate = 0.0;
  bench.pop(first, kPlusInf);
  bench.run(20);
  bench.pop(second, kPlusInf);
  bench.run(20);
  bool held = bench.model[second].wait == 1 && bench.fill_reads == 0;
  bench.ctx_state[14] = kError;
  bench.run(10);
  bench.ar_ready_rate = 0.7;
  bench.settle();
  int popped = bench.pop_all(first);
  int second_end = -1;
  for (auto &e : bench.ends) {
    if (e.first == second) second_end = e.second;
  }
  check(bench.errors == 0 && held && second_end == kStAborted && bench.fill_reads == 1 &&
            popped == 7,
        "context stopping before its fill is issued",
        summary(bench, "a fill waiting behind a busy read address is dropped when its context "
                       "enters ERROR and the ray ABORTED, the other context's fill completes"));
}

// Random pushes, pops, marks, reservations and inits, with a reset in mid-traffic
void test_random(VerilatedContext *context, int64_t cycles, bool faults) {
  Bench bench(context, g_seed + (faults ? 16 : 13));
  if (faults) {
    bench.write_error_rate = 0.01;
    bench.read_error_rate = 0.01;
    // Small caps and a slow slave, so offers meet contexts at their cap
    for (int c = 0; c < kCtx; c++) bench.cap[c] = 1 + int(bench.rng() % 3);
    bench.aw_ready_rate = 0.4;
    bench.w_ready_rate = 0.5;
    bench.ar_ready_rate = 0.5;
  }
  std::vector<bool> needs_init(kSlots, false);
  size_t ends_seen = 0;
  bench.reset(3);
  std::mt19937 &rng = bench.rng;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int used_slots = 24;
  std::vector<int64_t> busy_until(kSlots, -1);
  std::vector<int> reserved_slot(kCtx, -1);    // slot holding the context's reservation
  std::vector<int64_t> push_at(kSlots, -1);    // cycle of a reserved slot's writeback
  int64_t pushes = 0, overflows = 0, marks = 0, resets = 0, inits = 0;
  // A small pool of distances so that culls land on and around entry values
  std::vector<uint32_t> pool;
  for (int i = 0; i < 64; i++) {
    float base = float(unit(rng) * 100.0 - 10.0);
    pool.push_back(round_down_19(as_bits(base)));
  }
  pool.push_back(kPlusInf);
  pool.push_back(0x80000000u);
  for (int s = 0; s < used_slots; s++) {
    bench.init(s, s % 5);
    bench.step();
  }

  for (int64_t t = 0; t < cycles; t++) {
    if (faults && t == cycles / 4) bench.ctx_state[3] = kError;
    if (faults && t == 3 * cycles / 8) bench.ctx_state[4] = kResetting;
    if (faults && t == 3 * cycles / 4) {
      bench.ctx_state[1] = kDraining;
      bench.ctx_state[2] = kError;
    }
    if (t == cycles / 2) {
      bench.reset(2);
      bench.ctx_state.fill(kRunning);
      std::fill(needs_init.begin(), needs_init.end(), false);
      ends_seen = bench.ends.size();
      std::fill(busy_until.begin(), busy_until.end(), -1);
      std::fill(reserved_slot.begin(), reserved_slot.end(), -1);
      std::fill(push_at.begin(), push_at.end(), -1);
      resets++;
      for (int s = 0; s < used_slots; s++) {
        bench.init(s, (s + 1) % 5);
        bench.step();
      }
    }
    std::vector<int> used;
    auto free_slot = [&](int slot) {
      if (busy_until[slot] >= bench.cycle || push_at[slot] >= 0) return false;
      if (bench.cull_until[slot] >= bench.cycle) return false;
      if (bench.model[slot].wait != 0 || bench.final_pending[slot]) return false;
      if (needs_init[slot]) return false;
      if (bench.pop_staged && bench.staged_slot == slot) return false;
      for (auto &p : bench.pop_queue) {
        if (p.first == slot) return false;
      }
      for (int u : used) {
        if (u == slot) return false;
      }
      return true;
    };
    auto pick_slot = [&](int &slot) {
      for (int tries = 0; tries < 8; tries++) {
        int candidate = int(rng() % used_slots);
        if (!free_slot(candidate)) continue;
        slot = candidate;
        used.push_back(candidate);
        return true;
      }
      return false;
    };
    auto entries_of = [&](int count) {
      std::vector<uint64_t> entries;
      for (int i = 0; i < count; i++) {
        entries.push_back(make_entry(rng(), rng() % 10, pool[rng() % pool.size()]));
      }
      return entries;
    };
    // Writebacks of reserved rays
    bool pushed = false;
    for (int c = 0; c < kCtx && !pushed; c++) {
      int slot = reserved_slot[c];
      if (slot < 0 || push_at[slot] > bench.cycle || bench.gap_now()) continue;
      bench.release(slot);
      if (unit(rng) < 0.9) {
        overflows += bench.push(slot, entries_of(1 + int(rng() % 3)));
        pushes++;
      }
      pushed = true;
      used.push_back(slot);
      reserved_slot[c] = -1;
      push_at[slot] = -1;
    }
    int slot;
    if (unit(rng) < 0.5 && pick_slot(slot)) {
      SlotModel &m = bench.model[slot];
      if (m.ring >= 6) {
        // Deep: issue only with a free staging, which the issue reserves
        if (reserved_slot[m.ctx] < 0 && bench.deep_ok(m.ctx)) {
          if (!bench.deep(slot)) bench.error("slot " + std::to_string(slot) + " not deep");
          bench.reserve(slot);
          reserved_slot[m.ctx] = slot;
          push_at[slot] = bench.cycle + 1 + int(rng() % 6);
        }
      } else if (!pushed && !bench.gap_now()) {
        if (bench.deep(slot)) bench.error("slot " + std::to_string(slot) + " deep");
        overflows += bench.push(slot, entries_of(1 + int(rng() % 3)));
        pushes++;
      }
    }
    if (unit(rng) < 0.45 && bench.pop_queue.empty() && !bench.pop_staged && pick_slot(slot)) {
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
      busy_until[slot] = bench.cycle + 2;
    }
    if (unit(rng) < 0.05 && pick_slot(slot)) {
      bench.mark(slot);
      marks++;
    }
    // A new ray in a slot only once its spill writes have responded
    auto running = [&]() {
      for (;;) {
        int ctx = int(rng() % 5);
        if (bench.ctx_state[ctx] == kRunning || bench.ctx_state[ctx] == kDraining) return ctx;
      }
    };
    if (unit(rng) < 0.004 && pick_slot(slot) && !bench.spill_busy(slot) &&
        bench.model[slot].spills_out == 0) {
      bench.init(slot, running());
      inits++;
    } else {
      for (int s = 0; s < used_slots; s++) {
        if (needs_init[s]) bench.forget_dropped(s);
        if (!needs_init[s] || bench.spill_busy(s) || bench.model[s].spills_out != 0) continue;
        bool clash = false;
        for (int u : used) clash |= u == s;
        if (clash || bench.cull_until[s] >= bench.cycle) continue;
        bench.init(s, running());
        needs_init[s] = false;
        inits++;
        break;
      }
    }
    bench.step();
    while (ends_seen < bench.ends.size()) needs_init[bench.ends[ends_seen++].first] = true;
  }
  for (int c = 0; c < kCtx; c++) {
    if (reserved_slot[c] >= 0) bench.release(reserved_slot[c]);
  }
  bench.step();
  bench.settle();
  int mem_errors = 0, aborts = 0;
  for (auto &e : bench.ends) {
    mem_errors += e.second == kStMemError;
    aborts += e.second == kStAborted;
  }
  check(bench.errors == 0 && bench.fills_checked > 100 && (!faults || (mem_errors && aborts)),
        faults ? "random with errors and stopping contexts" : "random push and pop",
        summary(bench, std::to_string(pushes) + " pushes (" + std::to_string(overflows) +
                           " overflows), " + std::to_string(bench.pops_checked) + " pops, " +
                           std::to_string(bench.spills_checked) + " spills, " +
                           std::to_string(bench.fills_checked) + " fills (longest wait " +
                           std::to_string(bench.max_fill_wait) + " cycles), " +
                           std::to_string(marks) + " marks, " + std::to_string(inits) +
                           " new rays, " + std::to_string(resets) + " reset in mid-traffic" +
                           (faults ? ", " + std::to_string(mem_errors) + " MEM_ERROR and " +
                                         std::to_string(aborts) + " ABORTED ends, " +
                                         std::to_string(bench.dropped_blocks) +
                                         " staged blocks dropped"
                                   : std::string())));
}

// The first cycle after reset accepts a push and a pop
void test_after_reset(VerilatedContext *context) {
  Bench bench(context, g_seed + 14);
  bench.reset(3);
  bench.push(3, {make_entry(7, 0, kMinusInf)});
  bench.step();
  bench.reset(2);
  bench.top->clk = 0;
  bench.top->eval();
  bool quiet = !bench.top->m_pop_valid && !bench.top->m_repop_valid && !bench.top->m_end_valid &&
               !bench.top->m_axi_awvalid && !bench.top->m_axi_arvalid && bench.top->s_pop_ready;
  bench.push(4, {make_entry(8, 1, as_bits(1.0f))});
  bench.pop(3, kPlusInf);  // slot 3 was emptied by the reset
  bench.step();
  bench.step();
  bench.pop(4, kPlusInf);
  bench.step();
  bench.step();
  bench.drain();
  check(quiet && bench.errors == 0 && bench.pops_checked == 2, "first cycle after reset",
        summary(bench, "no pop result or AXI request after reset, stacks empty, push and pop "
                       "accepted at once"));
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const char *seed_arg = context.commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) g_seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 10));
  int64_t cycles = 400000;
  const char *cycles_arg = context.commandArgsPlusMatch("cycles=");
  if (cycles_arg && *cycles_arg) cycles = std::strtoll(cycles_arg + 8, nullptr, 10);
  std::printf("stack: seed %u\n", g_seed);

  // The staged write order cases run alone, as their own target
  const char *order_arg = context.commandArgsPlusMatch("write_order");
  if (order_arg && *order_arg) {
    test_write_order(&context);
    test_withdrawn_order(&context);
    std::printf("stack: %d passed, %d failed\n", g_passed, g_failed);
    return g_failed == 0 ? 0 : 1;
  }

  test_three_entry_pushes(&context);
  test_ninth_entry(&context);
  test_boundary_pushes(&context);
  test_overflow(&context);
  test_cull_boundary(&context);
  test_boundary(&context);
  test_reservation(&context);
  test_pool_shares(&context);
  test_lent_blocks(&context);
  test_reset_at_cap_zero(&context);
  test_staged_spill_unit(&context);
  test_trackers_at_cap_zero(&context);
  test_landing_under_pushes(&context);
  test_landings_together(&context);
  test_spill_during_fill(&context);
  test_oscillate(&context);
  test_slot_reuse(&context);
  test_finish_with_spill_out(&context);
  test_errors(&context);
  test_context_stop(&context);
  test_stop_before_issue(&context);
  test_random(&context, cycles, false);
  test_random(&context, cycles / 2, true);
  test_after_reset(&context);

  std::printf("stack: longest staging wait %d cycles (limit %d), longest settle %d cycles "
              "(limit %d)\n", g_longest_staging, kStagingWait, g_longest_settle, kSettleWait);
  std::printf("stack: longest landing %d cycles after the last read beat (bound %d)\n",
              g_longest_landing, kFillLanding);
  std::printf("stack: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
