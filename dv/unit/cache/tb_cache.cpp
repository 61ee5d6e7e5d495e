// Node cache and AXI master testbench
#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_cache.h"

namespace {

constexpr int kContexts = 16;
constexpr int kSlots = 256;
constexpr int kMshrs = 32;
constexpr int kFillIds = 8;
constexpr int kLatency = 6;
constexpr int kCapW = 6;

constexpr int kHit = 0;
constexpr int kChained = 1;
constexpr int kWait = 2;
constexpr int kRetry = 3;

constexpr int kDisabled = 0;
constexpr int kRunning = 1;
constexpr int kResetting = 3;

constexpr int kOkay = 0;
constexpr int kSlvErr = 2;
constexpr int kDecErr = 3;

constexpr uint64_t kSpillBase = 0x400000000000ull;

using Line = std::array<uint32_t, 16>;

uint32_t g_seed = 1;

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Node memory as the system MMU would show it: the same address reads
// differently in every context
Line node_line(int ctx, uint64_t addr) {
  Line line;
  for (int i = 0; i < 16; i++) {
    line[i] = uint32_t(mix64((uint64_t(ctx) << 56) ^ (addr << 4) ^ uint64_t(i)));
  }
  return line;
}

uint64_t key(int ctx, uint64_t addr) { return (uint64_t(ctx) << 48) | addr; }

enum class RayState { Free, Ready, Pipe, Chained, Waiting };

struct Ray {
  int ctx = 0;
  RayState state = RayState::Free;
  uint64_t addr = 0;
  bool leaf = false;
  bool reissue = false;
  int remaining = 0;
  int64_t issued = 0;
  int64_t ready_at = 0;
  int waits = 0;
  bool woken = false;
  int first_outcome = -1;
};

struct Read {
  int id;
  int ctx;
  uint64_t addr;
  int64_t ready_at;
  int beats = 0;
  int resp[2] = {kOkay, kOkay};
};

struct Write {
  int id;
  int ctx;
  uint64_t addr;
  Line data;
  int64_t ready_at;
  int resp = kOkay;
  bool done = false;
};

struct ErrorReport {
  bool write;
  int kind;
  uint64_t addr;
};

struct SlaveConfig {
  int latency_min = 1;
  int latency_max = 24;
  int ar_ready = 80;
  int ar_period = 0;  // ARREADY high one cycle in this many instead of at random
  int aw_ready = 80;
  int w_ready = 80;
  int r_valid = 90;
  int b_valid = 80;
  int error_rate = 0;  // per thousand reads
  int write_error_rate = 0;
  int hold_reads = 0;      // hold every read until this many are outstanding
  int hold_timeout = 400;  // or until this many cycles passed
  bool first_beats_first = false;
  std::function<int(int, uint64_t)> error_for;  // forced error response for a node read
};

struct Pending {
  int slot;
  int64_t due;
};

class Bench {
 public:
  Vtb_cache *top;
  std::mt19937_64 rng;
  int64_t cycle = 0;
  std::vector<std::string> failures;
  int checks = 0;

  // Context configuration
  int mask[kContexts];
  int cap[kContexts];
  int state[kContexts];

  // Rays
  Ray rays[kSlots];
  std::deque<Pending> expect[2];
  std::vector<int> aborts;

  // Slave
  SlaveConfig slave;
  std::vector<Read> reads;
  std::deque<Write> writes;  // in address order
  std::deque<std::pair<int, uint64_t>> aw_queue;
  std::deque<std::pair<int, uint64_t>> aw_ctx_addr;
  std::vector<std::array<uint32_t, 8>> w_beats;
  int outstanding[kContexts];
  int64_t hold_since = -1;
  bool release_all = false;
  std::map<uint64_t, int64_t> last_ok_fill;
  std::map<uint64_t, int64_t> last_err_fill;
  std::deque<ErrorReport> expect_err[kContexts];
  int err_reports[kContexts] = {};
  int err_injected[kContexts] = {};
  int ar_count[kContexts];
  std::map<uint64_t, int> line_reads;
  std::set<uint64_t> must_miss;

  // Mask, cap and state changes, which may wake waiting rays as well
  int last_state[kContexts] = {};
  int last_mask[kContexts];
  int last_cap[kContexts];
  int config_count = 0;
  int prev_held[kContexts];

  // Miss-wait wake-ups: a woken ray that misses for lack of a resource and
  // waits again is a rewait, and a release frees at most three resources
  // (its MSHR, its way and a unit of its context's cap)
  int releases = 0;
  int64_t last_fill_cycle = -1;
  int drops_held = 0;
  int drops = 0;
  int wake_replays = 0;
  int rewaits = 0;
  int moved = 0;
  int wake_budget = -1;

  // Stack side
  bool stack_traffic = false;
  std::vector<int> stack_ctx;
  bool wr_active = false;
  int wr_slot = 0, wr_ctx = 0;
  uint64_t wr_addr = 0;
  Line wr_data{};
  bool frd_active = false;
  int frd_id = 0, frd_ctx = 0;
  uint64_t frd_addr = 0;
  bool fill_busy[kFillIds] = {};
  int fill_ctx[kFillIds] = {};
  uint64_t fill_addr[kFillIds] = {};
  std::map<uint64_t, Line> spill_mem;
  std::map<uint64_t, int> spill_inflight;
  std::set<uint64_t> spill_poisoned;
  std::deque<int> wr_order[32];
  std::deque<std::pair<int, bool>> expect_wresp;
  std::map<int, int> fill_resp_expected;  // fill id -> resp
  int stack_writes_done = 0;
  int stack_fills_done = 0;

  // Scheduling knobs
  int issue_rate = 70;
  int replay_ready_rate = 90;
  bool allow_issue = true;
  bool hold_issue[kContexts] = {};
  // Rays of a stopped context may still be looked up and are then aborted
  // at their result, as the traversal control of the block does
  bool issue_stopped = false;
  int64_t stop_cycle[kContexts] = {};
  std::function<void(Bench &)> before_cycle;
  std::function<void(Bench &)> after_lookups;
  std::function<void(Bench &)> before_edge;

  // Statistics
  int hits = 0, chained = 0, waited = 0, retried = 0, mem_errors = 0, finished = 0, discarded = 0;
  int stopped_lookups = 0;
  int sweep_req = 0;
  int sweep_done = 0;

  explicit Bench(VerilatedContext *context, uint64_t seed) : top(new Vtb_cache(context)), rng(seed) {
    for (int c = 0; c < kContexts; c++) {
      mask[c] = 0xff;
      cap[c] = 2;
      state[c] = kDisabled;
      outstanding[c] = 0;
      ar_count[c] = 0;
      prev_held[c] = 0;
      last_mask[c] = -1;
      last_cap[c] = -1;
    }
    reset();
  }

  ~Bench() {
    top->final();
    delete top;
  }

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(int percent) { return rand_int(0, 99) < percent; }

  void fail(const std::string &what) {
    if (failures.size() < 12) {
      char text[64];
      std::snprintf(text, sizeof text, "cycle %lld: ", (long long)cycle);
      failures.push_back(text + what);
    }
  }

  void check(bool ok, const std::string &what) {
    checks++;
    if (!ok) fail(what);
  }

  // Global reset, also of the slave, as the system resets the interconnect with the block
  void reset() {
    top->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 5; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      cycle++;
    }
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
    reads.clear();
    writes.clear();
    aw_queue.clear();
    aw_ctx_addr.clear();
    w_beats.clear();
    for (int c = 0; c < kContexts; c++) outstanding[c] = 0;
    for (auto &r : rays) r = Ray();
    expect[0].clear();
    expect[1].clear();
    for (auto &q : expect_err) q.clear();
    expect_wresp.clear();
    for (auto &q : wr_order) q.clear();
    wr_active = false;
    frd_active = false;
    for (int i = 0; i < kFillIds; i++) fill_busy[i] = false;
    spill_inflight.clear();
    fill_resp_expected.clear();
    aborts.clear();
    hold_since = -1;
    release_all = false;
  }

  void idle_inputs() {
    top->s_box_valid = 0;
    top->s_leaf_valid = 0;
    top->s_abort_valid = 0;
    top->s_sweep_req = 0;
    top->s_frd_valid = 0;
    top->s_wr_valid = 0;
    top->m_replay_ready = 0;
    top->m_fail_ready = 0;
    top->m_axi_arready = 0;
    top->m_axi_awready = 0;
    top->m_axi_wready = 0;
    top->m_axi_rvalid = 0;
    top->m_axi_bvalid = 0;
    apply_config();
  }

  void apply_config() {
    uint64_t masks[2] = {0, 0};
    uint64_t caps[2] = {0, 0};
    uint64_t states = 0;
    for (int c = 0; c < kContexts; c++) {
      masks[c / 8] |= uint64_t(mask[c] & 0xff) << (8 * (c % 8));
      int bit = c * kCapW;
      uint64_t v = uint64_t(cap[c] & 63);
      caps[bit / 64] |= v << (bit % 64);
      if (bit % 64 > 64 - kCapW) caps[bit / 64 + 1] |= v >> (64 - bit % 64);
      states |= uint64_t(state[c] & 7) << (3 * c);
    }
    top->s_ctx_way_mask[0] = uint32_t(masks[0]);
    top->s_ctx_way_mask[1] = uint32_t(masks[0] >> 32);
    top->s_ctx_way_mask[2] = uint32_t(masks[1]);
    top->s_ctx_way_mask[3] = uint32_t(masks[1] >> 32);
    top->s_ctx_cap[0] = uint32_t(caps[0]);
    top->s_ctx_cap[1] = uint32_t(caps[0] >> 32);
    top->s_ctx_cap[2] = uint32_t(caps[1]);
    top->s_ctx_state = states;
  }

  int held(int c) {
    int bit = c * kCapW;
    uint64_t lo = uint64_t(top->m_ctx_held[bit / 32]);
    if (bit / 32 + 1 < 3) lo |= uint64_t(top->m_ctx_held[bit / 32 + 1]) << 32;
    return int((lo >> (bit % 32)) & 63);
  }

  // Rays
  int alive(int ctx) {
    int n = 0;
    for (auto &r : rays)
      if (r.state != RayState::Free && r.ctx == ctx) n++;
    return n;
  }

  int alive_all() {
    int n = 0;
    for (auto &r : rays)
      if (r.state != RayState::Free) n++;
    return n;
  }

  void start_ray(int slot, int ctx, uint64_t addr, bool leaf, int lookups, int64_t at) {
    Ray &r = rays[slot];
    r = Ray();
    r.ctx = ctx;
    r.state = RayState::Ready;
    r.addr = addr;
    r.leaf = leaf;
    r.remaining = lookups;
    r.ready_at = at;
  }

  std::function<uint64_t(Bench &, int)> next_addr = [](Bench &b, int) {
    return 0x10000000ull + uint64_t(b.rand_int(0, 255)) * 64;
  };

  void drive_lookups() {
    top->s_box_valid = 0;
    top->s_leaf_valid = 0;
    top->s_abort_valid = 0;

    // Rays of a context that is being reset are dropped at their next pick
    for (int s = 0; s < kSlots; s++) {
      Ray &r = rays[s];
      if (r.state == RayState::Ready && state[r.ctx] != kRunning && r.ready_at <= cycle &&
          !(issue_stopped && (s & 1))) {
        top->s_abort_valid = 1;
        top->s_abort_slot = s;
        r.state = RayState::Free;
        finished++;
        break;
      }
    }
    if (!allow_issue) return;
    for (int port = 0; port < 2; port++) {
      if (!chance(issue_rate)) continue;
      int start = rand_int(0, kSlots - 1);
      for (int k = 0; k < kSlots; k++) {
        int s = (start + k) % kSlots;
        Ray &r = rays[s];
        if (r.state != RayState::Ready || r.leaf != (port == 1) || r.ready_at > cycle || hold_issue[r.ctx] ||
            (state[r.ctx] != kRunning && !issue_stopped))
          continue;
        if (state[r.ctx] != kRunning) stopped_lookups++;
        issue(s, port);
        break;
      }
    }
  }

  void issue(int s, int port) {
    Ray &r = rays[s];
    if (port == 0) {
      top->s_box_valid = 1;
      top->s_box_slot = s;
      top->s_box_ctx = r.ctx;
      top->s_box_addr = r.addr;
      top->s_box_reissue = r.reissue;
    } else {
      top->s_leaf_valid = 1;
      top->s_leaf_slot = s;
      top->s_leaf_ctx = r.ctx;
      top->s_leaf_addr = r.addr;
      top->s_leaf_reissue = r.reissue;
    }
    r.state = RayState::Pipe;
    r.issued = cycle;
    expect[port].push_back({s, cycle + kLatency});
  }

  void take_result(int port) {
    bool valid = port ? top->m_leaf_valid : top->m_box_valid;
    if (!valid) {
      if (!expect[port].empty() && expect[port].front().due <= cycle)
        fail(std::string(port ? "leaf" : "box") + " result missing");
      return;
    }
    int slot = port ? top->m_leaf_slot : top->m_box_slot;
    int outcome = port ? top->m_leaf_outcome : top->m_box_outcome;
    if (expect[port].empty()) {
      fail("unexpected result");
      return;
    }
    Pending p = expect[port].front();
    expect[port].pop_front();
    check(p.slot == slot && p.due == cycle, "result slot " + std::to_string(slot) + " expected slot " +
                                                std::to_string(p.slot) + " at fixed latency");
    Ray &r = rays[p.slot];
    if (r.state != RayState::Pipe) {
      fail("result for a ray not in the pipeline");
      return;
    }
    if (r.woken && outcome == kWait) {
      rewaits++;
      check(rewaits <= 3 * releases + config_count,
            "woken ray of slot " + std::to_string(p.slot) + " waits again: " + std::to_string(rewaits) +
                " rewaits against " + std::to_string(releases) + " releases");
    }
    r.woken = false;
    if (r.first_outcome < 0) r.first_outcome = outcome;
    if (r.reissue) {
      check(outcome == kHit, "reissued chained ray of slot " + std::to_string(p.slot) +
                                 " did not hit its pinned line (outcome " + std::to_string(outcome) + ")");
    }
    r.reissue = false;
    if (outcome == kHit) {
      hits++;
      Line want = node_line(r.ctx, r.addr);
      bool same = true;
      for (int i = 0; i < 16; i++) {
        uint32_t got = port ? top->m_leaf_data[i] : top->m_box_data[i];
        if (got != want[i]) same = false;
      }
      char text[160];
      std::snprintf(text, sizeof text, "hit data of context %d address %llx, slot %d", r.ctx,
                    (unsigned long long)r.addr, p.slot);
      check(same, text);
      check(must_miss.count(key(r.ctx, r.addr)) == 0,
            std::string("line survived its context's sweep: ") + text);
      if (state[r.ctx] != kRunning) {
        r.state = RayState::Free;
        finished++;
      } else if (--r.remaining <= 0) {
        r.state = RayState::Free;
        finished++;
      } else {
        r.state = RayState::Ready;
        r.addr = next_addr(*this, r.ctx);
        r.leaf = chance(40);
        r.ready_at = cycle + rand_int(1, 6);
      }
    } else if (outcome == kChained) {
      chained++;
      r.state = RayState::Chained;
    } else if (outcome == kWait) {
      waited++;
      r.state = RayState::Waiting;
      r.waits++;
    } else if (state[r.ctx] != kRunning) {
      retried++;
      r.state = RayState::Free;
      finished++;
    } else {
      retried++;
      r.state = RayState::Ready;
      r.ready_at = cycle + rand_int(1, 4);
    }
  }

