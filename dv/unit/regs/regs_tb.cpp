// Unit test of jrt_regs and jrt_ctx_table against the register map of the specification.
// Addresses come from the software header, so the header is checked against the RTL.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_regs.h"
#include "jrt_regs.h"
#include "verilated.h"

namespace {

constexpr int kContexts = JRT_NUM_CTX;
constexpr int kMaxReports = 20;
constexpr int kCounters = 8;
constexpr uint32_t kCounterOffset[kCounters] = {
    JRT_CNT_RAYS_DONE,    JRT_CNT_BOX_ISSUES, JRT_CNT_LEAF_ISSUES, JRT_CNT_ESCALATIONS,
    JRT_CNT_CACHE_MISSES, JRT_CNT_SPILLS,     JRT_CNT_FILLS,       JRT_CNT_ANYHITS};

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

uint64_t get_q(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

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

// Inputs from the other units, held until changed; pulses last one cycle
struct Stimulus {
  int held[kContexts] = {};
  int free_slots = 256;
  int free_mshrs = 32;
  uint32_t slots_idle = 0xFFFF;
  uint32_t mem_idle = 0xFFFF;
  uint32_t sweep_done = 0;
  bool err_valid = false;
  int err_ctx = 0;
  int err_kind = 0;
  bool err_write = false;
  uint64_t err_addr = 0;
  uint32_t rsm_drop = 0;
  uint32_t rays_done = 0;
  uint32_t box = 0;
  uint32_t leaf = 0;
  int esc[kContexts] = {};
  uint32_t miss = 0;
  uint32_t spill = 0;
  uint32_t fill = 0;
  int anyhit[kContexts] = {};
  int mshrs_held[kContexts] = {};
  int outstanding[kContexts] = {};

  void clear_pulses() {
    sweep_done = 0;
    err_valid = false;
    rsm_drop = 0;
    rays_done = 0;
    box = 0;
    leaf = 0;
    for (int& e : esc) e = 0;
    miss = 0;
    spill = 0;
    fill = 0;
    for (int& a : anyhit) a = 0;
  }
};

// Register file as the specification describes it
struct Model {
  uint32_t esc_age[3];  // setup, box, leaf
  uint32_t irq_enable;
  int state[kContexts];
  int weight[kContexts];
  int min[kContexts];
  int max[kContexts];
  int waymask[kContexts];
  int cap[kContexts];
  uint64_t root[kContexts];
  uint64_t spill[kContexts];
  uint32_t event[kContexts];
  uint32_t err_info[kContexts];
  uint64_t err_addr[kContexts];
  uint32_t drops[kContexts];
  uint32_t counter[kContexts][kCounters];

  void reset() {
    esc_age[0] = 256;
    esc_age[1] = 271;
    esc_age[2] = 280;
    irq_enable = 0;
    for (int c = 0; c < kContexts; c++) {
      state[c] = JRT_STATE_DISABLED;
      weight[c] = 1;
      min[c] = 0;
      max[c] = 256;
      waymask[c] = 0xFF;
      cap[c] = 2;
      root[c] = 0;
      spill[c] = 0;
      event[c] = 0;
      err_info[c] = 0;
      err_addr[c] = 0;
      drops[c] = 0;
      for (uint32_t& n : counter[c]) n = 0;
    }
  }

  uint32_t irq_status() const {
    uint32_t s = 0;
    for (int c = 0; c < kContexts; c++) {
      if (event[c]) s |= 1u << c;
    }
    return s;
  }

  int min_sum() const {
    int s = 0;
    for (int m : min) s += m;
    return s;
  }

  int cap_sum() const {
    int s = 0;
    for (int m : cap) s += m;
    return s;
  }

  uint32_t read(uint32_t addr, const Stimulus& in) const {
    switch (addr) {
      case JRT_REG_ID: return JRT_ID_VALUE;
      case JRT_REG_ESC_AGE_SETUP: return esc_age[0];
      case JRT_REG_ESC_AGE_BOX: return esc_age[1];
      case JRT_REG_ESC_AGE_LEAF: return esc_age[2];
      case JRT_REG_IRQ_STATUS: return irq_status();
      case JRT_REG_IRQ_ENABLE: return irq_enable;
      case JRT_REG_MIN_SUM: return static_cast<uint32_t>(min_sum());
      case JRT_REG_CAP_SUM: return static_cast<uint32_t>(cap_sum());
      case JRT_REG_FREE_SLOTS: return static_cast<uint32_t>(in.free_slots);
      case JRT_REG_FREE_MSHRS: return static_cast<uint32_t>(in.free_mshrs);
      default: break;
    }
    for (int c = 0; c < kContexts; c++) {
      if (addr >= JRT_CTX_BASE(c) && addr < JRT_CTX_BASE(c) + 0x40u) {
        switch (addr - JRT_CTX_BASE(c)) {
          case JRT_CREG_CMD: return 0;
          case JRT_CREG_STATE: return static_cast<uint32_t>(state[c]);
          case JRT_CREG_EVENT: return event[c];
          case JRT_CREG_ROOT_LO: return static_cast<uint32_t>(root[c]) & ~0x3Fu;
          case JRT_CREG_ROOT_HI: return static_cast<uint32_t>(root[c] >> 32) & 0xFFFFu;
          case JRT_CREG_SPILL_LO: return static_cast<uint32_t>(spill[c]) & ~0x7FFu;
          case JRT_CREG_SPILL_HI: return static_cast<uint32_t>(spill[c] >> 32) & 0xFFFFu;
          case JRT_CREG_WEIGHT: return static_cast<uint32_t>(weight[c]);
          case JRT_CREG_SLOTS: return JRT_SLOTS(min[c], max[c]);
          case JRT_CREG_WAYMASK: return static_cast<uint32_t>(waymask[c]);
          case JRT_CREG_AXICAP: return static_cast<uint32_t>(cap[c]);
          case JRT_CREG_ERR_INFO: return err_info[c];
          case JRT_CREG_ERR_ADDR_LO: return static_cast<uint32_t>(err_addr[c]);
          case JRT_CREG_ERR_ADDR_HI: return static_cast<uint32_t>(err_addr[c] >> 32);
          case JRT_CREG_IN_FLIGHT: return static_cast<uint32_t>(in.held[c]);
          case JRT_CREG_RESUME_DROPS: return drops[c];
          default: return 0;
        }
      }
      for (int k = 0; k < kCounters; k++) {
        if (addr == JRT_CNT_REG(c, kCounterOffset[k])) return counter[c][k];
      }
      if (addr == JRT_OCC_REG(c, JRT_OCC_MSHRS_HELD)) return static_cast<uint32_t>(in.mshrs_held[c] & 63);
      if (addr == JRT_OCC_REG(c, JRT_OCC_AXI_OUTSTANDING)) return static_cast<uint32_t>(in.outstanding[c] & 63);
    }
    return 0;
  }

  // Applies a write if the rules allow it; returns false when it is refused
  bool write(uint32_t addr, uint32_t data) {
    const uint32_t age_regs[3] = {JRT_REG_ESC_AGE_SETUP, JRT_REG_ESC_AGE_BOX, JRT_REG_ESC_AGE_LEAF};
    for (int k = 0; k < 3; k++) {
      if (addr != age_regs[k]) continue;
      if ((data & 0x3FF) == 0) return false;
      esc_age[k] = data & 0x3FF;
      return true;
    }
    if (addr == JRT_REG_IRQ_ENABLE) {
      irq_enable = data & 0xFFFF;
      return true;
    }
    for (int c = 0; c < kContexts; c++) {
      if (addr < JRT_CTX_BASE(c) || addr >= JRT_CTX_BASE(c) + 0x40u) continue;
      bool disabled = state[c] == JRT_STATE_DISABLED;
      switch (addr - JRT_CTX_BASE(c)) {
        case JRT_CREG_CMD:
          if (data == JRT_CMD_ENABLE && state[c] == JRT_STATE_DISABLED) {
            state[c] = JRT_STATE_RUNNING;
          } else if (data == JRT_CMD_DRAIN && state[c] == JRT_STATE_RUNNING) {
            state[c] = JRT_STATE_DRAINING;
          } else if (data == JRT_CMD_RESET &&
                     (state[c] == JRT_STATE_RUNNING || state[c] == JRT_STATE_DRAINING ||
                      state[c] == JRT_STATE_ERROR)) {
            state[c] = JRT_STATE_RESETTING;
          } else {
            return false;
          }
          return true;
        case JRT_CREG_EVENT:
          event[c] &= ~(data & 0xF);
          return true;
        case JRT_CREG_ROOT_LO: {
          uint64_t next = (root[c] & ~0xFFFFFFFFull) | (data & ~0x3Fu);
          if (!disabled && next != root[c]) return false;
          root[c] = next;
          return true;
        }
        case JRT_CREG_ROOT_HI: {
          uint64_t next = (root[c] & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 0xFFFF) << 32);
          if (!disabled && next != root[c]) return false;
          root[c] = next;
          return true;
        }
        case JRT_CREG_SPILL_LO: {
          uint64_t next = (spill[c] & ~0xFFFFFFFFull) | (data & ~0x7FFu);
          if (!disabled && next != spill[c]) return false;
          spill[c] = next;
          return true;
        }
        case JRT_CREG_SPILL_HI: {
          uint64_t next = (spill[c] & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 0xFFFF) << 32);
          if (!disabled && next != spill[c]) return false;
          spill[c] = next;
          return true;
        }
        case JRT_CREG_WEIGHT:
          if ((data & 0xF) == 0) return false;
          weight[c] = static_cast<int>(data & 0xF);
          return true;
        case JRT_CREG_SLOTS: {
          int mn = static_cast<int>(JRT_SLOTS_MIN(data));
          int mx = static_cast<int>(JRT_SLOTS_MAX(data));
          if (mx > 256 || mn > mx || min_sum() - min[c] + mn > 256) return false;
          min[c] = mn;
          max[c] = mx;
          return true;
        }
        case JRT_CREG_WAYMASK:
          if ((data & 0xFF) == 0) return false;
          waymask[c] = static_cast<int>(data & 0xFF);
          return true;
        case JRT_CREG_AXICAP:
          if (cap_sum() - cap[c] + static_cast<int>(data & 0x3F) > 32) return false;
          cap[c] = static_cast<int>(data & 0x3F);
          return true;
        default:
          return false;  // read-only
      }
    }
    return false;  // read-only global, counter or unmapped
  }

