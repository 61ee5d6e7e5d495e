// Top-level testbench: drivers, sinks, APB, interrupt monitor, watchdog and scoreboard
#ifndef JRT_BENCH_H
#define JRT_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "jrt_axi_mem.h"
#include "jrt_model.h"
#include "jrt_random.h"
#include "jrt_scene.h"

class Vjrt_top;
class VerilatedContext;

namespace jrt {

constexpr unsigned kPorts = 4;
constexpr unsigned kContexts = 16;
// Belief flag: an AXI error was seen and ERROR not yet read back, state in bits 2:0
constexpr uint32_t kErrorPending = 0x10;

// Any-hit decision policies shared by the model and the resume driver
enum Policy : uint32_t { kAcceptAll = 0, kMixed = 1, kIgnoreAll = 2, kTerminate = 3 };
uint32_t policy_decision(uint32_t policy, uint32_t tag, unsigned index);

// Deliberately bad resumes sent around each real one
struct ResumeAbuse {
  unsigned duplicate_pct = 0;   // the same word again after the real one
  unsigned stale_pct = 0;       // an older handle of the same ray after the real one
  unsigned wrong_tag_pct = 0;   // before the real one
  unsigned wrong_ctx_pct = 0;   // before the real one
  unsigned reserved_pct = 0;    // decision 3 before the real one
};

struct ContextSetup {
  bool active = false;
  uint64_t root = 0;
  uint64_t spill = 0;
  uint32_t weight = 1;
  uint32_t min_slots = 0;
  uint32_t max_slots = 256;
  uint32_t waymask = 0xFF;
  uint32_t cap = 2;
};

class Bench {
 public:
  Bench(const std::string &name, uint64_t seed, int argc, char **argv);
  ~Bench();

  // Clock and reset
  void step();
  void run(unsigned cycles);
  // Runs until done() holds; false on the watchdog or the cycle limit
  bool run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  // Holds rst_n low for the given cycles and returns after the cycle in which it is
  // sampled high again, so the next step() is the first cycle after reset
  void global_reset(unsigned cycles, bool busy_inputs = false,
                    const std::function<void()> &at_release = std::function<void()>());

  // APB through the register header; false when the access never completes
  bool apb_read(uint32_t address, uint32_t &data);
  bool apb_write(uint32_t address, uint32_t data, bool &slverr);
  // Presents a setup phase in the current cycle so the access phase falls in the next
  void apb_prime(uint32_t address, bool write, uint32_t data);
  bool apb_finish(uint32_t &data, bool &slverr);
  // A resume that matches no parked ray, counted as a drop for the context it names
  void queue_bad_resume(uint64_t word);

  // Scenes and contexts
  uint64_t load_scene(const Scene &scene, const BuildOptions &build, uint64_t base,
                      uint32_t ctx_mask, Image *out = nullptr);
  bool configure(const std::vector<ContextSetup> &setups);
  bool command(uint32_t ctx, uint32_t cmd, bool expect_ok = true);
  bool wait_state(uint32_t ctx, uint32_t state, uint64_t limit);
  void set_belief(uint32_t ctx, uint32_t state);
  uint32_t belief(uint32_t ctx) const { return belief_[ctx].back().second; }

  // Rays: the tag is returned; the prediction is made at once
  uint32_t send(uint32_t port, const RayRequest &ray, uint32_t policy = kAcceptAll,
                uint64_t delay = 0, uint32_t tag = 0);
  unsigned open_on_port(uint32_t port) const { return open_by_port_[port]; }
  // Rays a saturated core holds for a context and has not yet sent
  unsigned waiting(uint32_t port, uint32_t ctx) const {
    return unsigned(ports_[port].by_context[ctx & 15].size());
  }
  unsigned open_rays() const { return open_rays_; }
  // Rays of a context taken by the block and not yet answered
  unsigned accepted(uint32_t ctx) const { return accepted_by_ctx_[ctx & 15]; }
  // Rays of a context whose ANYHIT was taken and whose resume is not yet sent
  unsigned parked_rays(uint32_t ctx) const;
  // Divides the model performed for each tag's prediction
  std::map<uint32_t, unsigned> divides_by_tag;
  uint64_t last_status_cycle = 0;
  RayRequest make_ray(const uint32_t org[3], const uint32_t dir[3], uint32_t tmin, uint32_t tmax,
                      uint32_t ctx, uint32_t flags = 0, uint32_t mask = 0xFF);
  bool all_done() const { return open_rays_ == 0 && resumes_.empty(); }
  bool wait_all_done(uint64_t limit = 2000000);
  // Checks the idle-state registers and counters once nothing is in flight
  void check_quiet(bool check_counters);

  // Checks
  void expect(bool ok, const std::string &what);
  void fail(const std::string &what);
  int finish();
  // Runs the final blocks and returns what they printed
  std::string end_simulation();
  bool dead() const { return dead_; }
  bool irq_pin() const { return irq_prev_; }
  unsigned failures() const { return failed_; }

  // Hooks for measurements: one call at the start of every cycle, and one at
  // every final result with the cycle in which the ray's last beat was taken
  std::function<void()> on_cycle;
  std::function<void(uint32_t tag, uint32_t status, uint64_t accepted)> on_final;
  // Called in the cycle of every beat-0 handshake on a result port
  std::function<void(uint32_t port, const uint32_t beat0[4])> on_result_beat0;
  // Called in the cycle of every resume handshake, real or deliberately bad
  std::function<void(uint64_t word, bool real)> on_resume_taken;