  void take_replay() {
    if (!(top->m_replay_valid && top->m_replay_ready)) return;
    int s = top->m_replay_slot;
    Ray &r = rays[s];
    bool was_chained = top->m_replay_chained;
    char text[200];
    std::snprintf(text, sizeof text, "replay of slot %d (context %d, chained %d, state %d)", s,
                  int(top->m_replay_ctx), int(was_chained), int(r.state));
    if (was_chained) {
      // A waiting ray whose line has since got an MSHR is moved onto its chain
      check(r.state == RayState::Chained || r.state == RayState::Waiting, std::string(text) + " not chained");
      if (r.state == RayState::Waiting) moved++;
      auto it = last_ok_fill.find(key(r.ctx, r.addr));
      check(it != last_ok_fill.end() && it->second >= r.issued,
            std::string(text) + " before its line was read");
    } else if (r.state == RayState::Chained) {
      // A fill for a context in reset installs nothing and hands its rays back owing nothing
      check(state[r.ctx] == kResetting, std::string(text) + " chained ray handed back without a reset");
      discarded++;
    } else {
      check(r.state == RayState::Waiting, std::string(text) + " not waiting");
      if (state[r.ctx] == kRunning) {
        wake_replays++;
        r.woken = true;
        // Where the model gives one freed resource per release, no more
        // waiters may have been woken than releases seen so far
        if (wake_budget >= 0)
          check(wake_replays <= releases + wake_budget,
                std::string(text) + ": " + std::to_string(wake_replays) + " waiters woken after " +
                    std::to_string(releases) + " releases");
      }
    }
    check(int(top->m_replay_ctx) == r.ctx, std::string(text) + " wrong context");
    check(bool(top->m_replay_leaf) == r.leaf, std::string(text) + " wrong pipeline");
    r.state = RayState::Ready;
    r.reissue = was_chained;
    r.ready_at = cycle + rand_int(1, 8);
  }

  void take_fail() {
    if (!(top->m_fail_valid && top->m_fail_ready)) return;
    int s = top->m_fail_slot;
    Ray &r = rays[s];
    // A waiting ray may have been moved onto the chain of its line
    check(r.state == RayState::Chained || r.state == RayState::Waiting,
          "MEM_ERROR for a ray that is not chained, slot " + std::to_string(s));
    if (r.state == RayState::Waiting) moved++;
    check(int(top->m_fail_ctx) == r.ctx, "MEM_ERROR with the wrong context");
    auto it = last_err_fill.find(key(r.ctx, r.addr));
    check(it != last_err_fill.end() && it->second >= r.issued, "MEM_ERROR without a failed read of its line");
    mem_errors++;
    r.state = RayState::Free;
    finished++;
  }

  // AXI slave
  void drive_slave() {
    top->m_axi_arready = slave.ar_period ? cycle % slave.ar_period == 0 : chance(slave.ar_ready);
    top->m_axi_awready = chance(slave.aw_ready);
    top->m_axi_wready = chance(slave.w_ready);

    // Read data, beats of different IDs interleaved
    top->m_axi_rvalid = 0;
    if (slave.hold_reads > 0 && !release_all) {
      if (hold_since < 0 && !reads.empty()) hold_since = cycle;
      if (int(reads.size()) >= slave.hold_reads ||
          (hold_since >= 0 && cycle - hold_since > slave.hold_timeout))
        release_all = true;
    }
    if ((slave.hold_reads == 0 || release_all) && chance(slave.r_valid)) {
      std::vector<int> ready;
      bool any_first = false;
      for (int i = 0; i < int(reads.size()); i++) {
        if (reads[i].ready_at <= cycle || release_all) {
          ready.push_back(i);
          if (reads[i].beats == 0) any_first = true;
        }
      }
      if (slave.first_beats_first && any_first) {
        std::vector<int> firsts;
        for (int i : ready)
          if (reads[i].beats == 0) firsts.push_back(i);
        ready = firsts;
      }
      if (!ready.empty()) {
        Read &rd = reads[ready[rand_int(0, int(ready.size()) - 1)]];
        Line line = line_for_read(rd);
        top->m_axi_rvalid = 1;
        top->m_axi_rid = rd.id;
        top->m_axi_rlast = rd.beats == 1;
        top->m_axi_rresp = rd.resp[rd.beats];
        for (int i = 0; i < 8; i++) top->m_axi_rdata[i] = line[rd.beats * 8 + i];
      }
    }

    // Write responses, oldest first within an ID
    top->m_axi_bvalid = 0;
    if (chance(slave.b_valid)) {
      std::vector<int> ready;
      std::set<int> seen;
      for (int i = 0; i < int(writes.size()); i++) {
        if (seen.count(writes[i].id)) continue;
        seen.insert(writes[i].id);
        if (writes[i].done && writes[i].ready_at <= cycle) ready.push_back(i);
      }
      if (!ready.empty()) {
        Write &w = writes[ready[rand_int(0, int(ready.size()) - 1)]];
        top->m_axi_bvalid = 1;
        top->m_axi_bid = w.id;
        top->m_axi_bresp = w.resp;
      }
    }
  }

  Line line_for_read(const Read &rd) {
    if (rd.id >= kMshrs) {
      auto it = spill_mem.find(key(rd.ctx, rd.addr));
      if (it != spill_mem.end()) return it->second;
      return node_line(rd.ctx, rd.addr);
    }
    return node_line(rd.ctx, rd.addr);
  }

  void sample_slave() {
    // Read address
    if (top->m_axi_arvalid && top->m_axi_arready) {
      int id = top->m_axi_arid;
      int ctx = top->m_axi_aruser;
      uint64_t addr = top->m_axi_araddr;
      check(top->m_axi_arlen == 1 && top->m_axi_arsize == 5 && top->m_axi_arburst == 1 &&
                top->m_axi_arcache == 3 && top->m_axi_arprot == 2 && top->m_axi_arlock == 0 &&
                top->m_axi_arqos == 0 && (addr & 63) == 0,
            "read address attributes");
      check(id < kMshrs + kFillIds, "read ID out of range");
      for (auto &r : reads) check(r.id != id, "second read on ID " + std::to_string(id));
      if (id < kMshrs) {
        bool owner = false;
        for (auto &r : rays)
          if (r.state != RayState::Free && r.ctx == ctx && r.addr == addr &&
              (r.state == RayState::Chained || r.state == RayState::Pipe))
            owner = true;
        check(owner, "node read for a line that no chained ray of context " + std::to_string(ctx) + " wants");
        if (state[ctx] != kRunning) {
          // A context stopped in this very cycle has its stop cycle recorded later in the step
          int64_t stopped_at = last_state[ctx] == kRunning ? cycle : stop_cycle[ctx];
          bool early = false;
          for (auto &r : rays)
            if (r.state != RayState::Free && r.ctx == ctx && r.addr == addr && r.issued + 4 < stopped_at)
              early = true;
          check(early, "context " + std::to_string(ctx) + " started a read after it stopped");
        }
        for (auto &r : reads)
          check(!(r.id < kMshrs && r.ctx == ctx && r.addr == addr), "two reads of one line in one context");
        ar_count[ctx]++;
        line_reads[key(ctx, addr)]++;
        must_miss.erase(key(ctx, addr));
      } else {
        int f = id - kMshrs;
        check(fill_busy[f] && fill_ctx[f] == ctx && fill_addr[f] == addr, "stack fill read does not match its request");
      }
      Read rd;
      rd.id = id;
      rd.ctx = ctx;
      rd.addr = addr;
      rd.ready_at = cycle + rand_int(slave.latency_min, slave.latency_max);
      int forced = (id < kMshrs && slave.error_for) ? slave.error_for(ctx, addr) : -1;
      if (forced > 0) {
        rd.resp[rand_int(0, 1)] = forced;
      } else if (forced < 0 && rand_int(0, 999) < slave.error_rate) {
        rd.resp[rand_int(0, 1)] = chance(50) ? kSlvErr : kDecErr;
        if (chance(30)) rd.resp[0] = rd.resp[1] = kSlvErr;
      }
      reads.push_back(rd);
      outstanding[ctx]++;
      check(outstanding[ctx] <= recent_cap(ctx), "context " + std::to_string(ctx) + " above its cap of outstanding transactions");
    }

    // Read data
    if (top->m_axi_rvalid) {
      check(top->m_axi_rready, "RREADY low outside reset");
      for (int i = 0; i < int(reads.size()); i++) {
        Read &rd = reads[i];
        if (rd.id != int(top->m_axi_rid)) continue;
        rd.beats++;
        if (rd.beats == 2) {
          bool error = (rd.resp[0] | rd.resp[1]) & 2;
          if (error) {
            bool dec = rd.resp[0] == kDecErr || rd.resp[1] == kDecErr;
            expect_err[rd.ctx].push_back({false, dec ? 2 : 1, rd.addr});
            err_injected[rd.ctx]++;
          }
          if (rd.id < kMshrs) {
            (error ? last_err_fill : last_ok_fill)[key(rd.ctx, rd.addr)] = cycle;
          } else {
            fill_resp_expected[rd.id - kMshrs] = error ? 1 : 0;
          }
          outstanding[rd.ctx]--;
          reads.erase(reads.begin() + i);
        }
        break;
      }
    }

    // Write address and data, paired in order
    if (top->m_axi_awvalid && top->m_axi_awready) {
      uint64_t addr = top->m_axi_awaddr;
      int ctx = top->m_axi_awuser;
      check(top->m_axi_awlen == 1 && top->m_axi_awsize == 5 && top->m_axi_awburst == 1 &&
                top->m_axi_awcache == 3 && top->m_axi_awprot == 2 && (addr & 63) == 0,
            "write address attributes");
      aw_ctx_addr.push_back({ctx, addr});
      aw_queue.push_back({int(top->m_axi_awid), addr});
      outstanding[ctx]++;
      check(outstanding[ctx] <= recent_cap(ctx), "context " + std::to_string(ctx) + " above its cap with a write");
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      std::array<uint32_t, 8> beat;
      for (int i = 0; i < 8; i++) beat[i] = top->m_axi_wdata[i];
      check(bool(top->m_axi_wlast) == (w_beats.size() % 2 == 1), "WLAST on the wrong beat");
      check(top->m_axi_wstrb == 0xffffffffu, "WSTRB not all ones");
      w_beats.push_back(beat);
    }
    while (!aw_queue.empty() && w_beats.size() >= 2) {
      Write w;
      w.id = aw_queue.front().first;
      w.ctx = aw_ctx_addr.front().first;
      w.addr = aw_ctx_addr.front().second;
      for (int i = 0; i < 8; i++) {
        w.data[i] = w_beats[0][i];
        w.data[8 + i] = w_beats[1][i];
      }
      w_beats.erase(w_beats.begin(), w_beats.begin() + 2);
      aw_queue.pop_front();
      aw_ctx_addr.pop_front();
      w.ready_at = cycle + rand_int(slave.latency_min, slave.latency_max);
      w.done = true;
      if (rand_int(0, 999) < slave.write_error_rate) w.resp = chance(50) ? kSlvErr : kDecErr;
      spill_mem[key(w.ctx, w.addr)] = w.data;
      writes.push_back(w);
    }

    // Write response
    if (top->m_axi_bvalid) {
      check(top->m_axi_bready, "BREADY low outside reset");
      for (auto it = writes.begin(); it != writes.end(); ++it) {
        if (it->id != int(top->m_axi_bid)) continue;
        if (it->resp & 2) {
          expect_err[it->ctx].push_back({true, it->resp == kDecErr ? 2 : 1, it->addr});
          err_injected[it->ctx]++;
          spill_poisoned.insert(key(it->ctx, it->addr));
        }
        if (wr_order[it->id].empty()) {
          fail("write response with nothing outstanding on its ID");
        } else {
          expect_wresp.push_back({wr_order[it->id].front(), bool(it->resp & 2)});
          wr_order[it->id].pop_front();
        }
        spill_inflight[key(it->ctx, it->addr)]--;
        outstanding[it->ctx]--;
        writes.erase(it);
        break;
      }
    }
  }

  // Stack side of the AXI master
  void drive_stack() {
    bool start = stack_traffic && !stack_ctx.empty();
    if (start && !wr_active && chance(10)) {
      wr_ctx = stack_ctx[rand_int(0, int(stack_ctx.size()) - 1)];
      if (state[wr_ctx] == kRunning) {
        wr_slot = rand_int(0, 63);
        wr_addr = kSpillBase + uint64_t(wr_ctx) * 0x100000 + uint64_t(wr_slot) * 0x800 + uint64_t(rand_int(0, 3)) * 64;
        // No spill of a block while its fill is requested or outstanding
        bool busy = frd_active && frd_ctx == wr_ctx && frd_addr == wr_addr;
        for (int f = 0; f < kFillIds; f++)
          if (fill_busy[f] && fill_ctx[f] == wr_ctx && fill_addr[f] == wr_addr) busy = true;
        if (!busy) {
          for (auto &w : wr_data) w = uint32_t(rng());
          wr_active = true;
        }
      }
    }
    if (start && !frd_active && chance(8)) {
      int f = rand_int(0, kFillIds - 1);
      int ctx = stack_ctx[rand_int(0, int(stack_ctx.size()) - 1)];
      if (!fill_busy[f] && state[ctx] == kRunning) {
        // Only blocks whose writes have all responded, as the stack guarantees
        std::vector<uint64_t> candidates;
        for (auto &kv : spill_mem) {
          if (int(kv.first >> 48) != ctx) continue;
          if (spill_poisoned.count(kv.first) || spill_inflight[kv.first] > 0) continue;
          if (wr_active && key(wr_ctx, wr_addr) == kv.first) continue;
          candidates.push_back(kv.first);
        }
        if (!candidates.empty()) {
          uint64_t k = candidates[rand_int(0, int(candidates.size()) - 1)];
          frd_active = true;
          frd_id = f;
          frd_ctx = ctx;
          frd_addr = k & ((1ull << 48) - 1);
        }
      }
    }
    top->s_wr_valid = wr_active;
    top->s_wr_slot = wr_slot;
    top->s_wr_ctx = wr_ctx;
    top->s_wr_addr = wr_addr;
    for (int i = 0; i < 16; i++) top->s_wr_data[i] = wr_data[i];
    top->s_frd_valid = frd_active;
    top->s_frd_id = frd_id;
    top->s_frd_ctx = frd_ctx;
    top->s_frd_addr = frd_addr;
  }