  // Events of one cycle, after that cycle's APB write
  void events(const Stimulus& in, const int state_before[kContexts]) {
    for (int c = 0; c < kContexts; c++) {
      bool err = in.err_valid && in.err_ctx == c;
      if (err && state[c] != JRT_STATE_RESETTING && state[c] != JRT_STATE_DISABLED &&
          JRT_ERR_KIND(err_info[c]) == JRT_ERR_NONE) {
        err_info[c] = static_cast<uint32_t>(in.err_kind) | (in.err_write ? 4u : 0u);
        err_addr[c] = in.err_addr;
      }
      if (err && (state[c] == JRT_STATE_RUNNING || state[c] == JRT_STATE_DRAINING)) {
        state[c] = JRT_STATE_ERROR;
        event[c] |= JRT_EVENT_ERROR;
      }
      if (state[c] == JRT_STATE_DRAINING && state_before[c] == JRT_STATE_DRAINING &&
          ((in.slots_idle >> c) & 1)) {
        state[c] = JRT_STATE_DISABLED;
        event[c] |= JRT_EVENT_DRAINED;
      }
      if (state[c] == JRT_STATE_RESETTING && state_before[c] == JRT_STATE_RESETTING &&
          ((in.sweep_done >> c) & 1)) {
        state[c] = JRT_STATE_DISABLED;
        event[c] |= JRT_EVENT_RESET_DONE;
        err_info[c] = 0;
        err_addr[c] = 0;
        for (uint32_t& n : counter[c]) n = 0;
      } else {
        counter[c][0] += (in.rays_done >> c) & 1;
        counter[c][1] += (in.box >> c) & 1;
        counter[c][2] += (in.leaf >> c) & 1;
        counter[c][3] += static_cast<uint32_t>(in.esc[c]);
        counter[c][4] += (in.miss >> c) & 1;
        counter[c][5] += (in.spill >> c) & 1;
        counter[c][6] += (in.fill >> c) & 1;
        counter[c][7] += static_cast<uint32_t>(in.anyhit[c]);
      }
      if ((in.rsm_drop >> c) & 1) {
        event[c] |= JRT_EVENT_RSM_MISMATCH;
        drops[c]++;
      }
    }
  }
};