  // Knobs
  unsigned gap_max = 3;              // idle cycles between request beats
  unsigned sink_ready_pct[kPorts] = {80, 80, 80, 80};
  uint64_t sink_stall_until[kPorts] = {};
  unsigned resume_delay_max = 20;
  // No resume is offered before this cycle, so a test can let them pile up
  uint64_t resume_hold_until = 0;
  // Resumes wait while this is set, and then leave one per cycle in the order queued
  bool resume_hold = false;
  ResumeAbuse abuse;
  uint64_t watchdog_limit = 20000;
  unsigned max_retries = 2000;
  // Saturated cores: valid in every cycle, contexts offered in rotation, and a
  // refused ray sent again from the back of its context's queue at once
  bool saturated = false;
  // Cycles out of reset in which a saturated port had nothing to offer
  uint64_t core_idle_cycles[kPorts] = {};

  AxiMem axi;
  Memory memory;          // every image, for the model
  Random rng;
  uint64_t cycle = 0;
  std::string name;
  uint64_t seed;

  // Results seen, by status
  unsigned status_count[16] = {};
  unsigned results_by_port[kPorts] = {};
  unsigned anyhits_total = 0;
  uint64_t retries_total = 0;
  unsigned checked_rays = 0;
  std::map<uint32_t, uint32_t> final_by_tag;
  std::map<uint32_t, std::vector<ResultRecord>> anyhits_by_tag;
  // Expected RESUME_DROPS range per context
  uint32_t drops_min[kContexts] = {};
  uint32_t drops_max[kContexts] = {};
  // Admitted rays that finished, per context, since the last counter clear
  uint32_t rays_done[kContexts] = {};
  ContextSetup setup[kContexts];
  uint32_t irq_enable = 0;
  bool first_cycle_ready_ok = true;
  // Outputs seen high while rst_n was low
  unsigned reset_output_failures = 0;

 private:
  struct RayInfo {
    RayRequest request;
    uint32_t port = 0;
    uint32_t ctx = 0;
    uint32_t policy = 0;
    bool valid = true;
    Prediction prediction;
    int stage = 0;   // 0 queued, 1 accepted, 2 done
    uint64_t accepted = 0;
    unsigned anyhits = 0;
    unsigned retries = 0;
    std::vector<uint32_t> handles;   // slot | sequence << 8 of every park
    unsigned generation = 0;         // advances at every submission of the tag
  };
  struct PortDriver {
    std::deque<std::pair<uint32_t, uint64_t>> queue;   // tag, not before
    std::deque<uint32_t> by_context[kContexts];        // saturated core
    unsigned turn = 0;                                 // next context offered
    bool active = false;
    uint32_t tag = 0;
    int beat = 0;
    uint64_t hold_until = 0;
    bool valid = false;
  };
  struct Sink {
    int beat = 0;
    uint32_t first[4] = {};
    bool pending = false;   // valid without ready in the last cycle
    uint32_t held[4] = {};
    bool held_last = false;
  };
  struct Resume {
    uint64_t word;
    uint64_t not_before;
    bool real;
    uint32_t tag;
    unsigned generation;
  };

  void drive_inputs();
  void sample_outputs();
  void take_result(uint32_t port, const ResultRecord &record);
  void final_result(uint32_t port, RayInfo &ray, const ResultRecord &record);
  void anyhit_result(uint32_t port, RayInfo &ray, const ResultRecord &record);
  std::set<uint32_t> states_since(uint32_t ctx, uint64_t from) const;
  bool apb_access(uint32_t address, bool write, uint32_t data, uint32_t &read, bool &slverr);
  void check_reset_outputs();
  bool start_saturated(PortDriver &d);
  void queue_ray(uint32_t port, uint32_t tag, uint64_t not_before);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vjrt_top> top_;
  std::map<uint32_t, RayInfo> rays_;
  unsigned open_rays_ = 0;
  unsigned accepted_by_ctx_[kContexts] = {};
  unsigned open_by_port_[kPorts] = {};
  uint32_t next_tag_ = 1;
  unsigned generation_ = 0;
  PortDriver ports_[kPorts];
  Sink sinks_[kPorts];
  std::deque<Resume> resumes_;
  bool resume_valid_ = false;

  // APB state: 0 idle, 1 setup, 2 access
  int apb_phase_ = 0;
  uint32_t apb_address_ = 0;
  bool apb_write_ = false;
  uint32_t apb_wdata_ = 0;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;

  bool rst_n_ = false;
  bool rst_n_prev_ = false;
  bool rst_n_prev2_ = false;
  unsigned reset_edges_ = 0;
  bool powered_up_ = false;
  bool busy_in_reset_ = false;
  bool irq_prev_ = false;
  uint64_t irq_enable_changed_ = 0;
  uint64_t last_progress_ = 0;
  bool progress_ = false;
  bool dead_ = false;
  bool ended_ = false;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  unsigned messages_ = 0;
  std::vector<std::pair<uint64_t, uint32_t>> belief_[kContexts];
  size_t errors_seen_ = 0;
  Model model_{memory};
};

}  // namespace jrt

#endif