  void sample_stack() {
    if (top->s_wr_valid && top->s_wr_ready) {
      wr_order[wr_slot % 32].push_back(wr_slot);
      spill_inflight[key(wr_ctx, wr_addr)]++;
      wr_active = false;
    }
    if (top->s_frd_valid && top->s_frd_ready) {
      fill_busy[frd_id] = true;
      fill_ctx[frd_id] = frd_ctx;
      fill_addr[frd_id] = frd_addr;
      frd_active = false;
    }
    if (top->m_wresp_valid) {
      if (expect_wresp.empty()) {
        fail("unexpected write response");
      } else {
        auto e = expect_wresp.front();
        expect_wresp.pop_front();
        check(int(top->m_wresp_slot) == e.first && bool(top->m_wresp_error) == e.second,
              "write response slot " + std::to_string(top->m_wresp_slot) + " expected " + std::to_string(e.first));
        stack_writes_done++;
      }
    }
    if (top->m_sfill_valid) {
      int f = top->m_sfill_id;
      check(fill_busy[f], "fill response for an idle tracker");
      auto it = fill_resp_expected.find(f);
      bool error = it != fill_resp_expected.end() && it->second;
      check(bool(top->m_sfill_error) == error, "fill response error flag");
      if (!error) {
        Line want = spill_mem[key(fill_ctx[f], fill_addr[f])];
        bool same = true;
        for (int i = 0; i < 16; i++)
          if (top->m_sfill_data[i] != want[i]) same = false;
        check(same, "stack fill data");
      }
      fill_resp_expected.erase(f);
      fill_busy[f] = false;
      stack_fills_done++;
    }
  }

  // Every report names an error that happened, in order per context, and the
  // first error of a context is always reported; later ones may be merged
  void sample_errors() {
    if (!top->m_err_valid) return;
    int ctx = top->m_err_ctx;
    ErrorReport got{bool(top->m_err_write), int(top->m_err_kind), uint64_t(top->m_err_addr)};
    auto &q = expect_err[ctx];
    int match = -1;
    for (int i = 0; i < int(q.size()); i++) {
      if (q[i].write == got.write && q[i].kind == got.kind && q[i].addr == got.addr) {
        match = i;
        break;
      }
    }
    char text[160];
    std::snprintf(text, sizeof text, "error report context %d write %d kind %d address %llx", ctx, int(got.write),
                  got.kind, (unsigned long long)got.addr);
    check(match >= 0, std::string(text) + " matches no failed response");
    check(match <= 0 || err_reports[ctx] > 0, std::string(text) + " is not the context's first error");
    if (match >= 0) q.erase(q.begin(), q.begin() + match + 1);
    err_reports[ctx]++;
  }

  // A transaction taken under the old cap may reach the bus a few cycles
  // after the cap was lowered
  int cap_history[kContexts][8] = {};
  int recent_cap(int c) {
    int m = cap[c];
    for (int i = 0; i < 8; i++) m = std::max(m, cap_history[c][i]);
    return m;
  }

  void sample_status() {
    if (top->m_mshr_release) releases++;
    if (top->m_fill_seen) last_fill_cycle = cycle;
    if (top->m_drop_held) drops_held++;
    if (top->m_drop_seen) drops++;
    for (int c = 0; c < kContexts; c++) cap_history[c][cycle % 8] = cap[c];
    for (int c = 0; c < kContexts; c++) {
      if (mask[c] != last_mask[c] || cap[c] != last_cap[c] || state[c] != last_state[c]) config_count++;
      if (state[c] != kRunning && last_state[c] == kRunning) stop_cycle[c] = cycle;
      last_state[c] = state[c];
      last_mask[c] = mask[c];
      last_cap[c] = cap[c];
    }
    for (int c = 0; c < kContexts; c++) {
      // A lowered cap takes nothing away, it only stops new allocations
      int h = held(c);
      check(h <= cap[c] || h <= prev_held[c], "context " + std::to_string(c) + " holds " + std::to_string(h) +
                                                  " MSHRs above its cap");
      prev_held[c] = h;
    }
  }

  void step() {
    if (before_cycle) before_cycle(*this);
    apply_config();
    drive_lookups();
    if (after_lookups) after_lookups(*this);
    drive_slave();
    drive_stack();
    top->m_replay_ready = chance(replay_ready_rate);
    top->m_fail_ready = chance(replay_ready_rate);
    top->s_sweep_req = sweep_req;
    top->clk = 0;
    top->eval();

    take_result(0);
    take_result(1);
    take_replay();
    take_fail();
    sample_slave();
    sample_stack();
    sample_errors();
    sample_status();
    check((top->m_sweep_done & ~sweep_req) == 0, "sweep done for a context that did not ask");
    sweep_done |= top->m_sweep_done;
    if (before_edge) before_edge(*this);

    top->clk = 1;
    top->eval();
    cycle++;
    top->clk = 0;
    top->eval();
  }

  bool quiet() {
    if (alive_all() != 0 || !reads.empty() || !writes.empty() || wr_active || frd_active) return false;
    for (int f = 0; f < kFillIds; f++)
      if (fill_busy[f]) return false;
    return true;
  }

  // Run until every ray has finished and the memory side is idle
  bool drain(int64_t limit) {
    int64_t end = cycle + limit;
    bool old = stack_traffic;
    stack_traffic = false;
    while (cycle < end) {
      step();
      if (quiet()) {
        for (int i = 0; i < 20; i++) step();
        stack_traffic = old;
        return true;
      }
    }
    stack_traffic = old;
    int fills = 0;
    for (int f = 0; f < kFillIds; f++) fills += fill_busy[f];
    char text[200];
    std::snprintf(text, sizeof text,
                  "watchdog: %d rays, %d reads, %d writes, %d fills outstanding, write request %d, fill request %d",
                  alive_all(), int(reads.size()), int(writes.size()), fills, int(wr_active), int(frd_active));
    fail(text);
    return false;
  }

  void check_idle() {
    check(top->m_free_mshrs == kMshrs, "free MSHRs " + std::to_string(top->m_free_mshrs) + " after the drain");
    for (int c = 0; c < kContexts; c++) {
      check(held(c) == 0, "context " + std::to_string(c) + " still holds MSHRs");
    }
    for (int c = 0; c < kContexts; c++)
      check(err_injected[c] == 0 || err_reports[c] > 0, "no error report for context " + std::to_string(c));
    check(expect_wresp.empty(), "write responses missing");
  }
};

// Test registry
struct Result {
  int passed = 0;
  int failed = 0;
};

Result g_result;
VerilatedContext *g_context = nullptr;

void report(const std::string &name, Bench &b, const std::string &detail) {
  VerilatedContext *context = g_context;
  if (context->gotError()) {
    b.failures.push_back("an assertion of a bound checker failed");
    context->gotError(false);
  }
  if (b.failures.empty()) {
    g_result.passed++;
    std::printf("  pass %s: %s (%d checks)\n", name.c_str(), detail.c_str(), b.checks);
  } else {
    g_result.failed++;
    std::printf("  FAIL %s (seed %u): %s\n", name.c_str(), g_seed, detail.c_str());
    for (auto &f : b.failures) std::printf("    %s\n", f.c_str());

    // Stop at the first failed case, because the later cases can run on for minutes
    // against a broken cache
    std::printf("cache: %d passed, %d failed, later cases not run\n", g_result.passed, g_result.failed);
    std::fflush(stdout);
    std::exit(1);
  }
}

uint64_t set_addr(int set, int tag) { return 0x20000000ull + uint64_t(tag) * 4096 + uint64_t(set) * 64; }

// Random traffic from several contexts with their own masks and caps
void test_random(VerilatedContext *context, const std::string &name, uint64_t seed, int cycles, bool errors,
                 bool stack) {
  Bench b(context, seed);
  const int ctxs[5] = {0, 3, 5, 9, 14};
  const int masks[5] = {0x0f, 0x30, 0xc0, 0x3c, 0x81};
  const int caps[5] = {8, 6, 6, 6, 6};
  int ws[kContexts];
  for (int i = 0; i < 5; i++) {
    b.mask[ctxs[i]] = masks[i];
    b.cap[ctxs[i]] = caps[i];
    b.state[ctxs[i]] = kRunning;
    ws[ctxs[i]] = 40 + 60 * i;
  }
  b.slave.error_rate = errors ? 25 : 0;
  b.slave.write_error_rate = errors ? 20 : 0;
  b.stack_traffic = stack;
  b.stack_ctx = {0, 3, 9};
  b.next_addr = [ws](Bench &bench, int ctx) {
    // Equal addresses in different contexts on purpose
    return set_addr(bench.rand_int(0, 63), bench.rand_int(0, ws[ctx] / 16));
  };
  int64_t end = b.cycle + cycles;
  int started = 0;
  while (b.cycle < end) {
    for (int s = 0; s < 96; s++) {
      if (b.rays[s].state == RayState::Free && b.chance(20)) {
        int c = ctxs[b.rand_int(0, 4)];
        b.start_ray(s, c, b.next_addr(b, c), b.chance(40), b.rand_int(1, 12), b.cycle + 1);
        started++;
      }
    }
    b.step();
  }
  b.drain(20000);
  b.check_idle();
  char text[200];
  std::snprintf(text, sizeof text, "%d rays, %d hits, %d chained, %d waits, %d retries, %d MEM_ERROR, %d spills, %d fills",
                started, b.hits, b.chained, b.waited, b.retried, b.mem_errors, b.stack_writes_done,
                b.stack_fills_done);
  report(name, b, text);
}

// DR01: back-to-back misses to one line, from one port and from both
void test_dr01_same_line(VerilatedContext *context) {
  Bench b(context, 101);
  b.state[0] = kRunning;
  b.cap[0] = 8;
  b.slave.latency_min = b.slave.latency_max = 30;
  b.slave.ar_ready = 100;
  b.allow_issue = false;
  uint64_t line = set_addr(7, 3);
  int slot = 0;
  // Pattern per cycle: box only, both ports, leaf only
  for (int round = 0; round < 3; round++) {
    uint64_t addr = line + uint64_t(round) * 4096 * 4;
    for (int t = 0; t < 6; t++) {
      b.drive_lookups();
      if (round != 2) {
        b.start_ray(slot, 0, addr, false, 1, b.cycle);
        b.issue(slot++, 0);
      }
      if (round != 0) {
        b.start_ray(slot, 0, addr, true, 1, b.cycle);
        b.issue(slot++, 1);
      }
      b.apply_config();
      b.drive_slave();
      b.top->m_replay_ready = 1;
      b.top->m_fail_ready = 1;
      b.top->clk = 0;
      b.top->eval();
      b.take_result(0);
      b.take_result(1);
      b.take_replay();
      b.sample_slave();
      b.sample_status();
      b.top->clk = 1;
      b.top->eval();
      b.cycle++;
      b.top->s_box_valid = 0;
      b.top->s_leaf_valid = 0;
    }
  }
  b.allow_issue = true;
  b.drain(3000);
  b.check(b.ar_count[0] == 3, "expected one read per line, saw " + std::to_string(b.ar_count[0]));
  b.check(b.retried == 0, "every ray should wait on its line's MSHR, " + std::to_string(b.retried) + " retried");
  b.check_idle();
  report("dr01-one-line", b, std::to_string(slot) + " rays on 3 lines, " + std::to_string(b.ar_count[0]) + " reads");
}

// DR01: two lines of one set under a one-way mask, a cycle apart and in one cycle
void test_dr01_one_way(VerilatedContext *context) {
  Bench b(context, 102);
  b.state[0] = kRunning;
  b.mask[0] = 0x10;
  b.cap[0] = 8;
  b.state[1] = kRunning;
  b.mask[1] = 0xef;
  b.cap[1] = 8;
  b.slave.latency_min = 5;
  b.slave.latency_max = 25;
  b.allow_issue = false;
  int slot = 0;
  for (int round = 0; round < 40; round++) {
    int set = round % 64;
    uint64_t p = set_addr(set, 1 + round);
    uint64_t q = set_addr(set, 2 + round);
    bool same_cycle = round % 2;
    for (int t = 0; t < 2; t++) {
      b.drive_lookups();
      if (t == 0) {
        b.start_ray(slot, 0, p, false, 1, b.cycle);
        b.issue(slot++, 0);
        if (same_cycle) {
          b.start_ray(slot, 0, q, true, 1, b.cycle);
          b.issue(slot++, 1);
        }
      } else if (!same_cycle) {
        b.start_ray(slot, 0, q, false, 1, b.cycle);
        b.issue(slot++, 0);
      }
      b.apply_config();
      b.drive_slave();
      b.top->m_replay_ready = 1;
      b.top->m_fail_ready = 1;
      b.top->clk = 0;
      b.top->eval();
      b.take_result(0);
      b.take_result(1);
      b.take_replay();
      b.sample_slave();
      b.sample_status();
      b.top->clk = 1;
      b.top->eval();
      b.cycle++;
    }
    slot %= 200;
    b.allow_issue = true;
    b.drain(2000);
    b.allow_issue = false;
  }
  b.check_idle();
  report("dr01-one-way", b, "40 pairs, " + std::to_string(b.waited) + " waits, " + std::to_string(b.retried) + " retries");
}