// Every mapped address
std::vector<uint32_t> mapped_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a <= JRT_REG_ESC_AGE_LEAF; a += 4) list.push_back(a);
  for (int c = 0; c < kContexts; c++) {
    for (uint32_t off = 0; off < 0x40; off += 4) list.push_back(JRT_CTX_REG(c, off));
    for (int k = 0; k < kCounters; k++) list.push_back(JRT_CNT_REG(c, kCounterOffset[k]));
    list.push_back(JRT_OCC_REG(c, JRT_OCC_MSHRS_HELD));
    list.push_back(JRT_OCC_REG(c, JRT_OCC_AXI_OUTSTANDING));
  }
  return list;
}

class Bench {
 public:
  explicit Bench(int seed) : rng_(seed), seed_(seed) {
    top_ = std::make_unique<Vjrt_regs>();
    model_.reset();
  }
  ~Bench() { top_->final(); }

  int passed = 0;
  int failed = 0;
  Stimulus in;
  Model model_;
  std::mt19937 rng_;

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (failed <= kMaxReports) {
      std::printf("regs: FAIL seed %d cycle %ld: %s\n", seed_, cycle_, what.c_str());
    }
  }

  // One clock cycle with the given bus; returns whether an access completed
  struct Bus {
    bool sel = false;
    bool enable = false;
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
  };
  struct Outcome {
    bool done = false;
    bool slverr = false;
    uint32_t rdata = 0;
  };

  Outcome cycle(const Bus& bus, int rst_n = 1);

  // Full APB transfers
  uint32_t read(uint32_t addr) {
    Outcome o = transfer(false, addr, 0);
    return o.rdata;
  }

  bool write(uint32_t addr, uint32_t data) {
    Outcome o = transfer(true, addr, data);
    return !o.slverr;
  }

  Outcome transfer(bool write, uint32_t addr, uint32_t data) {
    Bus bus;
    bus.sel = true;
    bus.write = write;
    bus.addr = addr;
    bus.data = data;
    cycle(bus);
    bus.enable = true;
    Outcome o;
    int waits = 0;
    while (!(o = cycle(bus)).done && waits < 10) waits++;
    check(o.done, "APB access did not complete");
    check(waits == 0 || !alive_, "APB access took wait states outside reset");
    return o;
  }

  void idle(int n) {
    for (int i = 0; i < n; i++) cycle(Bus());
  }

  void reset(int n) {
    for (int i = 0; i < n; i++) cycle(Bus(), 0);
  }

  // Reads the whole map back and compares it with the model
  void compare_all(const std::string& when) {
    int before = failed;
    for (uint32_t a : mapped_addresses()) read(a);
    if (failed > before) std::printf("regs: (after %s)\n", when.c_str());
  }

  void expect_write(uint32_t addr, uint32_t data, bool accepted, const std::string& what) {
    bool ok = write(addr, data);
    char text[160];
    std::snprintf(text, sizeof text, "%s: write 0x%08x to 0x%03x %s, expected %s", what.c_str(), data,
                  addr, ok ? "accepted" : "refused", accepted ? "accepted" : "refused");
    check(ok == accepted, text);
  }

  long now() const { return cycle_; }
  bool alive() const { return alive_; }

 private:
  std::unique_ptr<Vjrt_regs> top_;
  int seed_;
  long cycle_ = 0;
  bool alive_ = false;  // rst_n was high at the last edge
  int rst_prev_ = 0;

  void check_outputs();
};

