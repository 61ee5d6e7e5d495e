// Top-level testbench around jrt_top
#include "jrt_bench.h"

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <unistd.h>

#include "Vjrt_top.h"
#include "jrt_regs.h"
#include "jrt_softfloat.h"
#include "verilated.h"

namespace jrt {

namespace {

constexpr unsigned kMaxMessages = 30;

std::string ray_text(const RayRequest &r) {
  char text[256];
  snprintf(text, sizeof text,
           "org %08x %08x %08x dir %08x %08x %08x tmin %08x tmax %08x ctx %u flags %02x mask %02x",
           r.org(0), r.org(1), r.org(2), r.dir(0), r.dir(1), r.dir(2), r.tmin(), r.tmax(),
           r.context(), r.flags(), r.mask());
  return text;
}

const char *state_name(uint32_t state) {
  static const char *const names[] = {"DISABLED", "RUNNING", "DRAINING", "RESETTING", "ERROR"};
  if (state & kErrorPending) return "ERROR-or-earlier";
  return state < 5 ? names[state] : "?";
}

}  // namespace

uint32_t policy_decision(uint32_t policy, uint32_t tag, unsigned index) {
  switch (policy) {
    case kAcceptAll:
      return JRT_DECISION_ACCEPT;
    case kIgnoreAll:
      return JRT_DECISION_IGNORE;
    case kTerminate:
      return JRT_DECISION_ACCEPT_TERM;
    default: {
      uint32_t h = (tag * 0x9E3779B1u) ^ (index * 0x85EBCA77u);
      h ^= h >> 15;
      static const uint32_t picks[5] = {JRT_DECISION_IGNORE, JRT_DECISION_IGNORE,
                                        JRT_DECISION_ACCEPT, JRT_DECISION_ACCEPT,
                                        JRT_DECISION_ACCEPT_TERM};
      return picks[h % 5];
    }
  }
}

Bench::Bench(const std::string &test_name, uint64_t test_seed, int argc, char **argv)
    : axi(test_seed * 31 + 7), rng(test_seed), name(test_name), seed(test_seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vjrt_top>(context_.get(), "top");
  for (auto &history : belief_) history.push_back({0, JRT_STATE_DISABLED});
  for (unsigned c = 0; c < kContexts; c++) axi.set_cap(c, 2);
}

Bench::~Bench() {
  if (!ended_) top_->final();
}

// The final blocks print to stdout, so it is sent to a temporary file while they run
std::string Bench::end_simulation() {
  std::string text;
  if (ended_) return text;
  ended_ = true;
  fflush(stdout);
  FILE *capture = tmpfile();
  int saved = capture ? dup(fileno(stdout)) : -1;
  if (saved < 0) {
    top_->final();
    return text;
  }
  dup2(fileno(capture), fileno(stdout));
  top_->final();
  fflush(stdout);
  dup2(saved, fileno(stdout));
  close(saved);
  rewind(capture);
  char buffer[4096];
  size_t count = 0;
  while ((count = fread(buffer, 1, sizeof buffer, capture)) > 0) text.append(buffer, count);
  fclose(capture);
  fputs(text.c_str(), stdout);
  return text;
}

void Bench::expect(bool ok, const std::string &what) {
  if (ok) {
    passed_++;
    return;
  }
  fail(what);
}

void Bench::fail(const std::string &what) {
  failed_++;
  if (messages_++ < kMaxMessages) {
    printf("  FAIL %s seed %" PRIu64 " cycle %" PRIu64 ": %s\n", name.c_str(), seed, cycle, what.c_str());
  }
}

int Bench::finish() {
  for (size_t i = 0; i < axi.violations.size(); i++) {
    if (i < 20) fail("AXI " + axi.violations[i]);
    else failed_++;
  }
  axi.violations.clear();
  printf("%s: %u passed, %u failed\n", name.c_str(), passed_, failed_);
  fflush(stdout);
  return failed_ == 0 ? 0 : 1;
}

// Inputs for the cycle, ahead of evaluation
void Bench::drive_inputs() {
  Vjrt_top &t = *top_;
  t.clk = 0;
  t.rst_n = rst_n_;
  bool busy = !rst_n_ && busy_in_reset_;

  // Ray requests
  uint32_t valid = 0;
  for (unsigned p = 0; p < kPorts; p++) {
    PortDriver &d = ports_[p];
    if (saturated) {
      if (rst_n_ && !d.active) start_saturated(d);
    } else if (rst_n_ && !d.active && !d.queue.empty() && d.queue.front().second <= cycle &&
               cycle >= d.hold_until) {
      d.active = true;
      d.tag = d.queue.front().first;
      d.queue.pop_front();
      d.beat = 0;
    }
    d.valid = rst_n_ && d.active && cycle >= d.hold_until;
    if (saturated && rst_n_ && rst_n_prev_ && !d.valid) core_idle_cycles[p]++;
    const uint32_t *words = nullptr;
    if (d.valid) {
      const RayRequest &r = rays_[d.tag].request;
      words = d.beat ? r.beat1 : r.beat0;
      valid |= 1u << p;
    }
    for (unsigned i = 0; i < 8; i++) {
      t.s_ray_data[8 * p + i] = words ? words[i] : (busy ? rng.next32() : 0);
    }
    if (busy && rng.below(2)) valid |= 1u << p;
  }
  t.s_ray_valid = valid;

  // Result sinks
  uint32_t ready = 0;
  for (unsigned p = 0; p < kPorts; p++) {
    if (cycle >= sink_stall_until[p] && rng.below(100) < sink_ready_pct[p]) ready |= 1u << p;
  }
  t.m_res_ready = ready;

  // Resumes
  resume_valid_ = rst_n_ && !resume_hold && !resumes_.empty() && resumes_.front().not_before <= cycle &&
                  cycle >= resume_hold_until;
  t.s_resume_valid = resume_valid_ || (busy && rng.below(2));
  t.s_resume_data = resume_valid_ ? resumes_.front().word : (busy ? rng.next64() : 0);

  // APB
  if (apb_phase_ != 0) {
    t.s_apb_psel = 1;
    t.s_apb_penable = apb_phase_ == 2;
    t.s_apb_pwrite = apb_write_;
    t.s_apb_paddr = apb_address_;
    t.s_apb_pwdata = apb_wdata_;
  } else {
    t.s_apb_psel = busy ? 1 : 0;
    t.s_apb_penable = busy ? rng.below(2) : 0;
    t.s_apb_pwrite = busy ? 1 : 0;
    t.s_apb_paddr = busy ? JRT_REG_IRQ_ENABLE : 0;
    t.s_apb_pwdata = busy ? 0xFFFFu : 0;
  }

  // AXI slave
  AxiSlavePins s;
  axi.drive(s, !rst_n_ || !rst_n_prev_);
  t.m_axi_arready = s.arready;
  t.m_axi_awready = s.awready;
  t.m_axi_wready = s.wready;
  t.m_axi_rvalid = s.rvalid;
  t.m_axi_rid = s.rid;
  for (unsigned i = 0; i < 8; i++) t.m_axi_rdata[i] = s.rdata[i];
  t.m_axi_rresp = s.rresp;
  t.m_axi_rlast = s.rlast;
  t.m_axi_bvalid = s.bvalid;
  t.m_axi_bid = s.bid;
  t.m_axi_bresp = s.bresp;
}

// The next context in rotation that has a ray waiting
bool Bench::start_saturated(PortDriver &d) {
  for (unsigned i = 0; i < kContexts; i++) {
    unsigned ctx = (d.turn + i) % kContexts;
    if (d.by_context[ctx].empty()) continue;
    d.active = true;
    d.tag = d.by_context[ctx].front();
    d.by_context[ctx].pop_front();
    d.beat = 0;
    d.turn = ctx + 1;
    return true;
  }
  return false;
}

void Bench::queue_ray(uint32_t port, uint32_t tag, uint64_t not_before) {
  PortDriver &d = ports_[port];
  if (saturated) {
    d.by_context[rays_[tag].ctx & 15].push_back(tag);
  } else {
    d.queue.push_back({tag, not_before});
  }
}

void Bench::check_reset_outputs() {
  Vjrt_top &t = *top_;
  const struct {
    const char *name;
    uint32_t value;
  } outputs[] = {
      {"s_ray_ready", t.s_ray_ready},     {"s_resume_ready", t.s_resume_ready}, {"s_apb_pready", t.s_apb_pready},
      {"m_axi_rready", t.m_axi_rready},   {"m_axi_bready", t.m_axi_bready},     {"m_res_valid", t.m_res_valid},
      {"m_axi_arvalid", t.m_axi_arvalid}, {"m_axi_awvalid", t.m_axi_awvalid},   {"m_axi_wvalid", t.m_axi_wvalid},
      {"irq", t.irq},
  };
  for (const auto &output : outputs) {
    if (output.value == 0) continue;
    reset_output_failures++;
    fail(std::string(output.name) + " is high in reset cycle " + std::to_string(reset_edges_ + 1) + " (cycle " +
         std::to_string(cycle) + ")");
  }
}

void Bench::sample_outputs() {
  Vjrt_top &t = *top_;
  bool in_reset = !rst_n_ || !rst_n_prev_;
  bool first_after = rst_n_ && rst_n_prev_ && !rst_n_prev2_;
  progress_ = false;

  // Every reset is checked from its first cycle, before any edge has cleared the
  // registers. In the power-up one the registers hold random values, so the AXI
  // monitor sees idle pins until the first edge.
  if (in_reset) check_reset_outputs();
  if (in_reset && reset_edges_ == 0 && !powered_up_) {
    AxiSlavePins idle;
    axi.sample(AxiMasterPins(), idle, true);
    return;
  }
  if (first_after) {
    bool ready = t.s_ray_ready == 0xF && t.s_resume_ready && t.s_apb_pready;
    first_cycle_ready_ok = ready;
    expect(ready, "not every request port, the resume port and APB are ready in the first cycle after reset");
  }

  // AXI
  AxiMasterPins m;
  m.arvalid = t.m_axi_arvalid;
  m.arid = t.m_axi_arid;
  m.araddr = t.m_axi_araddr;
  m.arlen = t.m_axi_arlen;
  m.arsize = t.m_axi_arsize;
  m.arburst = t.m_axi_arburst;
  m.arlock = t.m_axi_arlock;
  m.arcache = t.m_axi_arcache;
  m.arprot = t.m_axi_arprot;
  m.arqos = t.m_axi_arqos;
  m.aruser = t.m_axi_aruser;
  m.awvalid = t.m_axi_awvalid;
  m.awid = t.m_axi_awid;
  m.awaddr = t.m_axi_awaddr;
  m.awlen = t.m_axi_awlen;
  m.awsize = t.m_axi_awsize;
  m.awburst = t.m_axi_awburst;
  m.awlock = t.m_axi_awlock;
  m.awcache = t.m_axi_awcache;
  m.awprot = t.m_axi_awprot;
  m.awqos = t.m_axi_awqos;
  m.awuser = t.m_axi_awuser;
  m.wvalid = t.m_axi_wvalid;
  for (unsigned i = 0; i < 8; i++) m.wdata[i] = t.m_axi_wdata[i];
  m.wstrb = t.m_axi_wstrb;
  m.wlast = t.m_axi_wlast;
  m.rready = t.m_axi_rready;
  m.bready = t.m_axi_bready;
  AxiSlavePins s;
  s.arready = t.m_axi_arready;
  s.awready = t.m_axi_awready;
  s.wready = t.m_axi_wready;
  s.rvalid = t.m_axi_rvalid;
  s.bvalid = t.m_axi_bvalid;
  axi.sample(m, s, in_reset);
  progress_ = axi.progressed();
  // The context enters ERROR some cycles after the error response, with no bound given,
  // so it counts as RUNNING or DRAINING as well until a STATE read shows ERROR
  while (errors_seen_ < axi.error_log.size()) {
    uint32_t ctx = axi.error_log[errors_seen_].ctx & 15;
    uint32_t now = belief(ctx);
    bool live = now == JRT_STATE_RUNNING || now == JRT_STATE_DRAINING;
    set_belief(ctx, live ? (kErrorPending | now) : (now & kErrorPending ? now : JRT_STATE_ERROR));
    errors_seen_++;
  }
  if (in_reset) {
    if (rst_n_ && apb_phase_ == 1) apb_phase_ = 2;
    return;
  }

  // Ray request handshakes
  for (unsigned p = 0; p < kPorts; p++) {
    PortDriver &d = ports_[p];
    if (!d.valid || !((t.s_ray_ready >> p) & 1)) continue;
    progress_ = true;
    uint64_t gap = gap_max ? rng.below(gap_max + 1) : 0;
    if (rng.below(4) != 0 || saturated) gap = 0;
    d.hold_until = cycle + 1 + gap;
    if (d.beat == 0) {
      d.beat = 1;
      continue;
    }
    RayInfo &ray = rays_[d.tag];
    ray.stage = 1;
    ray.accepted = cycle;
    accepted_by_ctx_[ray.ctx & 15]++;
    d.active = false;
  }

  // Result beats
  for (unsigned p = 0; p < kPorts; p++) {
    Sink &k = sinks_[p];
    bool valid = (t.m_res_valid >> p) & 1;
    bool ready = (t.m_res_ready >> p) & 1;
    bool last = (t.m_res_last >> p) & 1;
    uint32_t data[4];
    for (unsigned i = 0; i < 4; i++) data[i] = t.m_res_data[4 * p + i];
    if (k.pending && (!valid || memcmp(data, k.held, sizeof data) != 0 || last != k.held_last)) {
      fail("result port " + std::to_string(p) + " withdrew valid or changed data before the handshake");
    }
    k.pending = valid && !ready;
    memcpy(k.held, data, sizeof data);
    k.held_last = last;
    if (valid && !ready && cycle < sink_stall_until[p]) progress_ = true;
    if (!valid || !ready) continue;
    progress_ = true;
    if (k.beat == 0) {
      if (last) fail("result port " + std::to_string(p) + " has m_res_last high on beat 0");
      memcpy(k.first, data, sizeof data);
      k.beat = 1;
      if (on_result_beat0) on_result_beat0(p, data);
      continue;
    }
    if (!last) fail("result port " + std::to_string(p) + " has m_res_last low on beat 1");
    k.beat = 0;
    take_result(p, ResultRecord::decode(k.first, data));
  }

  // Resume handshake
  if (resume_valid_ && t.s_resume_ready) {
    progress_ = true;
    const Resume &r = resumes_.front();
    if (on_resume_taken) on_resume_taken(r.word, r.real);
    if (r.real) {
      // A resume for a ray that was aborted or has finished may be dropped
      auto found = rays_.find(r.tag);
      if (found != rays_.end()) {
        const RayInfo &ray = found->second;
        std::set<uint32_t> states = states_since(ray.ctx, ray.accepted);
        if (ray.generation != r.generation || ray.stage != 1 || states.count(JRT_STATE_RESETTING) ||
            states.count(JRT_STATE_ERROR) || states.count(JRT_STATE_DISABLED)) {
          drops_max[ray.ctx]++;
        }
      }
    }
    resumes_.pop_front();
  }

  // APB
  if (apb_phase_ == 2) {
    if (t.s_apb_pready) {
      apb_done_ = true;
      apb_rdata_ = t.s_apb_prdata;
      apb_slverr_ = t.s_apb_pslverr;
      apb_phase_ = 0;
      progress_ = true;
    }
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }

  // Interrupt: low whenever no context interrupt is enabled
  bool irq = t.irq;
  if (irq && irq_enable == 0 && cycle > irq_enable_changed_ + 4) {
    fail("irq high while IRQ_ENABLE is zero");
    irq_enable_changed_ = cycle + 1000000;
  }
  irq_prev_ = irq;
}

void Bench::step() {
  if (on_cycle) on_cycle();
  drive_inputs();
  top_->eval();
  sample_outputs();
  top_->clk = 1;
  top_->eval();
  if (!rst_n_) {
    reset_edges_++;
    powered_up_ = true;
  }
  rst_n_prev2_ = rst_n_prev_;
  rst_n_prev_ = rst_n_;
  cycle++;
  if (progress_) last_progress_ = cycle;
}

void Bench::run(unsigned cycles) {
  for (unsigned i = 0; i < cycles && !dead_; i++) step();
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  uint64_t start = cycle;
  if (last_progress_ < cycle) last_progress_ = cycle;

  // Rays finished so far, and the last cycle in which one finished or none was
  // inside. A RETRY is not counted, because a hang that holds every slot keeps
  // refusing the rays sent again.
  unsigned finished_seen = checked_rays;
  uint64_t last_finish = cycle;
  while (!dead_) {
    if (done()) return true;
    step();

    // A sink that the test stalls holds every result back, so its cycles count as moving
    unsigned inside = 0;
    for (unsigned count : accepted_by_ctx_) inside += count;
    bool sink_held = false;
    for (unsigned p = 0; p < kPorts; p++) sink_held = sink_held || cycle < sink_stall_until[p];
    if (checked_rays != finished_seen || inside == 0 || sink_held) {
      finished_seen = checked_rays;
      last_finish = cycle;
    }

    bool ports_still = cycle - last_progress_ > watchdog_limit;
    bool rays_still = cycle - last_finish > watchdog_limit;
    if (ports_still || rays_still) {
      unsigned queued = 0;
      for (const auto &d : ports_) {
        queued += unsigned(d.queue.size()) + (d.active ? 1 : 0);
        for (const auto &waiting : d.by_context) queued += unsigned(waiting.size());
      }
      printf("WATCHDOG %s seed %" PRIu64 ": %s for %" PRIu64
             " cycles at cycle %" PRIu64 " while waiting for %s (%u rays open, %u inside, %u not yet accepted,"
             " %zu resumes queued, AXI %s)\n",
             name.c_str(), seed, ports_still ? "no progress at any port" : "no ray finished", watchdog_limit,
             cycle, what.c_str(), open_rays_, inside, queued, resumes_.size(), axi.idle() ? "idle" : "waiting");
      failed_++;
      dead_ = true;
      return false;
    }
    if (cycle - start > limit) {
      fail("gave up waiting for " + what + " after " + std::to_string(limit) + " cycles");
      dead_ = true;
      return false;
    }
  }
  return false;
}

void Bench::global_reset(unsigned cycles, bool busy_inputs, const std::function<void()> &at_release) {
  rst_n_ = false;
  busy_in_reset_ = busy_inputs;
  reset_edges_ = 0;

  // Rays in flight are dropped without a result; a ray cut between its beats is sent again
  for (auto &item : rays_) {
    if (item.second.stage == 1) {
      item.second.stage = 2;
      accepted_by_ctx_[item.second.ctx & 15]--;
      open_rays_--;
      open_by_port_[item.second.port]--;
    }
  }
  for (auto &d : ports_) {
    if (d.active && saturated) d.by_context[rays_[d.tag].ctx & 15].push_front(d.tag);
    if (d.active && !saturated) d.queue.push_front({d.tag, 0});
    d.active = false;
    d.valid = false;
    d.hold_until = 0;
  }
  for (auto &k : sinks_) k = Sink();
  resumes_.clear();
  resume_valid_ = false;
  apb_phase_ = 0;
  axi.reset();
  for (unsigned c = 0; c < kContexts; c++) {
    set_belief(c, JRT_STATE_DISABLED);
    rays_done[c] = 0;
    drops_min[c] = drops_max[c] = 0;
    setup[c] = ContextSetup();
    axi.set_cap(c, 2);
    axi.clear_spill_area(c);
  }
  irq_enable = 0;
  irq_enable_changed_ = cycle;

  for (unsigned i = 0; i < cycles; i++) step();
  rst_n_ = true;
  busy_in_reset_ = false;
  if (at_release) at_release();
  step();
  last_progress_ = cycle;
}

// APB
void Bench::apb_prime(uint32_t address, bool write, uint32_t data) {
  apb_phase_ = 1;
  apb_address_ = address;
  apb_write_ = write;
  apb_wdata_ = data;
  apb_done_ = false;
}

bool Bench::apb_finish(uint32_t &data, bool &slverr) {
  uint64_t access = 0;
  bool waited = false;
  bool ok = run_until(
      [&]() {
        if (apb_phase_ == 2) {
          if (access == 0) access = cycle;
          if (cycle > access && !waited) {
            waited = true;
            fail("APB access not completed in its first access cycle (PREADY low)");
          }
        }
        return apb_done_;
      },
      100000, "an APB access to " + std::to_string(apb_address_));
  data = apb_rdata_;
  slverr = apb_slverr_;
  return ok;
}

void Bench::queue_bad_resume(uint64_t word) {
  resumes_.push_back({word, cycle, false, 0, 0});
  uint32_t ctx = uint32_t(word >> 16) & 15;
  drops_min[ctx]++;
  drops_max[ctx]++;
}

bool Bench::apb_access(uint32_t address, bool write, uint32_t data, uint32_t &read, bool &slverr) {
  if (dead_) return false;
  apb_prime(address, write, data);
  return apb_finish(read, slverr);
}

bool Bench::apb_read(uint32_t address, uint32_t &data) {
  bool slverr = false;
  data = 0;
  bool ok = apb_access(address, false, 0, data, slverr);
  if (ok && slverr) fail("APB read of " + std::to_string(address) + " answered PSLVERR");
  return ok;
}

bool Bench::apb_write(uint32_t address, uint32_t data, bool &slverr) {
  uint32_t ignored = 0;
  slverr = false;
  bool ok = apb_access(address, true, data, ignored, slverr);
  if (ok && address == JRT_REG_IRQ_ENABLE && !slverr) {
    irq_enable = data & 0xFFFFu;
    irq_enable_changed_ = cycle;
  }
  return ok;
}

// Scenes and contexts
uint64_t Bench::load_scene(const Scene &scene, const BuildOptions &build, uint64_t base,
                           uint32_t ctx_mask, Image *out) {
  Image image;
  std::string error;
  if (!build_image(scene, build, base, image, error)) {
    fail("scene " + scene.name + " does not build: " + error);
    return base;
  }
  for (const auto &item : image.memory.records()) memory.write(item.first, item.second);
  axi.load(image.memory, ctx_mask);
  if (out) *out = image;
  return image.root;
}

unsigned Bench::parked_rays(uint32_t ctx) const {
  unsigned parked = 0;
  for (const Resume &r : resumes_) {
    if (!r.real) continue;
    auto found = rays_.find(r.tag);
    if (found != rays_.end() && found->second.ctx == (ctx & 15) && found->second.generation == r.generation) parked++;
  }
  return parked;
}

void Bench::set_belief(uint32_t ctx, uint32_t state) {
  ctx &= 15;
  if (belief_[ctx].back().second != state) belief_[ctx].push_back({cycle, state});
}

std::set<uint32_t> Bench::states_since(uint32_t ctx, uint64_t from) const {
  std::set<uint32_t> states;
  const auto &history = belief_[ctx & 15];
  uint32_t at_start = history.front().second;
  for (const auto &entry : history) {
    if (entry.first <= from) at_start = entry.second;
    else states.insert(entry.second);
  }
  states.insert(at_start);
  std::set<uint32_t> plain;
  for (uint32_t s : states) {
    plain.insert(s & ~kErrorPending);
    if (s & kErrorPending) plain.insert(JRT_STATE_ERROR);
  }
  return plain;
}

bool Bench::configure(const std::vector<ContextSetup> &setups) {
  ContextSetup next[kContexts];
  for (unsigned c = 0; c < kContexts && c < setups.size(); c++) next[c] = setups[c];
  for (unsigned c = 0; c < kContexts; c++) {
    if (!next[c].active) next[c].cap = 1;
  }
  bool slverr = false;
  bool ok = true;

  // Lower caps and minimums first so the sums stay legal
  for (int pass = 0; pass < 2 && ok; pass++) {
    for (unsigned c = 0; c < kContexts && ok; c++) {
      bool lower_cap = next[c].cap < setup[c].cap;
      if ((pass == 0) == lower_cap && next[c].cap != setup[c].cap) {
        ok = apb_write(JRT_CTX_REG(c, JRT_CREG_AXICAP), next[c].cap, slverr);
        expect(ok && !slverr, "AXICAP write for context " + std::to_string(c));
        axi.set_cap(c, next[c].cap);
      }
      bool lower_min = next[c].min_slots < setup[c].min_slots;
      bool slots_change = next[c].min_slots != setup[c].min_slots || next[c].max_slots != setup[c].max_slots;
      if ((pass == 0) == lower_min && slots_change) {
        ok = ok && apb_write(JRT_CTX_REG(c, JRT_CREG_SLOTS), JRT_SLOTS(next[c].min_slots, next[c].max_slots), slverr);
        expect(ok && !slverr, "SLOTS write for context " + std::to_string(c));
      }
    }
  }
  for (unsigned c = 0; c < kContexts && ok; c++) {
    const ContextSetup &s = next[c];
    if (!s.active) continue;
    const uint32_t writes[][2] = {
        {JRT_CREG_ROOT_LO, uint32_t(s.root)},
        {JRT_CREG_ROOT_HI, uint32_t(s.root >> 32) & 0xFFFFu},
        {JRT_CREG_SPILL_LO, uint32_t(s.spill)},
        {JRT_CREG_SPILL_HI, uint32_t(s.spill >> 32) & 0xFFFFu},
        {JRT_CREG_WEIGHT, s.weight},
        {JRT_CREG_WAYMASK, s.waymask},
    };
    for (const auto &w : writes) {
      ok = ok && apb_write(JRT_CTX_REG(c, w[0]), w[1], slverr);
      expect(ok && !slverr, "configuration write " + std::to_string(w[0]) + " for context " + std::to_string(c));
    }
    axi.set_spill_area(c, s.spill);
  }
  for (unsigned c = 0; c < kContexts; c++) setup[c] = next[c];
  for (unsigned c = 0; c < kContexts && ok; c++) {
    if (next[c].active) ok = command(c, JRT_CMD_ENABLE);
  }
  return ok && !dead_;
}

bool Bench::command(uint32_t ctx, uint32_t cmd, bool expect_ok) {
  bool slverr = false;
  bool ok = apb_write(JRT_CTX_REG(ctx, JRT_CREG_CMD), cmd, slverr);
  if (!ok) return false;
  if (expect_ok) {
    expect(!slverr, "command " + std::to_string(cmd) + " to context " + std::to_string(ctx) +
                        " refused in state " + state_name(belief(ctx)));
  } else {
    expect(slverr, "command " + std::to_string(cmd) + " to context " + std::to_string(ctx) +
                       " accepted in state " + state_name(belief(ctx)));
  }
  if (!slverr) {
    if (cmd == JRT_CMD_ENABLE) set_belief(ctx, JRT_STATE_RUNNING);
    if (cmd == JRT_CMD_DRAIN) set_belief(ctx, JRT_STATE_DRAINING);
    if (cmd == JRT_CMD_RESET) set_belief(ctx, JRT_STATE_RESETTING);
  }
  return true;
}

bool Bench::wait_state(uint32_t ctx, uint32_t state, uint64_t limit) {
  uint64_t start = cycle;
  while (!dead_) {
    uint32_t value = 0;
    if (!apb_read(JRT_CTX_REG(ctx, JRT_CREG_STATE), value)) return false;
    value &= 7;
    if (value != (belief(ctx) & ~kErrorPending)) set_belief(ctx, value);
    if (value == state) return true;
    if (cycle - start > limit) {
      fail("context " + std::to_string(ctx) + " stays in " + state_name(value) + ", expected " +
           state_name(state));
      return false;
    }
    run(40);
  }
  return false;
}

// Rays
RayRequest Bench::make_ray(const uint32_t org[3], const uint32_t dir[3], uint32_t tmin,
                           uint32_t tmax, uint32_t ctx, uint32_t flags, uint32_t mask) {
  return RayRequest::make(org, dir, tmin, tmax, 0, ctx, flags, mask);
}

uint32_t Bench::send(uint32_t port, const RayRequest &request, uint32_t policy, uint64_t delay,
                     uint32_t forced_tag) {
  if (dead_) return 0;
  uint32_t tag = forced_tag ? forced_tag : next_tag_++;
  auto previous = rays_.find(tag);
  if (previous != rays_.end() && previous->second.stage != 2) {
    fail("tag " + std::to_string(tag) + " sent again while its ray is open");
  }
  RayInfo ray;
  ray.request = request;
  ray.request.beat1[0] = tag;

  // Reserved request bits must be ignored
  if (rng.below(4) == 0) {
    ray.request.beat1[1] |= (rng.next32() & 0xF0u) | (rng.next32() & 0xFF000000u);
    for (int i = 2; i < 8; i++) ray.request.beat1[i] = rng.next32();
  }
  ray.port = port;
  ray.ctx = request.context();
  ray.policy = policy;
  ray.valid = Model::ray_valid(ray.request);
  ContextConfig config;
  config.root = setup[ray.ctx].root;
  config.spill_base = setup[ray.ctx].spill;
  config.state = JRT_STATE_RUNNING;
  unsigned divides = 0;
  set_div_observer([](void *count, uint32_t, uint32_t, uint32_t, RoundingMode) { ++*static_cast<unsigned *>(count); },
                   &divides);
  ray.prediction = model_.predict(config, ray.request, [policy, tag](const ResultRecord &, unsigned index) {
    return policy_decision(policy, tag, index);
  });
  set_div_observer(nullptr, nullptr);
  divides_by_tag[tag] = divides;
  ray.generation = ++generation_;
  rays_[tag] = ray;
  queue_ray(port, tag, cycle + delay);
  open_rays_++;
  open_by_port_[port]++;
  return tag;
}

void Bench::take_result(uint32_t port, const ResultRecord &record) {
  auto found = rays_.find(record.tag);
  if (found == rays_.end() || found->second.stage != 1) {
    fail("result on port " + std::to_string(port) + " for a tag with no ray in flight: " + record.text());
    return;
  }
  RayInfo &ray = found->second;
  if (ray.port != port) {
    fail("result on port " + std::to_string(port) + " for a ray sent on port " +
         std::to_string(ray.port) + ": " + record.text());
  }
  if (record.context != ray.ctx) {
    fail("result with context " + std::to_string(record.context) + " for a ray of context " +
         std::to_string(ray.ctx) + ": " + record.text());
  }
  if (record.status == kAnyHit) {
    anyhit_result(port, ray, record);
  } else {
    final_result(port, ray, record);
  }
}

void Bench::anyhit_result(uint32_t port, RayInfo &ray, const ResultRecord &record) {
  (void)port;
  unsigned index = ray.anyhits++;
  anyhits_total++;
  uint32_t tag = record.tag;
  anyhits_by_tag[tag].push_back(record);
  ResultRecord compare = record;
  compare.slot = 0;
  compare.sequence = 0;
  if (index >= ray.prediction.anyhits.size() || !(compare == ray.prediction.anyhits[index])) {
    fail("tag " + std::to_string(tag) + " ray " + ray_text(ray.request) + " ANYHIT " +
         std::to_string(index) + ": expected " +
         (index < ray.prediction.anyhits.size() ? ray.prediction.anyhits[index].text()
                                                : std::string("no further ANYHIT")) +
         ", got " + record.text());
  } else {
    passed_++;
  }

  // The real resume and any deliberately bad ones around it
  uint32_t decision = policy_decision(ray.policy, tag, index);
  uint64_t handle = record.slot | (record.sequence << 8);
  ray.handles.push_back(uint32_t(handle));
  auto word = [&](uint64_t h, uint32_t ctx, uint32_t d, uint32_t t) {
    uint64_t w = h | (uint64_t(ctx & 15) << 16) | (uint64_t(d & 3) << 20) | (uint64_t(t) << 32);
    if (rng.below(4) == 0) w |= uint64_t(rng.below(1024)) << 22;
    return w;
  };
  uint64_t when = cycle + 1 + (resume_delay_max ? rng.below(resume_delay_max + 1) : 0);
  auto bad = [&](uint64_t w, uint32_t named_ctx) {
    resumes_.push_back({w, when, false, tag, 0});
    drops_min[named_ctx & 15]++;
    drops_max[named_ctx & 15]++;
  };
  if (rng.below(100) < abuse.wrong_tag_pct) bad(word(handle, ray.ctx, decision, tag ^ 0x40000000u), ray.ctx);
  if (rng.below(100) < abuse.wrong_ctx_pct) bad(word(handle, ray.ctx + 1, decision, tag), ray.ctx + 1);
  if (rng.below(100) < abuse.reserved_pct) bad(word(handle, ray.ctx, 3, tag), ray.ctx);
  uint64_t real = word(handle, ray.ctx, decision, tag);
  resumes_.push_back({real, when, true, tag, ray.generation});
  if (rng.below(100) < abuse.duplicate_pct) bad(real, ray.ctx);
  if (ray.handles.size() >= 2 && rng.below(100) < abuse.stale_pct) {
    bad(word(ray.handles[ray.handles.size() - 2], ray.ctx, decision, tag), ray.ctx);
  }
}

void Bench::final_result(uint32_t port, RayInfo &ray, const ResultRecord &record) {
  uint32_t tag = record.tag;
  const ResultRecord &want = ray.prediction.final;
  std::set<uint32_t> states = states_since(ray.ctx, ray.accepted > 2 ? ray.accepted - 2 : 0);
  std::set<uint32_t> allowed;
  if (!ray.valid) {
    allowed.insert(kInvalid);
  } else {
    for (uint32_t s : states) {
      if (s == JRT_STATE_RUNNING) allowed.insert({want.status, kRetry});
      if (s == JRT_STATE_DISABLED) allowed.insert(kRejected);
      if (s == JRT_STATE_DRAINING) allowed.insert({want.status, kRejected});
      if (s == JRT_STATE_RESETTING) allowed.insert({want.status, kRejected, kAborted});
      if (s == JRT_STATE_ERROR) allowed.insert({want.status, kRejected, kAborted, kMemError});
    }
  }
  ResultRecord empty;
  empty.status = record.status;
  empty.tag = record.tag;
  empty.context = ray.ctx;
  bool ok = allowed.count(record.status) != 0;
  if (ok && ray.valid && record.status == want.status) {
    ok = record == want;
  } else if (ok) {
    ok = record == empty;
  }
  bool disturbed = states.count(JRT_STATE_RESETTING) || states.count(JRT_STATE_ERROR) ||
                   states.count(JRT_STATE_DISABLED);
  if (ok && ray.valid && record.status == want.status && !disturbed &&
      ray.anyhits != ray.prediction.anyhits.size()) {
    ok = false;
  }
  if (!ok) {
    std::string states_text;
    for (uint32_t s : states) states_text += std::string(" ") + state_name(s);
    fail("tag " + std::to_string(tag) + " port " + std::to_string(port) + " ray " +
         ray_text(ray.request) + " (context" + states_text + ", " + std::to_string(ray.anyhits) +
         " of " + std::to_string(ray.prediction.anyhits.size()) + " ANYHIT records): expected " +
         want.text() + ", got " + record.text());
  } else {
    passed_++;
  }
  status_count[record.status & 15]++;

  if (record.status == kRetry && ok) {
    retries_total++;
    if (++ray.retries > max_retries) {
      fail("tag " + std::to_string(tag) + " got RETRY " + std::to_string(ray.retries) + " times");
    } else {
      ray.stage = 0;
      accepted_by_ctx_[ray.ctx & 15]--;
      ray.anyhits = 0;
      ray.generation = ++generation_;
      queue_ray(ray.port, tag, cycle + 1 + rng.below(256));
      return;
    }
  }
  if (ray.stage == 1) accepted_by_ctx_[ray.ctx & 15]--;
  ray.stage = 2;
  open_rays_--;
  open_by_port_[ray.port]--;
  checked_rays++;
  last_status_cycle = cycle;
  results_by_port[port]++;
  final_by_tag[tag] = record.status;
  if (record.status != kRetry && record.status != kRejected && record.status != kInvalid) {
    rays_done[ray.ctx]++;
  }
  if (on_final) on_final(tag, record.status, ray.accepted);
}

bool Bench::wait_all_done(uint64_t limit) {
  return run_until([this]() { return all_done(); }, limit, "every ray's final result");
}

void Bench::check_quiet(bool check_counters) {
  if (dead_) return;
  run_until([this]() { return axi.idle(); }, 100000, "the AXI traffic to end");
  run(64);
  uint32_t value = 0;
  if (apb_read(JRT_REG_FREE_SLOTS, value)) expect(value == 256, "FREE_SLOTS " + std::to_string(value) + " when idle");
  if (apb_read(JRT_REG_FREE_MSHRS, value)) expect(value == 32, "FREE_MSHRS " + std::to_string(value) + " when idle");
  for (unsigned c = 0; c < kContexts && !dead_; c++) {
    if (!setup[c].active && drops_max[c] == 0) continue;
    if (apb_read(JRT_CTX_REG(c, JRT_CREG_IN_FLIGHT), value)) {
      expect(value == 0, "IN_FLIGHT of context " + std::to_string(c) + " is " + std::to_string(value));
    }
    if (apb_read(JRT_CTX_REG(c, JRT_CREG_RESUME_DROPS), value)) {
      expect(value >= drops_min[c] && value <= drops_max[c],
             "RESUME_DROPS of context " + std::to_string(c) + " is " + std::to_string(value) +
                 ", expected " + std::to_string(drops_min[c]) + " to " + std::to_string(drops_max[c]));
    }
    if (check_counters && apb_read(JRT_CNT_REG(c, JRT_CNT_RAYS_DONE), value)) {
      expect(value == rays_done[c], "RAYS_DONE of context " + std::to_string(c) + " is " +
                                        std::to_string(value) + ", expected " + std::to_string(rays_done[c]));
    }
  }
  if (apb_read(JRT_REG_IRQ_STATUS, value)) {
    run(4);
    expect(bool(top_->irq) == ((value & irq_enable) != 0),
           "irq does not follow IRQ_STATUS & IRQ_ENABLE");
  }
}

}  // namespace jrt