// DR02: fills landing in the cycle of a secondary-miss lookup, by latency sweep
void test_dr02(VerilatedContext *context) {
  Bench b(context, 103);
  b.state[2] = kRunning;
  b.cap[2] = 8;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  b.allow_issue = false;
  int total = 0;
  for (int latency = 0; latency <= 16; latency++) {
    b.slave.latency_min = b.slave.latency_max = latency;
    uint64_t addr = set_addr(latency, 50 + latency);
    for (int t = 0; t < 30; t++) {
      b.drive_lookups();
      b.start_ray(t * 2, 2, addr, false, 1, b.cycle);
      b.issue(t * 2, 0);
      b.start_ray(t * 2 + 1, 2, addr, true, 1, b.cycle);
      b.issue(t * 2 + 1, 1);
      total += 2;
      b.apply_config();
      b.drive_slave();
      b.top->m_replay_ready = 1;
      b.top->m_fail_ready = 1;
      b.top->clk = 0;
      b.top->eval();
      b.take_result(0);
      b.take_result(1);
      b.take_replay();
      b.sample_slave();
      b.sample_status();
      b.top->clk = 1;
      b.top->eval();
      b.cycle++;
    }
    b.top->s_box_valid = 0;
    b.top->s_leaf_valid = 0;
    b.allow_issue = true;
    b.drain(3000);
    b.allow_issue = false;
  }
  b.check_idle();
  report("dr02-latency-sweep", b, std::to_string(total) + " lookups over latencies 0..16, " +
                                      std::to_string(b.chained) + " chained, " + std::to_string(b.retried) +
                                      " retried");
}

// DR03: a read error while other lines of the context have chained rays
void test_dr03(VerilatedContext *context) {
  Bench b(context, 104);
  b.state[4] = kRunning;
  b.cap[4] = 12;
  b.state[6] = kRunning;
  b.cap[6] = 4;
  b.slave.latency_min = 20;
  b.slave.latency_max = 80;
  uint64_t bad = set_addr(9, 1);
  b.slave.error_for = [bad](int ctx, uint64_t addr) { return (ctx == 4 && addr == bad) ? kSlvErr : 0; };
  b.next_addr = [](Bench &bench, int) { return set_addr(bench.rand_int(0, 15), bench.rand_int(0, 3)); };
  for (int round = 0; round < 4; round++) {
    for (int s = 0; s < 120; s++) {
      int ctx = s < 100 ? 4 : 6;
      uint64_t addr = (s % 5 == 0 && ctx == 4) ? bad : set_addr(s % 16, s % 3);
      b.start_ray(s, ctx, addr, s % 2, 3, b.cycle + s / 4);
    }
    b.drain(20000);
  }
  b.check(b.mem_errors > 0, "no ray saw MEM_ERROR");
  b.check_idle();
  report("dr03-error-with-chains", b, std::to_string(b.mem_errors) + " MEM_ERROR, all MSHRs free afterwards");
}

// All 40 read IDs outstanding, first beats of every read before any second beat
void test_all_ids(VerilatedContext *context) {
  Bench b(context, 105);
  // The caps here sum over 32 on purpose, to reach every read ID at once
  b.state[0] = kRunning;
  b.cap[0] = 16;
  b.state[1] = kRunning;
  b.cap[1] = 16;
  b.state[2] = kRunning;
  b.cap[2] = 8;
  b.slave.hold_reads = 40;
  b.slave.hold_timeout = 600;
  b.slave.first_beats_first = true;
  b.slave.ar_ready = 100;
  b.stack_traffic = false;
  // Spill blocks of context 2 that the fills read back
  for (int f = 0; f < kFillIds; f++) {
    uint64_t addr = kSpillBase + 0x200000 + uint64_t(f) * 64;
    Line l;
    for (auto &w : l) w = uint32_t(b.rng());
    b.spill_mem[key(2, addr)] = l;
  }
  for (int s = 0; s < 32; s++) {
    b.start_ray(s, s < 16 ? 0 : 1, set_addr(s, 7), s % 2, 1, b.cycle + s / 2);
  }
  int fills = 0;
  int64_t end = b.cycle + 4000;
  int max_reads = 0;
  while (b.cycle < end) {
    b.top->s_frd_valid = 0;
    if (fills < kFillIds) {
      b.frd_active = true;
      b.frd_id = fills;
      b.frd_ctx = 2;
      b.frd_addr = kSpillBase + 0x200000 + uint64_t(fills) * 64;
    }
    b.stack_traffic = false;
    // Drive the fill request by hand
    b.apply_config();
    b.drive_lookups();
    b.drive_slave();
    b.top->s_wr_valid = 0;
    b.top->s_frd_valid = b.frd_active;
    b.top->s_frd_id = b.frd_id;
    b.top->s_frd_ctx = b.frd_ctx;
    b.top->s_frd_addr = b.frd_addr;
    b.top->m_replay_ready = 1;
    b.top->m_fail_ready = 1;
    b.top->clk = 0;
    b.top->eval();
    b.take_result(0);
    b.take_result(1);
    b.take_replay();
    b.take_fail();
    b.sample_slave();
    if (b.top->s_frd_valid && b.top->s_frd_ready) fills++;
    b.sample_stack();
    b.sample_errors();
    b.sample_status();
    b.top->clk = 1;
    b.top->eval();
    b.cycle++;
    max_reads = std::max(max_reads, int(b.reads.size()));
    if (b.quiet() && fills == kFillIds) break;
  }
  b.check(max_reads == 40, "only " + std::to_string(max_reads) + " reads were outstanding at once");
  b.check(b.stack_fills_done == kFillIds, "stack fills missing");
  b.drain(2000);
  b.check_idle();
  report("all-ids-interleaved", b, std::to_string(max_reads) + " reads outstanding, first beats first");
}

// A context at its cap waits on its miss-wait list while another keeps hitting
void test_cap_wait(VerilatedContext *context) {
  Bench b(context, 106);
  b.state[0] = kRunning;
  b.cap[0] = 2;
  b.mask[0] = 0x0f;
  b.state[1] = kRunning;
  b.cap[1] = 8;
  b.mask[1] = 0xf0;
  b.slave.latency_min = 40;
  b.slave.latency_max = 60;
  // Warm context 1 on one line per set
  for (int s = 0; s < 64; s++) b.start_ray(s, 1, set_addr(s, 0), s % 2, 1, b.cycle + s);
  b.drain(5000);
  int warm_reads = b.ar_count[1];
  b.next_addr = [](Bench &bench, int ctx) {
    return ctx == 1 ? set_addr(bench.rand_int(0, 63), 0) : set_addr(bench.rand_int(0, 63), 1 + bench.rand_int(0, 9));
  };
  int box_hits_before = b.hits;
  for (int s = 0; s < 60; s++) b.start_ray(s, 0, b.next_addr(b, 0), s % 2, 2, b.cycle);
  int victim_lookups = 0;
  int64_t end = b.cycle + 6000;
  while (b.cycle < end && b.alive(0) > 0) {
    // Context 1 looks up every cycle on the box port
    for (int s = 200; s < 216; s++)
      if (b.rays[s].state == RayState::Free) b.start_ray(s, 1, b.next_addr(b, 1), false, 1, b.cycle);
    b.step();
    if (b.top->s_box_valid && b.top->s_box_ctx == 1) victim_lookups++;
  }
  int max_waits = 0;
  b.drain(10000);
  for (auto &r : b.rays) max_waits = std::max(max_waits, r.waits);
  b.check(b.waited > 0, "no ray of the capped context waited");
  b.check(b.ar_count[1] == warm_reads, "the hitting context missed after its warm-up");
  b.check_idle();
  report("cap-miss-wait", b, std::to_string(b.waited) + " waits, " + std::to_string(victim_lookups) +
                                 " lookups of the other context, " + std::to_string(b.hits - box_hits_before) +
                                 " hits");
}

// Cap and mask written while rays wait: the waiting rays are released
void test_config_change(VerilatedContext *context) {
  Bench b(context, 110);
  b.state[7] = kRunning;
  b.cap[7] = 1;
  b.mask[7] = 0x0f;
  b.slave.latency_min = 30;
  b.slave.latency_max = 50;
  b.next_addr = [](Bench &bench, int) { return set_addr(bench.rand_int(0, 63), bench.rand_int(0, 5)); };
  for (int s = 0; s < 48; s++) b.start_ray(s, 7, b.next_addr(b, 7), s % 2, 3, b.cycle);
  for (int i = 0; i < 300; i++) b.step();
  int waits_before = b.waited;
  b.cap[7] = 6;
  for (int i = 0; i < 600; i++) b.step();
  b.mask[7] = 0x01;
  for (int i = 0; i < 600; i++) b.step();
  b.cap[7] = 2;
  b.mask[7] = 0xc0;
  b.drain(20000);
  b.check(waits_before > 0, "no ray waited before the cap was raised");
  b.check_idle();
  report("config-change", b, std::to_string(b.waited) + " waits across cap and mask writes");
}

// A context reset while its rays wait for a way that another context pins:
// the stopped context's miss-wait list is handed back at once
void test_reset_while_waiting(VerilatedContext *context) {
  Bench b(context, 111);
  b.state[12] = kRunning;
  b.mask[12] = 0x01;
  b.cap[12] = 4;
  b.state[13] = kRunning;
  b.mask[13] = 0x01;
  b.cap[13] = 4;
  b.slave.latency_min = b.slave.latency_max = 10;
  // Context 13 pins way 0 of set 3 and then stops issuing
  b.start_ray(0, 13, set_addr(3, 1), false, 2, b.cycle);
  for (int i = 0; i < 200 && !(b.rays[0].state == RayState::Ready && b.rays[0].reissue); i++) b.step();
  b.hold_issue[13] = true;
  b.check(b.rays[0].reissue, "context 13 was not replayed from its chain");
  for (int s = 1; s < 6; s++) b.start_ray(s, 12, set_addr(3, 1 + s), s % 2, 1, b.cycle);
  for (int i = 0; i < 200; i++) b.step();
  b.check(b.waited >= 5, "context 12 did not wait for the pinned way");
  b.state[12] = kResetting;
  int64_t start = b.cycle;
  bool quiet = false;
  while (b.cycle < start + 1000) {
    b.step();
    if (b.alive(12) == 0 && ((b.top->m_ctx_quiet >> 12) & 1)) {
      quiet = true;
      break;
    }
  }
  b.check(quiet, "context 12 never became quiet while waiting for a pinned way");
  int64_t quiet_after = b.cycle - start;
  b.sweep_req = 1 << 12;
  while (b.cycle < start + 1200 && !((b.sweep_done >> 12) & 1)) b.step();
  b.check((b.sweep_done >> 12) & 1, "sweep of context 12 did not finish");
  b.sweep_req = 0;
  b.state[12] = kDisabled;
  b.hold_issue[13] = false;
  b.drain(3000);
  b.check_idle();
  report("reset-while-waiting", b, "context quiet " + std::to_string(quiet_after) + " cycles after its reset");
}

// Protocol model case: held MSHRs and outstanding transactions are separate
// counts. Context 0 (cap 1) holds an MSHR for two replayed rays that it does
// not issue yet, and its spill write must still go out.
void test_separate_counts(VerilatedContext *context) {
  Bench b(context, 112);
  b.state[0] = kRunning;
  b.cap[0] = 1;
  b.slave.latency_min = b.slave.latency_max = 8;
  uint64_t p = set_addr(4, 2);
  b.start_ray(0, 0, p, false, 2, b.cycle);
  b.start_ray(1, 0, p, true, 2, b.cycle);
  for (int i = 0; i < 200 && !(b.rays[0].reissue && b.rays[1].reissue); i++) b.step();
  b.hold_issue[0] = true;
  b.check(b.held(0) == 1, "the replayed rays do not hold their MSHR");
  b.stack_ctx = {0};
  b.spill_mem.clear();
  b.wr_active = true;
  b.wr_slot = 9;
  b.wr_ctx = 0;
  b.wr_addr = kSpillBase + 0x900;
  for (auto &w : b.wr_data) w = uint32_t(b.rng());
  int64_t start = b.cycle;
  int64_t taken = -1;
  while (b.cycle < start + 300 && b.stack_writes_done == 0) {
    b.step();
    if (taken < 0 && !b.wr_active) taken = b.cycle - start;
  }
  int64_t answered = b.cycle - start;
  b.check(b.stack_writes_done == 1, "the spill write of a context holding its cap of MSHRs never went out");
  b.hold_issue[0] = false;
  b.drain(2000);
  b.check_idle();
  report("model-separate-counts", b, "spill taken after " + std::to_string(taken) + " cycles and answered after " +
                                         std::to_string(answered) + " while the cap's MSHR was held");
}

// Protocol model case: a way freed by one context wakes the waiting rays of
// another context whose mask holds that way, here after a failed read
void test_wake_across(VerilatedContext *context) {
  Bench b(context, 113);
  b.state[0] = kRunning;
  b.mask[0] = 0x01;
  b.cap[0] = 2;
  b.state[1] = kRunning;
  b.mask[1] = 0x01;
  b.cap[1] = 2;
  b.slave.latency_min = b.slave.latency_max = 40;
  uint64_t bad = set_addr(6, 1);
  b.slave.error_for = [bad](int ctx, uint64_t addr) { return (ctx == 1 && addr == bad) ? kDecErr : 0; };
  b.start_ray(0, 1, bad, false, 1, b.cycle);
  for (int i = 0; i < 10; i++) b.step();
  b.start_ray(1, 0, set_addr(6, 2), false, 1, b.cycle);
  b.start_ray(2, 0, set_addr(6, 3), true, 1, b.cycle);
  for (int i = 0; i < 20; i++) b.step();
  b.check(b.waited >= 2, "context 0 did not wait for the way that context 1 holds");
  b.drain(2000);
  b.check(b.mem_errors == 1, "context 1's ray did not fail");
  b.check_idle();
  report("model-wake-across-contexts", b, std::to_string(b.waited) + " waits, woken by the other context's failed read");
}