Bench::Outcome Bench::cycle(const Bus& bus, int rst_n) {
  Vjrt_regs& t = *top_;
  t.rst_n = rst_n;
  t.port_hold = !rst_n;
  t.s_apb_psel = bus.sel;
  t.s_apb_penable = bus.enable;
  t.s_apb_pwrite = bus.write;
  t.s_apb_paddr = bus.addr;
  t.s_apb_pwdata = bus.data;
  for (int c = 0; c < kContexts; c++) set_bits(t.held_count, 9 * c, 9, static_cast<uint64_t>(in.held[c]));
  t.free_slots = in.free_slots;
  t.free_mshrs = in.free_mshrs;
  t.slots_idle = in.slots_idle;
  t.mem_idle = in.mem_idle;
  t.sweep_done = in.sweep_done;
  t.err_valid = in.err_valid;
  t.err_ctx = in.err_ctx;
  t.err_kind = in.err_kind;
  t.err_write = in.err_write;
  t.err_addr = in.err_addr;
  t.rsm_drop = in.rsm_drop;
  t.cnt_rays_done = in.rays_done;
  t.cnt_box = in.box;
  t.cnt_leaf = in.leaf;
  uint32_t esc = 0;
  for (int c = 0; c < kContexts; c++) esc |= static_cast<uint32_t>(in.esc[c] & 3) << (2 * c);
  t.cnt_esc = esc;
  t.cnt_miss = in.miss;
  t.cnt_spill = in.spill;
  t.cnt_fill = in.fill;
  uint64_t anyhit = 0;
  for (int c = 0; c < kContexts; c++) anyhit |= static_cast<uint64_t>(in.anyhit[c] & 7) << (3 * c);
  t.cnt_anyhit = anyhit;
  for (int c = 0; c < kContexts; c++) {
    set_bits(t.mshrs_held, 6 * c, 6, static_cast<uint64_t>(in.mshrs_held[c] & 63));
    set_bits(t.axi_outstanding, 6 * c, 6, static_cast<uint64_t>(in.outstanding[c] & 63));
  }

  t.clk = 0;
  t.eval();

  Outcome o;
  bool ready_expected = rst_n && alive_;
  check(static_cast<bool>(t.s_apb_pready) == ready_expected,
        ready_expected ? "PREADY low outside reset" : "PREADY high in reset or the cycle it ends");
  if (alive_ && rst_n) check_outputs();
  if (!rst_n) check(!t.irq, "irq high in reset");

  if (bus.sel && bus.enable && t.s_apb_pready) {
    o.done = true;
    o.slverr = t.s_apb_pslverr;
    o.rdata = t.s_apb_prdata;
    if (bus.write) {
      Model trial = model_;
      bool ok = trial.write(bus.addr, bus.data);
      char text[160];
      std::snprintf(text, sizeof text, "write 0x%08x to 0x%03x: PSLVERR %d expected %d", bus.data,
                    bus.addr, o.slverr, !ok);
      check(o.slverr == !ok, text);
    } else {
      uint32_t expect = model_.read(bus.addr, in);
      char text[160];
      std::snprintf(text, sizeof text, "read 0x%03x: got 0x%08x expected 0x%08x", bus.addr, o.rdata,
                    expect);
      check(o.rdata == expect && !o.slverr, text);
    }
  } else {
    check(!t.s_apb_pslverr, "PSLVERR outside a write access");
  }

  t.clk = 1;
  t.eval();
  if (Verilated::threadContextp()->gotError()) {
    // A failed assertion ends the run here, so its report is the last one
    check(false, "an assertion of the bound checker failed");
    std::printf("regs: %d passed, %d failed\n", passed, failed);
    std::exit(1);
  }

  // Model update for this edge
  if (!rst_n) {
    model_.reset();
  } else {
    int before[kContexts];
    std::memcpy(before, model_.state, sizeof before);
    if (o.done && bus.write) model_.write(bus.addr, bus.data);
    model_.events(in, before);
  }
  alive_ = rst_n;
  rst_prev_ = rst_n;
  in.clear_pulses();
  cycle_++;
  return o;
}

void Bench::check_outputs() {
  Vjrt_regs& t = *top_;
  std::string diff;
  uint64_t states = t.ctx_state;
  uint64_t weights = t.ctx_weight;
  for (int c = 0; c < kContexts; c++) {
    bool ok = static_cast<int>(get_q(states, 3 * c, 3)) == model_.state[c] &&
              static_cast<int>(get_q(weights, 4 * c, 4)) == model_.weight[c] &&
              static_cast<int>(get_bits(t.ctx_min, 9 * c, 9)) == model_.min[c] &&
              static_cast<int>(get_bits(t.ctx_max, 9 * c, 9)) == model_.max[c] &&
              static_cast<int>(get_bits(t.ctx_waymask, 8 * c, 8)) == model_.waymask[c] &&
              static_cast<int>(get_bits(t.ctx_cap, 6 * c, 6)) == model_.cap[c] &&
              get_bits(t.ctx_root, 48 * c, 48) == model_.root[c] &&
              get_bits(t.ctx_spill, 48 * c, 48) == model_.spill[c];
    bool sweep = model_.state[c] == JRT_STATE_RESETTING && ((in.slots_idle >> c) & 1) &&
                 ((in.mem_idle >> c) & 1);
    ok = ok && static_cast<bool>((t.sweep_req >> c) & 1) == sweep;
    if (!ok) diff += " context " + std::to_string(c);
  }
  bool irq = (model_.irq_status() & model_.irq_enable) != 0;
  if (static_cast<bool>(t.irq) != irq) diff += " irq";
  if (t.esc_age_setup != model_.esc_age[0]) diff += " esc_age_setup";
  if (t.esc_age_box != model_.esc_age[1]) diff += " esc_age_box";
  if (t.esc_age_leaf != model_.esc_age[2]) diff += " esc_age_leaf";
  check(diff.empty(), "configuration outputs differ:" + diff);
}

// Reset values, and the first access right after reset
void test_reset_values(Bench& b) {
  b.reset(4);
  // Setup phase in the cycle reset is released, access in the next
  Bench::Bus bus;
  bus.sel = true;
  bus.addr = JRT_REG_ID;
  b.cycle(bus);
  bus.enable = true;
  Bench::Outcome o = b.cycle(bus);
  b.check(o.done && o.rdata == JRT_ID_VALUE, "ID read in the first cycle after reset");

  // Setup phase in reset, access waits out the released cycle
  b.reset(3);
  bus.enable = false;
  bus.write = true;
  bus.addr = JRT_REG_IRQ_ENABLE;
  bus.data = 0x5;
  b.cycle(bus, 0);
  bus.enable = true;
  o = b.cycle(bus);
  b.check(!o.done, "access completed in the cycle reset is released");
  o = b.cycle(bus);
  b.check(o.done && !o.slverr, "write in the first cycle after reset");
  b.check(b.read(JRT_REG_IRQ_ENABLE) == 0x5, "write in the first cycle after reset took effect");
  b.reset(2);
  b.idle(1);

  b.compare_all("reset");
  // Unmapped and unaligned addresses read as zero and refuse writes
  for (uint32_t a = 0x028; a < 0x100; a += 4) {
    b.check(b.read(a) == 0, "unmapped read");
    b.expect_write(a, 0xFFFFFFFF, false, "unmapped");
  }
  for (uint32_t a = 0x500; a < 0x1000; a += 0x44) {
    if (a >= 0x800 && a < 0x900) continue;
    b.check(b.read(a) == 0, "unmapped read");
    b.expect_write(a, 0x1, false, "unmapped");
  }
  for (uint32_t a : {0x001u, 0x006u, 0x10Fu, 0x11Du, 0x803u}) {
    b.check(b.read(a) == 0, "unaligned read");
    b.expect_write(a, 0x1, false, "unaligned");
  }
  b.compare_all("unmapped writes");
}