// Protocol model case: a read error leaves the failed tag in both tag copies.
// A later lookup must not take the invalid way for a miss while the line is
// valid in another way.
void test_stale_tag(VerilatedContext *context) {
  Bench b(context, 114);
  b.state[2] = kRunning;
  b.mask[2] = 0x03;
  b.cap[2] = 4;
  b.slave.latency_min = b.slave.latency_max = 6;
  uint64_t p = set_addr(11, 4);
  int failures_left = 1;
  b.slave.error_for = [p, &failures_left](int ctx, uint64_t addr) {
    if (ctx == 2 && addr == p && failures_left > 0) {
      failures_left--;
      return kSlvErr;
    }
    return 0;
  };
  b.start_ray(0, 2, p, false, 1, b.cycle);
  b.drain(1000);
  b.start_ray(1, 2, p, false, 1, b.cycle);
  b.drain(1000);
  int reads = b.ar_count[2];
  for (int s = 2; s < 10; s++) b.start_ray(s, 2, p, s % 2, 1, b.cycle + s);
  b.drain(1000);
  b.check(reads == 2 && b.ar_count[2] == 2, "line read again after it was installed: " + std::to_string(b.ar_count[2]) + " reads");
  b.check(b.mem_errors == 1, "the first read did not fail its ray");
  b.check_idle();
  report("model-stale-tag", b, std::to_string(b.ar_count[2]) + " reads, " + std::to_string(b.hits) + " hits");
}

// Protocol model case: an MSHR is released in the cycle a ray decides to
// wait, one cycle before it joins the miss-wait list. The ray must still be
// woken. The release time is swept across the decision.
void test_release_on_join(VerilatedContext *context) {
  Bench b(context, 115);
  b.state[3] = kRunning;
  b.mask[3] = 0xff;
  b.cap[3] = 2;
  b.slave.latency_min = b.slave.latency_max = 4;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  b.issue_rate = 100;
  int rounds = 0;
  for (int offset = -4; offset <= 8; offset++) {
    // Rays 0 and 1 take both MSHRs of the cap and are held once replayed
    b.start_ray(0, 3, set_addr(20, 1 + rounds), false, 1, b.cycle);
    b.start_ray(1, 3, set_addr(21, 1 + rounds), true, 1, b.cycle);
    b.hold_issue[3] = false;
    for (int i = 0; i < 100 && !(b.rays[0].state == RayState::Chained && b.rays[1].state == RayState::Chained); i++)
      b.step();
    b.hold_issue[3] = true;
    for (int i = 0; i < 100 && !(b.rays[0].reissue && b.rays[1].reissue); i++) b.step();
    b.check(b.held(3) == 2, "rays 0 and 1 do not hold both MSHRs of the cap");
    b.rays[1].ready_at = b.cycle + 1000000;
    // Ray 2 misses a third line on the leaf port while ray 0's reissue on
    // the box port frees its MSHR; its decision lands 4 + offset cycles later
    int64_t now = b.cycle + 1;
    b.rays[0].ready_at = now;
    b.start_ray(2, 3, set_addr(22, 1 + rounds), true, 1, now + 1 + offset);
    b.hold_issue[3] = false;
    for (int i = 0; i < 40; i++) b.step();
    // Ray 1 still holds the other MSHR, so only ray 0's release can wake ray 2
    b.check(b.rays[2].state != RayState::Waiting,
            "ray 2 missed the release at offset " + std::to_string(offset) + " and still waits");
    b.rays[1].ready_at = b.cycle;
    b.drain(2000);
    rounds++;
  }
  b.check(b.waited >= 5, "too few rays waited across the release: " + std::to_string(b.waited));
  b.check_idle();
  report("model-release-on-join", b, std::to_string(rounds) + " release offsets, " + std::to_string(b.waited) + " waits");
}

// Protocol model cases on a victim way. Line P is valid and unpinned in way
// 3, the only way of context 5. Lookups of P go in every cycle on one port,
// from four cycles before to 45 cycles after a miss on line Q of the same set
// takes way 3, so they straddle Q's fill. Q goes on the other port, or on the
// same port in place of that cycle's lookup of P.
struct VictimLookup {
  int slot;
  int offset;  // cycles after Q's lookup
  int outcome;
};

struct VictimRun {
  std::vector<VictimLookup> lookups;
  int q_outcome = -1;
  int reads = 0;
};

VictimRun victim_run(Bench &b, int p_port, bool same_port = false) {
  int q_port = same_port ? p_port : 1 - p_port;
  int set = 40 + p_port + (same_port ? 2 : 0);
  uint64_t p = set_addr(set, 1);
  uint64_t q = set_addr(set, 2);
  int base = p_port * 100;
  VictimRun run;

  // Warm P into way 3
  b.start_ray(base, 5, p, p_port == 1, 1, b.cycle);
  b.drain(1000);
  int reads = b.ar_count[5];

  // P in every cycle, Q in the fifth
  int q_slot = base + 60;
  int64_t q_issued = 0;
  std::vector<std::pair<int, int64_t>> issued;
  b.allow_issue = false;
  for (int t = 0; t < 50; t++) {
    b.after_lookups = [&, t](Bench &bench) {
      int s = base + 1 + t;
      if (t != 4 || !same_port) {
        bench.start_ray(s, 5, p, p_port == 1, 1, bench.cycle);
        bench.issue(s, p_port);
        issued.push_back({s, bench.cycle});
      }
      if (t == 4) {
        bench.start_ray(q_slot, 5, q, q_port == 1, 1, bench.cycle);
        bench.issue(q_slot, q_port);
        q_issued = bench.cycle;
      }
    };
    b.step();
  }
  b.after_lookups = nullptr;
  b.allow_issue = true;
  b.drain(5000);

  for (auto &ray : issued) {
    run.lookups.push_back({ray.first, int(ray.second - q_issued), b.rays[ray.first].first_outcome});
  }
  run.q_outcome = b.rays[q_slot].first_outcome;
  run.reads = b.ar_count[5] - reads;
  return run;
}

void victim_setup(Bench &b) {
  b.state[5] = kRunning;
  b.mask[5] = 0x08;
  b.cap[5] = 4;
  b.slave.latency_min = b.slave.latency_max = 30;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
}

// Rule 13: a hit on P decided in or after the cycle Q takes way 3 must still
// return P's data, which the bench checks on every hit against the slave's
// contents. Only one read of Q and one more of P may follow.
void test_victim_data(VerilatedContext *context) {
  Bench b(context, 119);
  victim_setup(b);
  int before = 0;
  int after = 0;
  for (int p_port = 0; p_port < 2; p_port++) {
    std::string name = p_port ? "leaf" : "box";
    VictimRun run = victim_run(b, p_port);
    b.check(run.q_outcome == kChained, "miss on Q with P on the " + name + " port did not take way 3 (outcome " +
                                           std::to_string(run.q_outcome) + ")");
    for (auto &lookup : run.lookups) {
      std::string what = "lookup of P on the " + name + " port " + std::to_string(lookup.offset) + " cycles after Q's";
      if (lookup.offset < 0) {
        b.check(lookup.outcome == kHit, what + " did not hit (outcome " + std::to_string(lookup.outcome) + ")");
        before += lookup.outcome == kHit;
      } else {
        b.check(lookup.outcome == kHit || lookup.outcome == kWait,
                what + " neither hit nor waited for the way (outcome " + std::to_string(lookup.outcome) + ")");
        after += lookup.outcome == kHit;
      }
    }
    b.check(run.reads == 2, "expected one read of Q and one of P again, saw " + std::to_string(run.reads) + " reads");
  }
  b.check(after > 0, "no hit of P was decided once Q had taken its way");
  b.check_idle();
  report("model-victim-data", b,
         std::to_string(before) + " hits of the victim line before its way was taken and " + std::to_string(after) +
             " after, every one with the old data");
}

// Rule 8: a lookup of P decided after the cycle in which Q took way 3 must
// leave way 3 out of its tag compare, so with no other way in its mask it
// waits. Only a hit decided in the allocation cycle itself may use the old
// line. Q comes from the other port and from the same port, so the
// allocation meets the lookups of P in each of P1, P2 and P3.
void test_victim_bypass(VerilatedContext *context) {
  Bench b(context, 119);
  victim_setup(b);
  int late_hits = 0;
  int late_lookups = 0;
  for (int same_port = 0; same_port < 2; same_port++) {
    for (int p_port = 0; p_port < 2; p_port++) {
      std::string name = std::string(p_port ? "leaf" : "box") + " port, Q on the " + (same_port ? "same" : "other");
      VictimRun run = victim_run(b, p_port, same_port);
      b.check(run.q_outcome == kChained, "miss on Q with P on the " + name + " port did not take way 3 (outcome " +
                                             std::to_string(run.q_outcome) + ")");
      for (auto &lookup : run.lookups) {
        if (lookup.offset < 1) continue;
        b.check(lookup.outcome == kWait, "lookup of P on the " + name + " port " + std::to_string(lookup.offset) +
                                             " cycles after Q's did not wait for the way (outcome " +
                                             std::to_string(lookup.outcome) + ")");
        late_hits += lookup.outcome == kHit;
        late_lookups++;
      }
    }
  }
  b.check_idle();
  report("model-victim-bypass", b,
         std::to_string(late_hits) + " hits of P in " + std::to_string(late_lookups) +
             " lookups decided after its way was taken, Q on the other and the same port");
}

// The testbench's own model of one set, from the specification's lookup
// rules. Decisions apply in cycle order. A victim is the lowest unpinned way
// of the mask that is not recently used, else the lowest unpinned way. Two
// lookups deciding in one cycle both see the set as it stood before that
// cycle's allocation, so a hit is not checked against the other port's
// allocation of its own decision cycle.
struct SetModel {
  enum { kInvalid, kPending, kValid };
  struct Way {
    int state = kInvalid;
    int ctx = -1;
    uint64_t addr = 0;
    bool pinned = false;
    bool used = false;
  };
  Way way[8];

  int find(int ctx, uint64_t addr) const {
    for (int w = 0; w < 8; w++)
      if (way[w].state != kInvalid && way[w].ctx == ctx && way[w].addr == addr) return w;
    return -1;
  }

  int victim(int mask) const {
    for (int pass = 0; pass < 2; pass++)
      for (int w = 0; w < 8; w++)
        if (((mask >> w) & 1) && !way[w].pinned && (pass == 1 || !way[w].used)) return w;
    return -1;
  }

  // Outcome of a lookup, and the way it hits or takes
  int decide(int ctx, uint64_t addr, int mask, int *taken) const {
    int w = find(ctx, addr);
    *taken = w;
    if (w >= 0) return way[w].state == kValid ? kHit : kChained;
    *taken = victim(mask);
    return *taken >= 0 ? kChained : kWait;
  }

  // Hits and allocations of one cycle set their bits, and when every bit of
  // the set would be set only those of the cycle stay
  void touch(const std::vector<int> &ways) {
    bool all = true;
    for (int w = 0; w < 8; w++)
      if (!way[w].used && std::find(ways.begin(), ways.end(), w) == ways.end()) all = false;
    if (all)
      for (int w = 0; w < 8; w++) way[w].used = false;
    for (int w : ways) way[w].used = true;
  }

  void allocate(int w, int ctx, uint64_t addr) {
    way[w] = Way{kPending, ctx, addr, true, way[w].used};
  }

  // Fill, walk and the release once the chained rays have looked up again
  void settle() {
    for (auto &w : way) {
      if (w.state == kPending) w.state = kValid;
      w.pinned = false;
    }
  }

  // One cycle of decisions: the lookups see the set as it stood, the first
  // primary miss allocates, a second miss on its line joins it, and a miss
  // on another line gets RETRY
  std::vector<int> cycle(const std::vector<std::pair<int, uint64_t>> &lookups, int mask) {
    std::vector<int> outcomes;
    std::vector<int> touched;
    int alloc_way = -1;
    size_t alloc_index = 0;
    for (size_t i = 0; i < lookups.size(); i++) {
      int w;
      int outcome = decide(lookups[i].first, lookups[i].second, mask, &w);
      if (outcome == kHit) touched.push_back(w);
      if (outcome == kChained && find(lookups[i].first, lookups[i].second) < 0 && alloc_way >= 0 &&
          lookups[i] != lookups[alloc_index])
        outcome = kRetry;
      else if (outcome == kChained && find(lookups[i].first, lookups[i].second) < 0 && alloc_way < 0) {
        alloc_way = w;
        alloc_index = i;
      }
      outcomes.push_back(outcome);
    }
    if (alloc_way >= 0) {
      allocate(alloc_way, lookups[alloc_index].first, lookups[alloc_index].second);
      touched.push_back(alloc_way);
    }
    touch(touched);
    return outcomes;
  }

  // A context sweep leaves every line of the context invalid
  void sweep(int ctx) {
    for (auto &w : way)
      if (w.ctx == ctx) w.state = kInvalid;
  }
};

// A lookup issued on a fixed port in a fixed cycle, counted from the start
// of a script
struct Scripted {
  int at;
  int port;
  int slot;
  int ctx;
  uint64_t addr;
};

// Runs a script with the testbench's own picks held off, then lets every
// ray finish
void run_script(Bench &b, const std::vector<Scripted> &script, int cycles) {
  int64_t base = b.cycle;
  b.allow_issue = false;
  b.after_lookups = [&script, base](Bench &bench) {
    for (auto &s : script) {
      if (base + s.at != bench.cycle) continue;
      bench.start_ray(s.slot, s.ctx, s.addr, s.port == 1, 1, bench.cycle);
      bench.issue(s.slot, s.port);
    }
  };
  for (int t = 0; t < cycles; t++) b.step();
  b.after_lookups = nullptr;
  b.allow_issue = true;
}

// Brings a line in through one lookup and its fill, on the model as well
void warm_line(Bench &b, SetModel &model, int ctx, uint64_t addr, int mask, int slot) {
  model.cycle({{ctx, addr}}, mask);
  model.settle();
  b.start_ray(slot, ctx, addr, false, 1, b.cycle);
  b.drain(1000);
}

std::string outcome_name(int outcome) {
  static const char *names[4] = {"HIT", "CHAINED", "MISS_WAIT", "RETRY"};
  return outcome >= 0 && outcome < 4 ? names[outcome] : "none";
}

// A lookup deciding in the cycle after the other port allocated a line of
// its set. Line Q is allocated on one port, and one cycle later the other
// port looks up Q itself, line P in a way Q did not take, line R whose first
// victim Q took, or line P in the only way of its mask, which Q took. The
// model applies Q's allocation before the lookup, and the outcome, the reads
// of every line and the data of every hit must agree with it.
void test_other_port_alloc(VerilatedContext *context) {
  Bench b(context, 121);
  b.state[7] = kRunning;
  b.mask[7] = 0x03;
  b.cap[7] = 8;
  b.state[8] = kRunning;
  b.mask[8] = 0x01;
  b.cap[8] = 4;
  b.slave.latency_min = b.slave.latency_max = 30;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  static const char *kinds[4] = {"Q itself", "P beside Q", "R after Q's victim", "P in Q's victim"};
  int agreed = 0;
  for (int q_port = 0; q_port < 2; q_port++) {
    for (int kind = 0; kind < 4; kind++) {
      int set = 20 + q_port * 4 + kind;
      int ctx = kind == 3 ? 8 : 7;
      int mask = b.mask[ctx];
      uint64_t p = set_addr(set, 1);
      uint64_t q = set_addr(set, 2);
      uint64_t r = set_addr(set, 3);
      uint64_t look = kind == 0 ? q : kind == 2 ? r : p;
      SetModel model;
      warm_line(b, model, ctx, p, mask, 10);
      int p_reads = b.line_reads[key(ctx, p)];

      std::vector<int> want = model.cycle({{ctx, q}}, mask);
      std::vector<int> want_look = model.cycle({{ctx, look}}, mask);
      std::vector<Scripted> script = {{0, q_port, 20, ctx, q}, {1, 1 - q_port, 21, ctx, look}};
      run_script(b, script, 12);
      b.drain(3000);

      std::string what = std::string(kinds[kind]) + " with Q on the " + (q_port ? "leaf" : "box") + " port";
      int got_q = b.rays[20].first_outcome;
      int got = b.rays[21].first_outcome;
      b.check(got_q == want[0], what + ": Q gave " + outcome_name(got_q) + ", model " + outcome_name(want[0]));
      b.check(got == want_look[0], what + ": lookup gave " + outcome_name(got) + ", model " + outcome_name(want_look[0]));
      agreed += got_q == want[0] && got == want_look[0];
      b.check(b.line_reads[key(ctx, q)] == 1, what + ": Q read " + std::to_string(b.line_reads[key(ctx, q)]) + " times");
      if (kind == 2)
        b.check(b.line_reads[key(ctx, r)] == 1, what + ": R read " + std::to_string(b.line_reads[key(ctx, r)]) + " times");
      // A ray that waited for P's way misses again once Q's MSHR is released
      int p_more = kind == 3 ? 1 : 0;
      b.check(b.line_reads[key(ctx, p)] == p_reads + p_more,
              what + ": P read " + std::to_string(b.line_reads[key(ctx, p)] - p_reads) + " more times, model " +
                  std::to_string(p_more));
    }
  }
  b.check_idle();
  report("other-port-alloc", b, std::to_string(agreed) + " of 8 pairs decided as the model, the second lookup one cycle after Q's allocation");
}

// Lookups of other contexts during a context's 64-cycle sweep. Context 10
// owns way 2 with one line in every set and is reset. While its sweep runs,
// context 11 (mask 0x04) misses on the same addresses in every third set,
// each decided from three cycles before to three after the sweep clears that
// set, and context 12 (mask 0x08, the same addresses again) looks up its own
// lines on the other port in every cycle. Every lookup of context 11 takes
// way 2 and every lookup of context 12 hits. Once context 10 runs again, each
// of its 64 lines is read again before it hits.
void test_sweep_lookups(VerilatedContext *context) {
  Bench b(context, 122);
  b.state[10] = kRunning;
  b.mask[10] = 0x04;
  b.cap[10] = 2;
  b.state[11] = kRunning;
  b.mask[11] = 0x04;
  b.cap[11] = 24;
  b.state[12] = kRunning;
  b.mask[12] = 0x08;
  b.cap[12] = 4;
  b.slave.latency_min = b.slave.latency_max = 10;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;

  std::vector<SetModel> sets(64);
  for (int set = 0; set < 64; set++) {
    warm_line(b, sets[set], 10, set_addr(set, 1), 0x04, 0);
    warm_line(b, sets[set], 12, set_addr(set, 1), 0x08, 1);
  }
  int reads_12 = b.ar_count[12];

  b.state[10] = kResetting;
  for (int i = 0; i < 10; i++) b.step();
  b.check((b.top->m_ctx_quiet >> 10) & 1, "context 10 is not quiet after its reset");

  // The request goes in at script cycle 6, and set k is swept in cycle 7 + k.
  // A lookup issued in cycle n decides in cycle n + 4.
  std::vector<Scripted> script;
  std::vector<int> planned(64, 0);
  for (int set = 0; set < 64; set += 3) {
    int offset = (set / 3) % 7 - 3;
    int at = 3 + set + offset;
    script.push_back({at, 0, 40 + set, 11, set_addr(set, 1)});
    planned[set] = at;
  }
  for (int at = 0; at < 76; at++) script.push_back({at, 1, 120 + at, 12, set_addr(at % 64, 1)});

  // Model: the sweep leaves way 2 invalid, which is as evictable as the valid
  // line it held, and the lines of context 12 stay
  std::vector<int> want_11(64, -1);
  std::vector<int> want_12;
  for (int set = 0; set < 64; set += 3) want_11[set] = sets[set].cycle({{11, set_addr(set, 1)}}, 0x04)[0];
  for (int set = 0; set < 64; set++) sets[set].sweep(10);
  for (int at = 0; at < 76; at++) want_12.push_back(sets[at % 64].cycle({{12, set_addr(at % 64, 1)}}, 0x08)[0]);

  int64_t base = b.cycle;
  int64_t done_at = -1;
  b.before_cycle = [&](Bench &bench) {
    if (bench.cycle == base + 6) bench.sweep_req = 1 << 10;
    if ((bench.sweep_done >> 10) & 1) {
      if (done_at < 0) done_at = bench.cycle - 1;
      bench.sweep_req = 0;
    }
  };
  run_script(b, script, 90);
  b.before_cycle = nullptr;
  b.check(done_at >= 0, "sweep of context 10 did not finish");
  b.drain(3000);

  int same_cycle = 0;
  for (int set = 0; set < 64; set += 3) {
    int got = b.rays[40 + set].first_outcome;
    b.check(got == want_11[set], "context 11 in set " + std::to_string(set) + " gave " + outcome_name(got) +
                                     ", model " + outcome_name(want_11[set]));
    int offset = int(base + planned[set] + 4 - (done_at - 63 + set));
    same_cycle += offset == 0;
  }
  int hits_12 = 0;
  for (int at = 0; at < 76; at++) {
    int got = b.rays[120 + at].first_outcome;
    b.check(got == want_12[at], "context 12 in set " + std::to_string(at % 64) + " gave " + outcome_name(got) +
                                    " during the sweep, model " + outcome_name(want_12[at]));
    hits_12 += got == kHit;
  }
  b.check(same_cycle > 0, "no allocation of context 11 was decided in the sweep cycle of its set");
  b.check(b.ar_count[12] == reads_12, "context 12 read again during the sweep");
  int misses_11 = 0;
  for (int set = 0; set < 64; set += 3) misses_11 += want_11[set] != kHit;
  b.check(b.ar_count[11] == misses_11, "context 11 made " + std::to_string(b.ar_count[11]) + " reads, model " +
                                           std::to_string(misses_11));

  // Context 10 runs again and must read every line before it hits
  b.state[10] = kDisabled;
  for (int i = 0; i < 4; i++) b.step();
  for (int set = 0; set < 64; set++) b.must_miss.insert(key(10, set_addr(set, 1)));
  b.state[10] = kRunning;
  int reads_10 = b.ar_count[10];
  int misses_10 = 0;
  for (int set = 0; set < 64; set++) {
    sets[set].settle();
    misses_10 += sets[set].cycle({{10, set_addr(set, 1)}}, 0x04)[0] != kHit;
    b.start_ray(set, 10, set_addr(set, 1), set % 2, 1, b.cycle + set);
  }
  b.drain(5000);
  b.check(b.ar_count[10] - reads_10 == misses_10, "context 10 read " + std::to_string(b.ar_count[10] - reads_10) +
                                                      " of its swept lines again, model " + std::to_string(misses_10));
  b.check_idle();
  report("sweep-lookups", b, std::to_string(same_cycle) + " allocations in the sweep cycle of their set, " +
                                 std::to_string(hits_12) + " hits of another context during the sweep");
}

// Rule 13 at its tightest. Line P is valid in way 3, the only way of
// context 5. A miss on line Q takes way 3 in the cycle in which a lookup of
// P on the other port decides, and Q's read comes back at the slave's
// shortest latency. The model gives P a hit with P's data, which must still
// be in way 3 when the hit reads it, and Q's chained ray a hit with Q's data.
void test_victim_fill(VerilatedContext *context) {
  Bench b(context, 123);
  b.state[5] = kRunning;
  b.mask[5] = 0x08;
  b.cap[5] = 4;
  b.slave.latency_min = b.slave.latency_max = 1;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  int gap = 1000;
  for (int q_port = 0; q_port < 2; q_port++) {
    int set = 50 + q_port;
    uint64_t p = set_addr(set, 1);
    uint64_t q = set_addr(set, 2);
    SetModel model;
    warm_line(b, model, 5, p, 0x08, 0);
    std::vector<int> want = model.cycle({{5, q}, {5, p}}, 0x08);
    run_script(b, {{0, q_port, 30, 5, q}, {0, 1 - q_port, 31, 5, p}}, 40);
    int64_t data_read = b.rays[31].issued + 5;
    int64_t fill = b.last_fill_cycle;
    b.drain(2000);
    std::string what = std::string("Q on the ") + (q_port ? "leaf" : "box") + " port";
    b.check(b.rays[30].first_outcome == want[0], what + ": Q gave " + outcome_name(b.rays[30].first_outcome) +
                                                     ", model " + outcome_name(want[0]));
    b.check(b.rays[31].first_outcome == want[1], what + ": P gave " + outcome_name(b.rays[31].first_outcome) +
                                                     ", model " + outcome_name(want[1]));
    b.check(fill > data_read, what + ": Q's fill landed before P's data read");
    gap = std::min(gap, int(fill - data_read));

    // P is gone from the set, so it misses and evicts Q
    model.settle();
    int p_reads = b.line_reads[key(5, p)];
    int want_again = model.cycle({{5, p}}, 0x08)[0];
    b.start_ray(32, 5, p, false, 1, b.cycle);
    b.drain(2000);
    b.check(b.rays[32].first_outcome == want_again, what + ": P afterwards gave " + outcome_name(b.rays[32].first_outcome) +
                                                        ", model " + outcome_name(want_again));
    b.check(b.line_reads[key(5, p)] == p_reads + 1, what + ": P was not read again");
  }
  b.check_idle();
  report("victim-fill", b, "Q's fill landed " + std::to_string(gap) + " cycles after the data read of P's hit at the least");
}

// RV05: a release wakes one waiter per freed resource, oldest first, and a
// waiter whose line has since got an MSHR is chained on it. Four parts, each
// with every lookup made before the first fill, so the testbench can count
// waits, wake-ups and reads in advance.
void test_wake_per_release(VerilatedContext *context) {
  Bench b(context, 118);
  b.slave.latency_min = 150;
  b.slave.latency_max = 190;
  b.slave.ar_ready = 100;
  b.issue_rate = 100;
  b.wake_budget = 0;
  std::string detail;

  // Cap only: context 2 (cap 3) misses 30 lines. 3 read, 27 wait, and each
  // release frees one unit of the cap, so it wakes exactly one waiter.
  b.state[2] = kRunning;
  b.cap[2] = 3;
  for (int s = 0; s < 30; s++) b.start_ray(s, 2, set_addr(s, 1), s % 2, 1, b.cycle);
  b.drain(30000);
  int want_waits = 30 - 3;
  b.check(b.waited == want_waits, "cap part: " + std::to_string(b.waited) + " waits, model " +
                                      std::to_string(want_waits));
  b.check(b.wake_replays == want_waits, "cap part: " + std::to_string(b.wake_replays) + " wake-ups, model " +
                                            std::to_string(want_waits));
  b.check(b.rewaits == 0, "cap part: " + std::to_string(b.rewaits) + " woken rays waited again");
  b.check(b.ar_count[2] == 30, "cap part: " + std::to_string(b.ar_count[2]) + " reads, model 30");
  detail += std::to_string(b.releases) + " releases and " + std::to_string(b.wake_replays) + " wake-ups for cap";
  b.check_idle();

  // MSHRs only: four contexts with cap 16 each miss 24 lines each. The 32
  // MSHRs run out, 64 rays wait, and each release frees one MSHR.
  int releases0 = b.releases;
  int wakes0 = b.wake_replays;
  int waits0 = b.waited;
  int reads0 = 0;
  for (int c = 4; c < 8; c++) {
    b.state[c] = kRunning;
    b.cap[c] = 16;
    reads0 += b.ar_count[c];
  }
  int slot = 0;
  for (int k = 0; k < 24; k++)
    for (int c = 4; c < 8; c++, slot++) b.start_ray(slot, c, set_addr(k, 2 + c), slot % 2, 1, b.cycle);
  b.drain(60000);
  int reads = -reads0;
  for (int c = 4; c < 8; c++) reads += b.ar_count[c];
  b.check(b.waited - waits0 == 64, "MSHR part: " + std::to_string(b.waited - waits0) + " waits, model 64");
  b.check(b.wake_replays - wakes0 == 64, "MSHR part: " + std::to_string(b.wake_replays - wakes0) +
                                             " wake-ups, model 64");
  b.check(b.rewaits == 0, "MSHR part: " + std::to_string(b.rewaits) + " woken rays waited again");
  b.check(reads == 96, "MSHR part: " + std::to_string(reads) + " reads, model 96");
  detail += ", " + std::to_string(b.releases - releases0) + " and " + std::to_string(b.wake_replays - wakes0) +
            " for MSHRs";
  b.check_idle();

  // Line gone pending: context 9 (cap 1) has ray 0 on line P and rays 1 to 3
  // on line Q. Rays 1 to 3 wait, P's release wakes ray 1, ray 1 reads Q, and
  // rays 2 and 3 are moved onto Q's chain instead of being woken.
  wakes0 = b.wake_replays;
  waits0 = b.waited;
  b.state[9] = kRunning;
  b.cap[9] = 1;
  b.start_ray(0, 9, set_addr(40, 3), false, 1, b.cycle);
  for (int s = 1; s < 4; s++) b.start_ray(s, 9, set_addr(41, 3), s % 2, 1, b.cycle + 4);
  b.drain(5000);
  b.check(b.waited - waits0 == 3, "pending part: " + std::to_string(b.waited - waits0) + " waits, model 3");
  b.check(b.wake_replays - wakes0 == 1, "pending part: " + std::to_string(b.wake_replays - wakes0) +
                                            " wake-ups, model 1");
  b.check(b.moved == 2, "pending part: " + std::to_string(b.moved) + " waiters moved onto the chain, model 2");
  b.check(b.ar_count[9] == 2, "pending part: " + std::to_string(b.ar_count[9]) + " reads, model 2");
  detail += ", " + std::to_string(b.moved) + " waiters chained on a pending line";
  b.check_idle();

  // Ways only: context 11 pins way 0 of set 50, and three rays of context 12
  // (mask 0x01) miss other lines of that set and wait for the way. Each
  // release of way 0 frees the way for one of them.
  wakes0 = b.wake_replays;
  waits0 = b.waited;
  for (int c = 11; c <= 12; c++) {
    b.state[c] = kRunning;
    b.cap[c] = 4;
    b.mask[c] = 0x01;
  }
  b.start_ray(0, 11, set_addr(50, 5), false, 1, b.cycle);
  for (int s = 1; s < 4; s++) b.start_ray(s, 12, set_addr(50, 5 + s), s % 2, 1, b.cycle + 10);
  b.drain(5000);
  b.check(b.waited - waits0 == 3, "way part: " + std::to_string(b.waited - waits0) + " waits, model 3");
  b.check(b.wake_replays - wakes0 == 3, "way part: " + std::to_string(b.wake_replays - wakes0) +
                                            " wake-ups, model 3");
  b.check(b.rewaits == 0, "way part: " + std::to_string(b.rewaits) + " woken rays waited again");
  b.check(b.ar_count[12] == 3, "way part: " + std::to_string(b.ar_count[12]) + " reads, model 3");
  detail += ", 3 waits for one way";
  b.check_idle();
  report("rv05-wake-per-release", b, detail);
}