// Every refused write, each followed by a full comparison
void test_refused(Bench& b) {
  b.reset(2);
  b.idle(1);
  const int c = 5;
  auto reg = [](int ctx, uint32_t off) { return JRT_CTX_REG(ctx, off); };

  // Read-only registers
  std::vector<uint32_t> read_only = {JRT_REG_ID, JRT_REG_IRQ_STATUS, JRT_REG_MIN_SUM, JRT_REG_CAP_SUM,
                                     JRT_REG_FREE_SLOTS, JRT_REG_FREE_MSHRS};
  for (uint32_t off : {JRT_CREG_STATE, JRT_CREG_ERR_INFO, JRT_CREG_ERR_ADDR_LO, JRT_CREG_ERR_ADDR_HI,
                       JRT_CREG_IN_FLIGHT, JRT_CREG_RESUME_DROPS}) {
    read_only.push_back(reg(c, off));
  }
  for (int k = 0; k < kCounters; k++) read_only.push_back(JRT_CNT_REG(c, kCounterOffset[k]));
  read_only.push_back(JRT_OCC_REG(c, JRT_OCC_MSHRS_HELD));
  read_only.push_back(JRT_OCC_REG(c, JRT_OCC_AXI_OUTSTANDING));
  for (uint32_t a : read_only) {
    b.expect_write(a, 0xFFFFFFFF, false, "read-only");
    b.expect_write(a, 0, false, "read-only");
  }
  b.compare_all("read-only writes");

  // Field rules, refused and their accepted neighbours
  for (uint32_t age : {JRT_REG_ESC_AGE_SETUP, JRT_REG_ESC_AGE_BOX, JRT_REG_ESC_AGE_LEAF}) {
    b.expect_write(age, 0, false, "escalation age zero");
    b.expect_write(age, 0x400, false, "escalation age zero in bits 9:0");
    b.expect_write(age, 0x3FF, true, "escalation age 1023");
    b.expect_write(age, 0xFFFFF401, true, "escalation age 1 with reserved bits");
    b.compare_all("escalation age writes");
  }
  b.expect_write(JRT_REG_ESC_AGE_BOX, 300, true, "box escalation age 300");
  b.check(b.read(JRT_REG_ESC_AGE_SETUP) == 1 && b.read(JRT_REG_ESC_AGE_LEAF) == 1,
          "one escalation age written alone");
  b.expect_write(reg(c, JRT_CREG_WEIGHT), 0, false, "weight zero");
  b.expect_write(reg(c, JRT_CREG_WEIGHT), 0x30, false, "weight zero in bits 3:0");
  b.expect_write(reg(c, JRT_CREG_WEIGHT), 15, true, "weight 15");
  b.expect_write(reg(c, JRT_CREG_WEIGHT), 0x21, true, "weight 1 with reserved bits");
  b.expect_write(reg(c, JRT_CREG_WAYMASK), 0, false, "empty way mask");
  b.expect_write(reg(c, JRT_CREG_WAYMASK), 0x100, false, "empty way mask in bits 7:0");
  b.expect_write(reg(c, JRT_CREG_WAYMASK), 0x80, true, "one-way mask");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(0, 257), false, "max 257");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(0, 511), false, "max 511");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(11, 10), false, "min above max");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(10, 10), true, "min equal to max");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(256, 256), true, "min 256");
  b.expect_write(reg(c + 1, JRT_CREG_SLOTS), JRT_SLOTS(1, 256), false, "min sum 257");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(200, 256), true, "min 200");
  b.expect_write(reg(c + 1, JRT_CREG_SLOTS), JRT_SLOTS(56, 100), true, "min sum 256");
  b.expect_write(reg(c + 2, JRT_CREG_SLOTS), JRT_SLOTS(1, 100), false, "min sum 257");
  b.expect_write(reg(c + 1, JRT_CREG_SLOTS), JRT_SLOTS(57, 100), false, "min sum 257 by raising");
  b.expect_write(reg(c + 2, JRT_CREG_SLOTS), 0xFE00FE00u, true, "reserved bits with max 0 and min 0");
  b.expect_write(reg(c + 2, JRT_CREG_SLOTS), 0xFE000000u | JRT_SLOTS(0, 5), true, "reserved bits ignored");
  b.compare_all("field rules");
  // Caps reset to 2 each, a sum of 32
  b.expect_write(reg(c, JRT_CREG_AXICAP), 3, false, "cap sum 33");
  b.expect_write(reg(c, JRT_CREG_AXICAP), 0x42, true, "cap reserved bits ignored");
  b.expect_write(reg(c, JRT_CREG_AXICAP), 0, true, "cap zero");
  b.expect_write(reg(c + 1, JRT_CREG_AXICAP), 4, true, "cap sum 32");
  b.expect_write(reg(c + 2, JRT_CREG_AXICAP), 3, false, "cap sum 33");
  b.expect_write(reg(c + 2, JRT_CREG_AXICAP), 63, false, "cap 63");
  b.compare_all("caps");

  // Root and spill base, free while disabled, locked otherwise unless unchanged
  b.expect_write(reg(c, JRT_CREG_ROOT_LO), 0x12345678, true, "root low while disabled");
  b.expect_write(reg(c, JRT_CREG_ROOT_HI), 0xFFFFABCD, true, "root high while disabled");
  b.expect_write(reg(c, JRT_CREG_SPILL_LO), 0xFEDCBA98, true, "spill low while disabled");
  b.expect_write(reg(c, JRT_CREG_SPILL_HI), 0x00001234, true, "spill high while disabled");
  b.compare_all("root and spill");
  b.expect_write(reg(c, JRT_CREG_CMD), JRT_CMD_ENABLE, true, "enable");
  b.expect_write(reg(c, JRT_CREG_ROOT_LO), 0x12345600, false, "root low while running");
  b.expect_write(reg(c, JRT_CREG_ROOT_LO), 0x12345678, true, "root low unchanged while running");
  b.expect_write(reg(c, JRT_CREG_ROOT_LO), 0x1234567F, true, "root low unchanged in 31:6");
  b.expect_write(reg(c, JRT_CREG_ROOT_HI), 0x0000ABCD, true, "root high unchanged in 15:0");
  b.expect_write(reg(c, JRT_CREG_ROOT_HI), 0x0000ABCE, false, "root high while running");
  b.expect_write(reg(c, JRT_CREG_SPILL_LO), 0xFEDCB800, true, "spill low unchanged in 31:11");
  b.expect_write(reg(c, JRT_CREG_SPILL_LO), 0xFEDCC000, false, "spill low while running");
  b.expect_write(reg(c, JRT_CREG_SPILL_HI), 0x00001235, false, "spill high while running");
  b.expect_write(reg(c, JRT_CREG_WEIGHT), 7, true, "weight while running");
  b.expect_write(reg(c, JRT_CREG_SLOTS), JRT_SLOTS(3, 9), true, "slots while running");
  b.compare_all("locked bases");
}