// Protocol model case, AXI part: write responses return by ID to the slot
// that wrote, in order per ID, even when slots of one ID belong to
// different contexts and one write fails
void test_write_routing(VerilatedContext *context) {
  Bench b(context, 116);
  for (int c = 0; c < 4; c++) {
    b.state[c] = kRunning;
    b.cap[c] = 8;
  }
  b.slave.latency_min = 5;
  b.slave.latency_max = 40;
  b.slave.write_error_rate = 200;
  const int slots[6] = {5, 37, 69, 101, 6, 38};
  int sent = 0;
  int64_t end = b.cycle + 3000;
  while (b.cycle < end && (sent < 24 || !b.expect_wresp.empty() || !b.writes.empty())) {
    if (!b.wr_active && sent < 24) {
      b.wr_active = true;
      b.wr_slot = slots[sent % 6];
      b.wr_ctx = sent % 4;
      b.wr_addr = kSpillBase + uint64_t(b.wr_ctx) * 0x100000 + uint64_t(b.wr_slot) * 0x800 + uint64_t(sent % 3) * 64;
      for (auto &w : b.wr_data) w = uint32_t(b.rng());
      sent++;
    }
    b.step();
  }
  b.drain(2000);
  b.check(b.stack_writes_done == 24, "only " + std::to_string(b.stack_writes_done) + " write responses");
  b.check_idle();
  report("model-write-routing", b, "24 spills on shared IDs from four contexts");
}

// Stack fills beside node misses and spill writes that are offered in every
// cycle, with ARREADY high one cycle in three. The three requests are taken in
// round-robin order, so a fill is passed over at most twice in the cycles in
// which the read address register is free.
void test_fill_turn(VerilatedContext *context) {
  Bench b(context, 125);
  const int read_ctx[2] = {0, 1};
  const int fill_ctx = 2;
  const int write_ctx = 3;
  for (int c : read_ctx) {
    b.state[c] = kRunning;
    b.cap[c] = 8;
  }
  b.mask[0] = 0x0f;
  b.mask[1] = 0xf0;
  // The fill context's cap is above its eight trackers, so a fill always has room
  b.state[fill_ctx] = kRunning;
  b.cap[fill_ctx] = 9;
  b.state[write_ctx] = kRunning;
  b.cap[write_ctx] = 7;
  b.slave.ar_period = 3;
  b.slave.aw_ready = 100;
  b.slave.w_ready = 100;
  b.slave.r_valid = 100;
  b.slave.b_valid = 100;
  b.slave.latency_min = b.slave.latency_max = 10;
  b.issue_rate = 100;
  b.replay_ready_rate = 100;

  // Every lookup is of a line not seen before, so it misses
  int lines = 0;
  b.next_addr = [&lines](Bench &, int) {
    lines++;
    return set_addr(lines % 64, 1 + lines / 64);
  };

  // Spill blocks that the fills read back
  std::vector<uint64_t> blocks;
  for (int i = 0; i < 64; i++) {
    uint64_t addr = kSpillBase + uint64_t(fill_ctx) * 0x100000 + uint64_t(i) * 64;
    Line l;
    for (auto &w : l) w = uint32_t(b.rng());
    b.spill_mem[key(fill_ctx, addr)] = l;
    blocks.push_back(addr);
  }

  bool offer = true;
  int writes = 0;
  int fills = 0;
  b.before_cycle = [&](Bench &bench) {
    if (!offer) return;
    for (int s = 0; s < 16; s++)
      if (bench.rays[s].state == RayState::Free)
        bench.start_ray(s, read_ctx[s % 2], bench.next_addr(bench, s % 2), s % 4 >= 2, 1000, bench.cycle);
    if (!bench.wr_active) {
      bench.wr_active = true;
      bench.wr_slot = writes % kSlots;
      bench.wr_ctx = write_ctx;
      bench.wr_addr = kSpillBase + uint64_t(write_ctx) * 0x100000 + uint64_t(writes) * 64 % 0x100000;
      for (auto &w : bench.wr_data) w = uint32_t(bench.rng());
      writes++;
    }
    if (!bench.frd_active) {
      for (int f = 0; f < kFillIds; f++) {
        if (bench.fill_busy[f]) continue;
        bench.frd_active = true;
        bench.frd_id = f;
        bench.frd_ctx = fill_ctx;
        bench.frd_addr = blocks[fills % blocks.size()];
        fills++;
        break;
      }
    }
  };

  // A turn is lost in a cycle in which the fill is offered, the read address
  // register is free or leaving and the fill is not taken
  int wait = 0, lost = 0, longest_wait = 0, most_lost = 0, taken = 0;
  int free_cycles = 0, crd_offered = 0, crd_taken = 0, wr_taken = 0;
  b.before_edge = [&](Bench &bench) {
    Vtb_cache *top = bench.top;
    bool ar_free = !top->m_axi_arvalid || top->m_axi_arready;
    if (ar_free && offer) {
      free_cycles++;
      if (top->m_crd_valid) crd_offered++;
    }
    if (top->m_crd_valid && top->m_crd_ready) crd_taken++;
    if (top->s_wr_valid && top->s_wr_ready) wr_taken++;
    if (!top->s_frd_valid) return;
    if (top->s_frd_ready) {
      longest_wait = std::max(longest_wait, wait);
      most_lost = std::max(most_lost, lost);
      wait = lost = 0;
      taken++;
      return;
    }
    wait++;
    if (ar_free) lost++;
  };

  int64_t end = b.cycle + 20000;
  while (b.cycle < end) b.step();
  offer = false;
  longest_wait = std::max(longest_wait, wait);
  most_lost = std::max(most_lost, lost);
  for (auto &r : b.rays) r.remaining = std::min(r.remaining, 1);
  b.drain(20000);
  b.check_idle();

  char text[240];
  std::snprintf(text, sizeof text,
                "%d fills taken, longest fill wait %d cycles with %d turns lost, %d node reads, %d spill writes, "
                "node read offered in %d of %d free AR cycles",
                taken, longest_wait, most_lost, crd_taken, wr_taken, crd_offered, free_cycles);
  b.check(taken > 1000, std::string("too few fills taken: ") + text);
  b.check(most_lost <= 2, std::string("fill passed over more than twice: ") + text);
  report("fill-turn", b, text);
}

// A fill for a context in reset installs nothing, and a later lookup of that
// context starts no read
void test_reset_discard(VerilatedContext *context) {
  Bench b(context, 117);
  b.state[4] = kRunning;
  b.cap[4] = 4;
  b.issue_stopped = true;
  b.slave.latency_min = b.slave.latency_max = 60;
  uint64_t p = set_addr(30, 3);
  for (int s = 0; s < 6; s++) b.start_ray(s, 4, p, s % 2, 2, b.cycle + s);
  for (int i = 0; i < 30; i++) b.step();
  b.check(b.ar_count[4] == 1, "expected one read of the line");
  b.state[4] = kResetting;
  b.drain(2000);
  b.check(b.discarded == 6, std::to_string(b.discarded) + " rays handed back by the discarded fill");
  // Lookups of the stopped context after the discarded fill must miss without reading
  for (int s = 0; s < 4; s++) b.start_ray(s, 4, p, s % 2, 1, b.cycle);
  int hits = b.hits;
  b.drain(2000);
  b.check(b.hits == hits, "the discarded fill was installed");
  b.check(b.ar_count[4] == 1, "a stopped context started a read");
  b.check_idle();
  report("reset-discards-fill", b, std::to_string(b.discarded) + " rays handed back, " + std::to_string(b.stopped_lookups) + " stopped lookups");
}

// Unsent reads of a resetting context are dropped. Context 5 (cap 2) has
// two spill writes outstanding whose responses the slave holds, so its two
// new misses take MSHRs but have no room to send their reads. The reset
// lowers its cap to zero, and both MSHRs must close without a read and hand
// their chained rays back, while context 6 keeps reading beside it.
void test_reset_drop(VerilatedContext *context) {
  Bench b(context, 119);
  b.state[5] = kRunning;
  b.cap[5] = 2;
  b.state[6] = kRunning;
  b.cap[6] = 4;
  b.slave.latency_min = 2;
  b.slave.latency_max = 6;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  b.slave.b_valid = 0;
  b.issue_rate = 100;

  // Spill writes that fill the cap
  for (int k = 0; k < 2; k++) {
    b.wr_active = true;
    b.wr_slot = 40 + k;
    b.wr_ctx = 5;
    b.wr_addr = kSpillBase + 5 * 0x100000ull + uint64_t(b.wr_slot) * 0x800;
    for (auto &w : b.wr_data) w = uint32_t(b.rng());
    for (int i = 0; i < 50 && b.wr_active; i++) b.step();
  }
  for (int i = 0; i < 10; i++) b.step();
  b.check(b.writes.size() == 2 && b.outstanding[5] == 2, "the two spill writes are not outstanding");

  // Two rays on each of lines A and B, then one on line C
  uint64_t lines[3] = {set_addr(12, 1), set_addr(13, 1), set_addr(14, 1)};
  b.start_ray(0, 5, lines[0], false, 1, b.cycle);
  b.start_ray(1, 5, lines[0], true, 1, b.cycle);
  b.start_ray(2, 5, lines[1], false, 1, b.cycle + 3);
  b.start_ray(3, 5, lines[1], true, 1, b.cycle + 3);
  b.start_ray(4, 5, lines[2], false, 1, b.cycle + 10);
  int64_t end = b.cycle + 60;
  while (b.cycle < end) {
    for (int s = 100; s < 108; s++)
      if (b.rays[s].state == RayState::Free) b.start_ray(s, 6, set_addr(s, 2 + b.rand_int(0, 30)), s % 2, 1, b.cycle);
    b.step();
  }
  b.check(b.held(5) == 2, "context 5 holds " + std::to_string(b.held(5)) + " MSHRs, model 2");
  for (int s = 0; s < 4; s++)
    b.check(b.rays[s].state == RayState::Chained, "ray " + std::to_string(s) + " of lines A and B is not chained");
  b.check(b.rays[4].state == RayState::Waiting, "the ray of line C does not wait for the cap");

  // Reset with the cap lowered to zero
  b.state[5] = kResetting;
  b.cap[5] = 0;
  int64_t start = b.cycle;
  int64_t freed = -1;
  while (b.cycle < start + 200) {
    for (int s = 100; s < 108; s++)
      if (b.rays[s].state == RayState::Free) b.start_ray(s, 6, set_addr(s, 2 + b.rand_int(0, 30)), s % 2, 1, b.cycle);
    b.step();
    if (freed < 0 && b.alive(5) == 0 && b.held(5) == 0) freed = b.cycle - start;
  }
  b.check(freed >= 0, "context 5 still holds " + std::to_string(b.held(5)) + " MSHRs and " +
                          std::to_string(b.alive(5)) + " rays 200 cycles after its reset");
  b.check(b.discarded == 4, std::to_string(b.discarded) + " chained rays handed back, model 4");
  b.check(b.ar_count[5] == 0, "context 5 sent " + std::to_string(b.ar_count[5]) + " node reads, model 0");
  b.check((b.top->m_ctx_quiet >> 5) & 1, "context 5 is not quiet");

  // Let the writes answer, then sweep and disable
  b.slave.b_valid = 80;
  start = b.cycle;
  while (b.cycle < start + 200 && b.stack_writes_done < 2) b.step();
  b.check(b.stack_writes_done == 2, "the held spill writes were not answered");
  b.sweep_req = 1 << 5;
  while (b.cycle < start + 600 && !((b.sweep_done >> 5) & 1)) b.step();
  b.check((b.sweep_done >> 5) & 1, "sweep of context 5 did not finish");
  b.sweep_req = 0;
  b.state[5] = kDisabled;
  b.drain(3000);
  b.check_idle();
  report("reset-drops-unsent-reads", b, std::to_string(b.discarded) + " chained rays handed back " + std::to_string(freed) +
                                            " cycles after the reset, " + std::to_string(b.ar_count[6]) +
                                            " reads of the other context");
}