// Puts context c into a state; slots and sweep stay busy so it holds there
void enter_state(Bench& b, int c, int state) {
  b.in.slots_idle &= ~(1u << c);
  b.in.mem_idle &= ~(1u << c);
  b.in.held[c] = 3;
  auto cmd = [&](uint32_t value) { b.write(JRT_CTX_REG(c, JRT_CREG_CMD), value); };
  if (b.model_.state[c] != JRT_STATE_DISABLED) {
    if (b.model_.state[c] != JRT_STATE_RESETTING) cmd(JRT_CMD_RESET);
    b.in.slots_idle |= 1u << c;
    b.in.mem_idle |= 1u << c;
    b.in.held[c] = 0;
    b.idle(2);
    b.in.sweep_done = 1u << c;
    b.idle(2);
    b.in.slots_idle &= ~(1u << c);
    b.in.mem_idle &= ~(1u << c);
    b.in.held[c] = 3;
  }
  if (state == JRT_STATE_DISABLED) return;
  cmd(JRT_CMD_ENABLE);
  if (state == JRT_STATE_DRAINING) cmd(JRT_CMD_DRAIN);
  if (state == JRT_STATE_RESETTING) cmd(JRT_CMD_RESET);
  if (state == JRT_STATE_ERROR) {
    b.in.err_valid = true;
    b.in.err_ctx = c;
    b.in.err_kind = JRT_ERR_SLVERR;
    b.in.err_addr = 0x123456789AC0ull;
    b.idle(1);
  }
  b.check(b.model_.state[c] == state, "context did not reach state " + std::to_string(state));
}

// Every command in every state
void test_commands(Bench& b) {
  b.reset(2);
  b.idle(1);
  const uint32_t commands[] = {0, JRT_CMD_ENABLE, JRT_CMD_DRAIN, JRT_CMD_RESET, 4, 0xFFFFFFFFu, 0x101u,
                               0x80000002u};
  const int states[] = {JRT_STATE_DISABLED, JRT_STATE_RUNNING, JRT_STATE_DRAINING,
                        JRT_STATE_RESETTING, JRT_STATE_ERROR};
  const int c = 9;
  for (int state : states) {
    for (uint32_t command : commands) {
      enter_state(b, c, state);
      bool legal = (command == JRT_CMD_ENABLE && state == JRT_STATE_DISABLED) ||
                   (command == JRT_CMD_DRAIN && state == JRT_STATE_RUNNING) ||
                   (command == JRT_CMD_RESET &&
                    (state == JRT_STATE_RUNNING || state == JRT_STATE_DRAINING || state == JRT_STATE_ERROR));
      b.expect_write(JRT_CTX_REG(c, JRT_CREG_CMD), command, legal,
                     "command in state " + std::to_string(state));
      b.check(b.read(JRT_CTX_REG(c, JRT_CREG_CMD)) == 0, "CMD reads as zero");
    }
  }
  enter_state(b, c, JRT_STATE_DISABLED);
  b.in.slots_idle = 0xFFFF;
  b.in.mem_idle = 0xFFFF;
  b.in.held[c] = 0;
  b.idle(2);
  b.compare_all("commands");
}

// Drain and reset completion, sweep request, error capture, counters
void test_lifecycle(Bench& b) {
  b.reset(2);
  b.idle(1);
  const int c = 2;
  b.write(JRT_REG_IRQ_ENABLE, 1u << c);

  // Drain completes only once the slots are idle
  b.in.slots_idle &= ~(1u << c);
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_ENABLE);
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_DRAIN);
  b.idle(5);
  b.check(b.model_.state[c] == JRT_STATE_DRAINING, "drain held by busy slots");
  b.in.slots_idle |= 1u << c;
  b.idle(2);
  b.check(b.model_.state[c] == JRT_STATE_DISABLED && b.model_.event[c] == JRT_EVENT_DRAINED,
          "drain completes");
  b.compare_all("drain");
  b.write(JRT_CTX_REG(c, JRT_CREG_EVENT), JRT_EVENT_DRAINED);

  // Counters and errors, then a reset that needs slots, memory and the sweep
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_ENABLE);
  for (int i = 0; i < 20; i++) {
    b.in.rays_done = 1u << c;
    b.in.box = 1u << c;
    b.in.leaf = (i % 2) ? (1u << c) : 0;
    b.in.esc[c] = i % 4;
    b.in.miss = (i % 3) ? (1u << c) : 0;
    b.in.spill = (i % 4 == 1) ? (1u << c) : 0;
    b.in.fill = (i % 4 == 3) ? (1u << c) : 0;
    b.in.anyhit[c] = i % 5;
    b.in.mshrs_held[c] = i;
    b.in.outstanding[c] = 40 - i;
    b.in.rsm_drop = (i % 5 == 0) ? (1u << c) : 0;
    b.idle(1);
  }
  b.in.err_valid = true;
  b.in.err_ctx = c;
  b.in.err_kind = JRT_ERR_DECERR;
  b.in.err_write = true;
  b.in.err_addr = 0xABCDEF012340ull;
  b.idle(1);
  b.in.err_valid = true;
  b.in.err_ctx = c;
  b.in.err_kind = JRT_ERR_SLVERR;
  b.in.err_write = false;
  b.in.err_addr = 0x111111111100ull;
  b.idle(1);
  b.compare_all("errors and counters");
  b.in.slots_idle &= ~(1u << c);
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_RESET);
  b.idle(3);
  b.in.slots_idle |= 1u << c;
  b.in.mem_idle &= ~(1u << c);
  b.idle(3);
  b.in.mem_idle |= 1u << c;
  b.idle(3);
  b.in.err_valid = true;  // ignored while resetting
  b.in.err_ctx = c;
  b.in.err_kind = JRT_ERR_SLVERR;
  b.in.err_addr = 0x222222222200ull;
  b.idle(1);
  b.compare_all("resetting");
  b.in.sweep_done = 1u << c;
  b.idle(2);
  b.check(b.model_.state[c] == JRT_STATE_DISABLED && (b.model_.event[c] & JRT_EVENT_RESET_DONE),
          "reset completes");
  b.compare_all("reset done");
  b.write(JRT_REG_IRQ_ENABLE, 0);
}

// W1C with a new event in the same cycle, and the interrupt
void test_events(Bench& b) {
  b.reset(2);
  b.idle(1);
  const int c = 11;
  b.write(JRT_REG_IRQ_ENABLE, 0xFFFF);
  b.in.rsm_drop = 1u << c;
  b.idle(1);
  b.check(b.read(JRT_REG_IRQ_STATUS) == (1u << c), "IRQ_STATUS after an event");

  // Clear and a new event of the same bit in the access cycle
  Bench::Bus bus;
  bus.sel = true;
  bus.write = true;
  bus.addr = JRT_CTX_REG(c, JRT_CREG_EVENT);
  bus.data = JRT_EVENT_RSM_MISMATCH;
  b.cycle(bus);
  bus.enable = true;
  b.in.rsm_drop = 1u << c;
  b.cycle(bus);
  b.check(b.read(JRT_CTX_REG(c, JRT_CREG_EVENT)) == JRT_EVENT_RSM_MISMATCH, "new event survives W1C");
  b.write(JRT_CTX_REG(c, JRT_CREG_EVENT), 0xFFFFFFF0u);
  b.check(b.read(JRT_CTX_REG(c, JRT_CREG_EVENT)) == JRT_EVENT_RSM_MISMATCH, "W1C of other bits");
  b.write(JRT_CTX_REG(c, JRT_CREG_EVENT), JRT_EVENT_RSM_MISMATCH);
  b.check(b.read(JRT_CTX_REG(c, JRT_CREG_EVENT)) == 0, "W1C clears");

  // Interrupt follows enable
  b.in.rsm_drop = (1u << 3) | (1u << 12);
  b.idle(1);
  b.write(JRT_REG_IRQ_ENABLE, 1u << 4);
  b.idle(2);
  b.write(JRT_REG_IRQ_ENABLE, 1u << 12);
  b.idle(2);
  b.write(JRT_CTX_REG(12, JRT_CREG_EVENT), 0xF);
  b.idle(2);
  b.write(JRT_CTX_REG(3, JRT_CREG_EVENT), 0xF);
  b.write(JRT_REG_IRQ_ENABLE, 0);

  // A counter update in the access cycle is not seen by the read
  Bench::Bus rd;
  rd.sel = true;
  rd.addr = JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES);
  b.cycle(rd);
  rd.enable = true;
  b.in.box = 1u << c;
  b.cycle(rd);
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES)) == 1, "counter update after the read");

  // The same for the new counters, with four ANYHIT records in one cycle
  rd.enable = false;
  rd.addr = JRT_CNT_REG(c, JRT_CNT_ANYHITS);
  b.cycle(rd);
  rd.enable = true;
  b.in.anyhit[c] = 4;
  b.in.miss = 1u << c;
  b.cycle(rd);
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_ANYHITS)) == 4, "four ANYHIT records in one cycle");
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_CACHE_MISSES)) == 1, "cache miss counted once");
  b.compare_all("counters in the access cycle");
}