// A staged drop held back by a fill. Context 5 (cap 8) has eight spill
// writes outstanding whose responses the slave holds, so its misses on eight
// lines take MSHRs but send no read. It is reset with its cap lowered to
// zero while context 6 has fills landing every few cycles, and the reset is
// repeated at four offsets so that fills meet the staged drops. Every MSHR
// of context 5 must close without a read and hand its two rays back.
void test_drop_beside_fill(VerilatedContext *context) {
  Bench b(context, 124);
  b.slave.latency_min = 1;
  b.slave.latency_max = 3;
  b.slave.ar_ready = 100;
  b.slave.r_valid = 100;
  b.issue_rate = 100;
  int handed_back = 0;
  int reads_5 = 0;
  int longest = 0;
  for (int offset = 0; offset < 4; offset++) {
    b.state[5] = kRunning;
    b.cap[5] = 8;
    b.state[6] = kRunning;
    b.cap[6] = 16;
    b.slave.b_valid = 0;
    for (int k = 0; k < 8; k++) {
      b.wr_active = true;
      b.wr_slot = 40 + k;
      b.wr_ctx = 5;
      b.wr_addr = kSpillBase + 5 * 0x100000ull + uint64_t(b.wr_slot) * 0x800;
      for (auto &w : b.wr_data) w = uint32_t(b.rng());
      for (int i = 0; i < 50 && b.wr_active; i++) b.step();
    }
    for (int i = 0; i < 10; i++) b.step();
    b.check(b.outstanding[5] == 8, "context 5 has " + std::to_string(b.outstanding[5]) + " writes outstanding, model 8");

    // Two rays on each of eight lines, beside a stream of misses of context 6
    int discarded = b.discarded;
    for (int line = 0; line < 8; line++) {
      b.start_ray(2 * line, 5, set_addr(line, 4 + offset), false, 1, b.cycle + line);
      b.start_ray(2 * line + 1, 5, set_addr(line, 4 + offset), true, 1, b.cycle + line);
    }
    auto feed = [offset](Bench &bench) {
      for (int s = 100; s < 124; s++)
        if (bench.rays[s].state == RayState::Free)
          bench.start_ray(s, 6, set_addr(16 + s % 40, 8 + bench.rand_int(0, 60)), s % 2, 1, bench.cycle);
    };
    for (int i = 0; i < 40 + offset; i++) {
      feed(b);
      b.step();
    }
    b.check(b.held(5) == 8, "context 5 holds " + std::to_string(b.held(5)) + " MSHRs, model 8");

    b.state[5] = kResetting;
    b.cap[5] = 0;
    int64_t start = b.cycle;
    while (b.cycle < start + 2000 && !(b.held(5) == 0 && b.alive(5) == 0)) {
      feed(b);
      b.step();
    }
    b.check(b.held(5) == 0 && b.alive(5) == 0, "context 5 still holds " + std::to_string(b.held(5)) +
                                                   " MSHRs 2000 cycles after its reset");
    longest = std::max(longest, int(b.cycle - start));
    handed_back += b.discarded - discarded;
    b.slave.b_valid = 80;
    int64_t settle = b.cycle;
    while ((b.alive_all() > 0 || !b.writes.empty()) && b.cycle < settle + 20000) b.step();
    if (b.alive_all() > 0 || !b.writes.empty()) {
      std::printf("cache: WATCHDOG %d rays and %d writes left 20000 cycles after the reset of context 5\n",
                  b.alive_all(), int(b.writes.size()));
      b.check(false, "rays or writes left after the reset of context 5");
      break;
    }
    b.sweep_req = 1 << 5;
    for (int i = 0; i < 200 && !((b.sweep_done >> 5) & 1); i++) b.step();
    b.sweep_req = 0;
    b.sweep_done = 0;
    b.state[5] = kDisabled;
    b.drain(3000);
    reads_5 += b.ar_count[5];
  }
  b.check(handed_back == 64, std::to_string(handed_back) + " chained rays handed back, model 64");
  b.check(reads_5 == 0, "context 5 sent " + std::to_string(reads_5) + " node reads, model 0");
  b.check(b.drops == 32, std::to_string(b.drops) + " reads dropped, model 32");
  b.check(b.drops_held > 0, "no staged drop was held back by a fill");
  b.check_idle();
  report("drop-beside-fill", b, std::to_string(b.drops_held) + " cycles of a staged drop held by a fill, " +
                                    std::to_string(b.ar_count[6]) + " reads of the other context, all MSHRs of the reset context free within " +
                                    std::to_string(longest) + " cycles");
}

// Disjoint masks: a victim's warm lines survive aggressors that thrash
void test_isolation(VerilatedContext *context) {
  Bench b(context, 107);
  b.state[5] = kRunning;
  b.mask[5] = 0x01;
  b.cap[5] = 4;
  for (int c = 6; c < 9; c++) {
    b.state[c] = kRunning;
    b.mask[c] = 0xfe;
    b.cap[c] = 9;
  }
  b.slave.error_rate = 0;
  b.next_addr = [](Bench &bench, int ctx) {
    return ctx == 5 ? set_addr(bench.rand_int(0, 63), 0) : set_addr(bench.rand_int(0, 63), bench.rand_int(0, 40));
  };
  for (int s = 0; s < 64; s++) b.start_ray(s, 5, set_addr(s, 0), s % 2, 1, b.cycle + s);
  b.drain(5000);
  int64_t end = b.cycle + 20000;
  while (b.cycle < end) {
    for (int s = 0; s < 128; s++) {
      if (b.rays[s].state == RayState::Free && b.chance(30)) {
        int c = s < 16 ? 5 : 6 + s % 3;
        b.start_ray(s, c, b.next_addr(b, c), b.chance(50), 4, b.cycle + 1);
      }
    }
    b.step();
  }
  b.drain(20000);
  b.check(b.ar_count[5] == 64, "victim context read " + std::to_string(b.ar_count[5]) + " lines, expected 64");
  b.check_idle();
  report("isolation-disjoint-masks", b, "victim reads " + std::to_string(b.ar_count[5]) + ", aggressor reads " +
                                            std::to_string(b.ar_count[6] + b.ar_count[7] + b.ar_count[8]));
}

// Repeated context resets under traffic
void test_context_reset(VerilatedContext *context) {
  Bench b(context, 108);
  const int ctxs[4] = {1, 2, 10, 11};
  for (int c : ctxs) {
    b.state[c] = kRunning;
    b.cap[c] = 8;
    b.mask[c] = 0xff;
  }
  b.slave.error_rate = 10;
  b.stack_traffic = true;
  b.stack_ctx = {1, 2, 10, 11};
  b.issue_stopped = true;
  b.next_addr = [](Bench &bench, int) { return set_addr(bench.rand_int(0, 63), bench.rand_int(0, 6)); };
  std::set<uint64_t> used[kContexts];
  int resets = 0;
  int phase = 0;  // 0 running, 1 aborting, 2 sweeping, 3 disabled
  int target = 0;
  int64_t phase_at = b.cycle;
  int64_t end = b.cycle + 40000;
  while (b.cycle < end) {
    for (int s = 0; s < 128; s++) {
      if (b.rays[s].state == RayState::Free && b.chance(25)) {
        int c = ctxs[b.rand_int(0, 3)];
        if (b.state[c] != kRunning) continue;
        uint64_t a = b.next_addr(b, c);
        used[c].insert(a);
        b.start_ray(s, c, a, b.chance(40), b.rand_int(1, 6), b.cycle + 1);
      }
    }
    int c = ctxs[target];
    if (phase == 0 && b.cycle - phase_at > 1500) {
      b.state[c] = kResetting;
      phase = 1;
      phase_at = b.cycle;
    } else if (phase == 1) {
      bool stack_idle = !(b.wr_active && b.wr_ctx == c) && !(b.frd_active && b.frd_ctx == c);
      for (int f = 0; f < kFillIds; f++)
        if (b.fill_busy[f] && b.fill_ctx[f] == c) stack_idle = false;
      for (auto &w : b.writes)
        if (w.ctx == c) stack_idle = false;
      // The register block asks for the sweep once the context is idle
      if (b.alive(c) == 0 && stack_idle && ((b.top->m_ctx_quiet >> c) & 1) && ((b.top->m_ctx_idle >> c) & 1)) {
        b.sweep_req |= 1 << c;
        b.sweep_done &= ~(1 << c);
        phase = 2;
        phase_at = b.cycle;
      } else if (b.cycle - phase_at > 5000) {
        int st[5] = {0, 0, 0, 0, 0};
        for (auto &r : b.rays)
          if (r.state != RayState::Free && r.ctx == c) st[int(r.state)]++;
        char text[200];
        std::snprintf(text, sizeof text, "context %d never became quiet after its reset: rays %d/%d/%d/%d, stack idle %d, quiet %d, idle %d, held %d",
                      c, st[1], st[2], st[3], st[4], int(stack_idle), int((b.top->m_ctx_quiet >> c) & 1),
                      int((b.top->m_ctx_idle >> c) & 1), b.held(c));
        b.fail(text);
        b.sweep_req |= 1 << c;
        phase = 2;
      }
    } else if (phase == 2 && ((b.sweep_done >> c) & 1)) {
      b.check(b.cycle - phase_at >= 64, "sweep shorter than 64 cycles");
      b.sweep_req &= ~(1 << c);
      b.state[c] = kDisabled;
      for (uint64_t a : used[c]) b.must_miss.insert(key(c, a));
      used[c].clear();
      phase = 3;
      phase_at = b.cycle;
      resets++;
    } else if (phase == 3 && b.cycle - phase_at > 100) {
      b.state[c] = kRunning;
      phase = 0;
      target = (target + 1) % 4;
      phase_at = b.cycle;
    }
    b.step();
  }
  for (int c : ctxs) b.state[c] = kRunning;
  b.drain(20000);
  b.check(resets >= 8, "only " + std::to_string(resets) + " resets completed");
  b.check_idle();
  report("context-reset-under-traffic", b, std::to_string(resets) + " resets, " + std::to_string(b.hits) +
                                               " hits, " + std::to_string(b.mem_errors) + " MEM_ERROR");
}

// Global reset in mid-traffic, then lookups and requests in the first cycle after it
void test_global_reset(VerilatedContext *context) {
  Bench b(context, 109);
  b.state[3] = kRunning;
  b.cap[3] = 10;
  b.stack_traffic = true;
  b.stack_ctx = {3};
  b.next_addr = [](Bench &bench, int) { return set_addr(bench.rand_int(0, 63), bench.rand_int(0, 3)); };
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 800; i++) {
      for (int s = 0; s < 64; s++)
        if (b.rays[s].state == RayState::Free && b.chance(20))
          b.start_ray(s, 3, b.next_addr(b, 3), b.chance(50), 3, b.cycle + 1);
      b.step();
    }
    // While in reset nothing may be offered or taken
    b.top->rst_n = 0;
    b.idle_inputs();
    b.top->m_axi_arready = 1;
    b.top->m_axi_awready = 1;
    b.top->m_axi_wready = 1;
    for (int i = 0; i < 4; i++) {
      b.top->clk = 0;
      b.top->eval();
      // The reset is synchronous, so outputs fall after its first edge
      if (i > 0)
      b.check(!b.top->m_axi_arvalid && !b.top->m_axi_awvalid && !b.top->m_axi_wvalid && !b.top->m_axi_rready &&
                  !b.top->m_axi_bready && !b.top->m_replay_valid && !b.top->m_fail_valid && !b.top->m_box_valid,
              "outputs active in reset");
      b.top->clk = 1;
      b.top->eval();
      b.cycle++;
    }
    b.top->rst_n = 1;
    b.top->clk = 0;
    b.top->eval();
    b.check(!b.top->m_axi_rready && !b.top->m_axi_bready, "ready before reset ended");
    b.reads.clear();
    b.writes.clear();
    b.aw_queue.clear();
    b.aw_ctx_addr.clear();
    b.w_beats.clear();
    for (int c = 0; c < kContexts; c++) b.outstanding[c] = 0;
    for (auto &r : b.rays) r = Ray();
    b.expect[0].clear();
    b.expect[1].clear();
    for (auto &q : b.expect_err) q.clear();
    b.expect_wresp.clear();
    for (auto &q : b.wr_order) q.clear();
    b.wr_active = false;
    b.frd_active = false;
    for (int f = 0; f < kFillIds; f++) b.fill_busy[f] = false;
    b.spill_inflight.clear();
    b.spill_poisoned.clear();
    b.spill_mem.clear();
    b.fill_resp_expected.clear();
    for (int c = 0; c < kContexts; c++) b.prev_held[c] = 0;
    // A lookup in the very first cycle
    b.start_ray(0, 3, set_addr(1, 1), false, 2, b.cycle);
    b.start_ray(1, 3, set_addr(1, 1), true, 2, b.cycle);
    b.issue_rate = 100;
  }
  b.drain(5000);
  b.check_idle();
  report("global-reset", b, "three resets in mid-traffic, lookups in the first cycle after each");
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext *context = new VerilatedContext;
  g_context = context;
  context->commandArgs(argc, argv);
  context->randReset(2);
  // A failing assertion is reported and counted rather than stopping the run
  context->fatalOnError(false);
  const char *arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) g_seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));
  int cycles = 60000;
  const char *len = context->commandArgsPlusMatch("cycles=");
  if (len && *len) cycles = std::atoi(len + 8);

  // A case named on the command line runs alone
  const char *only = context->commandArgsPlusMatch("case=");
  if (only && *only) {
    std::string name = only + 6;
    std::printf("cache testbench, case %s\n", name.c_str());
    if (name == "victim-bypass") {
      test_victim_bypass(context);
    } else if (name == "other-port-alloc") {
      test_other_port_alloc(context);
    } else if (name == "sweep-lookups") {
      test_sweep_lookups(context);
    } else if (name == "victim-fill") {
      test_victim_fill(context);
    } else if (name == "drop-beside-fill") {
      test_drop_beside_fill(context);
    } else if (name == "fill-turn") {
      test_fill_turn(context);
    } else {
      std::printf("unknown case %s\n", name.c_str());
      return 2;
    }
    std::printf("cache: %d passed, %d failed\n", g_result.passed, g_result.failed);
    delete context;
    return g_result.failed == 0 ? 0 : 1;
  }

  std::printf("cache testbench, seed %u\n", g_seed);
  test_dr01_same_line(context);
  test_dr01_one_way(context);
  test_dr02(context);
  test_dr03(context);
  test_all_ids(context);
  test_cap_wait(context);
  test_config_change(context);
  test_separate_counts(context);
  test_wake_across(context);
  test_stale_tag(context);
  test_release_on_join(context);
  test_victim_data(context);
  test_other_port_alloc(context);
  test_sweep_lookups(context);
  test_victim_fill(context);
  test_wake_per_release(context);
  test_write_routing(context);
  test_fill_turn(context);
  test_reset_discard(context);
  test_reset_drop(context);
  test_drop_beside_fill(context);
  test_reset_while_waiting(context);
  test_isolation(context);
  test_context_reset(context);
  test_global_reset(context);
  test_random(context, "random-no-errors", g_seed * 7 + 1, cycles, false, true);
  test_random(context, "random-with-errors", g_seed * 7 + 2, cycles, true, true);

  std::printf("cache: %d passed, %d failed\n", g_result.passed, g_result.failed);
  delete context;
  return g_result.failed == 0 ? 0 : 1;
}