// Counter reads in and after the update cycle, a carry out of the low three
// bits, and the increment lost when the context leaves RESETTING
void test_counter_cycles(Bench& b) {
  b.reset(2);
  b.idle(1);
  const int c = 5;
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_ENABLE);

  // Seven ANYHIT records, then four more in the access cycle of a read
  b.in.anyhit[c] = 3;
  b.idle(1);
  b.in.anyhit[c] = 4;
  b.idle(1);
  Bench::Bus rd;
  rd.sel = true;
  rd.addr = JRT_CNT_REG(c, JRT_CNT_ANYHITS);
  b.cycle(rd);
  rd.enable = true;
  b.in.anyhit[c] = 4;
  b.in.box = 1u << c;
  Bench::Outcome o = b.cycle(rd);
  b.check(o.done && o.rdata == 7, "ANYHITS read in its update cycle returns 7");

  // Three more records in the setup cycle, seen by the access right after
  rd.enable = false;
  b.in.anyhit[c] = 3;
  b.cycle(rd);
  rd.enable = true;
  o = b.cycle(rd);
  b.check(o.done && o.rdata == 14, "ANYHITS read in the cycle after its update returns 14");
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES)) == 1, "BOX_ISSUES counts one");

  // Increments in the cycle the context leaves RESETTING are lost
  b.write(JRT_CTX_REG(c, JRT_CREG_CMD), JRT_CMD_RESET);
  b.in.anyhit[c] = 2;
  b.in.miss = 1u << c;
  b.idle(1);
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_ANYHITS)) == 16, "ANYHITS counts while resetting");
  b.in.sweep_done = 1u << c;
  b.in.anyhit[c] = 4;
  b.in.box = 1u << c;
  b.in.miss = 1u << c;
  b.idle(1);
  b.check(b.model_.state[c] == JRT_STATE_DISABLED, "reset completes");
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_ANYHITS)) == 0, "ANYHITS increment lost at the clear");
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_BOX_ISSUES)) == 0, "BOX_ISSUES increment lost at the clear");
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_CACHE_MISSES)) == 0, "CACHE_MISSES increment lost at the clear");

  // The cycle after the clear counts again
  b.in.anyhit[c] = 1;
  b.idle(1);
  b.check(b.read(JRT_CNT_REG(c, JRT_CNT_ANYHITS)) == 1, "ANYHITS counts after the clear");
  b.compare_all("counter cycles");
}

// Random traffic over the whole map, with resets in mid-traffic
void test_random(Bench& b, int ops) {
  std::mt19937& rng = b.rng_;
  std::vector<uint32_t> addresses = mapped_addresses();
  b.reset(2);
  b.idle(1);
  for (int i = 0; i < ops; i++) {
    // Inputs from the other units
    if (rng() % 4 == 0) b.in.slots_idle ^= 1u << (rng() % 16);
    if (rng() % 4 == 0) b.in.mem_idle ^= 1u << (rng() % 16);
    if (rng() % 8 == 0) b.in.sweep_done = 1u << (rng() % 16);
    if (rng() % 16 == 0) {
      b.in.err_valid = true;
      b.in.err_ctx = static_cast<int>(rng() % 16);
      b.in.err_kind = 1 + static_cast<int>(rng() % 2);
      b.in.err_write = rng() & 1;
      b.in.err_addr = (static_cast<uint64_t>(rng()) << 16 ^ rng()) & 0xFFFFFFFFFFC0ull;
    }
    b.in.rsm_drop = (rng() % 8 == 0) ? (1u << (rng() % 16)) : 0;
    b.in.rays_done = rng() & rng() & 0xFFFF;
    b.in.box = rng() & 0xFFFF;
    b.in.leaf = rng() & rng() & 0xFFFF;
    for (int& e : b.in.esc) e = static_cast<int>(rng() % 8 == 0 ? rng() % 4 : 0);
    b.in.miss = rng() & rng() & 0xFFFF;
    b.in.fill = rng() & rng() & 0xFFFF;
    b.in.spill = rng() & rng() & 0xFFFF;
    for (int& a : b.in.anyhit) a = static_cast<int>(rng() % 4 == 0 ? rng() % 5 : 0);
    b.in.mshrs_held[rng() % 16] = static_cast<int>(rng() % 33);
    b.in.outstanding[rng() % 16] = static_cast<int>(rng() % 41);
    b.in.held[rng() % 16] = static_cast<int>(rng() % 257);
    b.in.free_slots = static_cast<int>(rng() % 257);
    b.in.free_mshrs = static_cast<int>(rng() % 33);

    uint32_t addr = addresses[rng() % addresses.size()];
    int kind = static_cast<int>(rng() % 10);
    if (kind < 4) {
      b.read(addr);
    } else {
      uint32_t data = rng();
      int field = static_cast<int>(rng() % 6);
      if (field == 0) data &= 0xF;
      if (field == 1) data = JRT_SLOTS(rng() % 40, rng() % 300);
      if (field == 2) data = rng() % 5;
      if (field == 3) data &= 0x3F;
      if (rng() % 3 == 0) addr = JRT_CTX_REG(rng() % 16, JRT_CREG_CMD);
      b.write(addr, data);
    }
    if (rng() % 4 == 0) b.idle(1 + static_cast<int>(rng() % 3));
    if (i % 3000 == 1500) {
      // Global reset in mid-traffic, then an access in the first cycle after it
      b.reset(1 + static_cast<int>(rng() % 3));
      Bench::Bus bus;
      bus.sel = true;
      bus.write = true;
      bus.addr = JRT_CTX_REG(rng() % 16, JRT_CREG_CMD);
      bus.data = JRT_CMD_ENABLE;
      b.cycle(bus);
      bus.enable = true;
      Bench::Outcome o = b.cycle(bus);
      b.check(o.done && !o.slverr, "ENABLE in the first cycle after reset");
    }
  }
  b.compare_all("random");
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
  test_reset_values(b);
  test_refused(b);
  test_commands(b);
  test_lifecycle(b);
  test_events(b);
  test_counter_cycles(b);
  test_random(b, 20000);
  b.check(!Verilated::threadContextp()->gotError(), "an assertion of the bound checker failed");
  std::printf("regs: %d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
