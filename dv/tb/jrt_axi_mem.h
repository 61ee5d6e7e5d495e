// AXI4 slave memory model and protocol checker for the top-level testbench
#ifndef JRT_AXI_MEM_H
#define JRT_AXI_MEM_H

#include <cstdint>
#include <functional>
#include <list>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jrt_model.h"
#include "jrt_random.h"

namespace jrt {

// Signals driven by the block's master
struct AxiMasterPins {
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0, arqos = 0;
  uint32_t aruser = 0;
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0, awqos = 0;
  uint32_t awuser = 0;
  bool wvalid = false;
  uint32_t wdata[8] = {};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool rready = false;
  bool bready = false;
};

// Signals driven by the memory
struct AxiSlavePins {
  bool arready = false;
  bool awready = false;
  bool wready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint32_t rdata[8] = {};
  uint32_t rresp = 0;
  bool rlast = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

enum AxiResp : uint32_t { kRespOkay = 0, kRespSlvErr = 2, kRespDecErr = 3 };

struct AxiMemConfig {
  unsigned read_latency_min = 2;
  unsigned read_latency_max = 40;
  unsigned write_latency_min = 1;
  unsigned write_latency_max = 30;
  // Extra cycles before the write responses of each context, on top of the latency above
  unsigned write_delay_by_ctx[16] = {};
  // Percent of cycles in which each ready is offered
  unsigned ar_ready_pct = 70;
  unsigned aw_ready_pct = 70;
  unsigned w_ready_pct = 70;
  // ARREADY high one cycle in this many instead of at random, when set
  unsigned ar_ready_period = 0;
  // Percent of cycles with no R or B beat although one is due
  unsigned r_idle_pct = 10;
  unsigned b_idle_pct = 10;
  // Percent of picks that start a new read while another has sent only beat 0
  unsigned interleave_pct = 50;
  // Rules of the specification; the self-test turns some off to drive generic traffic
  bool one_read_per_id = true;
  bool check_ids = true;
  bool check_isolation = true;
  bool check_one_read_per_line = true;
};

struct AxiErrorRule {
  uint64_t low = 0, high = 0;   // byte addresses, high exclusive
  uint32_t resp = kRespSlvErr;
  bool reads = true;
  bool writes = false;
  uint32_t ctx_mask = 0xFFFF;
  int remaining = -1;           // responses left, -1 for unlimited
};

// One error response that reached the block
struct AxiErrorEvent {
  uint64_t cycle;
  uint32_t ctx;
  uint64_t address;
  uint32_t resp;
  bool write;
};

// A spill write once its address and both data beats have been taken
struct AxiSpillWrite {
  uint64_t address_cycle;   // AW handshake
  uint64_t cycle;           // last of the three handshakes
  uint32_t ctx, slot, block;
  uint64_t address;
  uint32_t data[16];
};

struct AxiMemStats {
  uint64_t reads = 0, writes = 0;
  uint64_t reads_by_ctx[16] = {};
  uint64_t node_reads_by_ctx[16] = {};   // ARID 0 to 31
  uint64_t fill_reads_by_ctx[16] = {};   // ARID 32 to 39
  uint64_t writes_by_ctx[16] = {};
  uint64_t out_of_order = 0;     // a read finished ahead of an older read of another ID
  uint64_t interleaved = 0;      // a beat 0 went out while another read waited for beat 1
  uint64_t write_out_of_order = 0;
  // Spill writes of a slot whose previous spill write came from another context,
  // and those of them made while that context's write still awaited its response
  uint64_t slot_handoffs = 0;
  uint64_t handoffs_over_open_write = 0;
  // Fills of a slot within eight cycles of its last write response, a sign that the fill waited for it
  uint64_t fills_after_write = 0;
  uint64_t ar_stalls = 0, aw_stalls = 0, w_stalls = 0;
  uint64_t errors = 0;
  unsigned latency_min = ~0u, latency_max = 0;
};

class AxiMem {
 public:
  explicit AxiMem(uint64_t seed) : rng_(seed) {
    for (uint32_t &ctx : slot_last_ctx_) ctx = 16;
  }

  AxiMemConfig config;

  // Contents and ownership
  void load(const Memory &image, uint32_t ctx_mask);
  void add_owner(uint64_t address, uint32_t ctx_mask) { owners_[address] |= ctx_mask; }
  void set_spill_area(uint32_t ctx, uint64_t base);
  void clear_spill_area(uint32_t ctx) { spill_set_[ctx] = false; }
  bool read_record(uint64_t address, Record &record) const;

  // Caps on outstanding transactions per context; 0 turns the check off
  void set_cap(uint32_t ctx, unsigned cap);

  // Error injection
  void add_error_rule(const AxiErrorRule &rule) { rules_.push_back(rule); }
  void clear_error_rules() { rules_.clear(); }
  void set_random_errors(uint32_t ctx, unsigned per_mille, uint32_t resp);
  void error_on_read(uint32_t ctx, unsigned nth, uint32_t resp);   // one shot

  // Cycle interface: drive() ahead of evaluation, sample() after it and ahead of the edge
  void drive(AxiSlavePins &out, bool in_reset);
  void sample(const AxiMasterPins &in, const AxiSlavePins &out, bool in_reset);
  // Forget every outstanding transaction (global reset)
  void reset();

  bool idle() const { return reads_.empty() && writes_.empty() && wbeats_.empty(); }
  unsigned outstanding(uint32_t ctx) const { return ctx_outstanding_[ctx & 15]; }
  // Spill writes of the context accepted on AW and not yet answered on B
  unsigned open_spill_writes(uint32_t ctx) const {
    unsigned open = 0;
    for (unsigned count : slot_open_[ctx & 15]) open += count;
    return open;
  }
  uint64_t cycle() const { return cycle_; }
  bool progressed() const { return progressed_; }

  // Called for every spill write, in AW order
  std::function<void(const AxiSpillWrite &)> on_spill_write;

  std::vector<std::string> violations;
  std::vector<AxiErrorEvent> error_log;
  AxiMemStats stats;

 private:
  struct Read {
    uint64_t serial;
    uint32_t id, ctx;
    uint64_t address;
    uint64_t due;
    uint64_t issued;
    uint32_t resp;
    uint32_t data[16];
    int beats_sent = 0;
  };
  struct Write {
    uint64_t serial;
    uint32_t id, ctx;
    uint64_t address;
    uint64_t issued = 0;
    uint64_t due = 0;
    uint32_t resp;
    uint32_t data[16];
    int beats = 0;
    bool spill = false;
    uint32_t slot = 0;
  };

  void violation(const std::string &text);
  uint32_t pick_error(uint32_t ctx, uint64_t address, bool write);
  void check_address(const char *channel, uint32_t len, uint32_t size, uint32_t burst, uint32_t lock,
                     uint32_t cache, uint32_t prot, uint32_t qos, uint64_t address);
  unsigned cap_limit(uint32_t ctx) const;
  bool in_spill(uint32_t ctx, uint64_t address) const;
  void accept_read(const AxiMasterPins &in);
  void accept_write_address(const AxiMasterPins &in);
  void accept_write_beat(const AxiMasterPins &in);
  void write_complete(const Write &w);
  Read *read_head(uint32_t id);
  Write *write_head(uint32_t id);
  unsigned latency(unsigned low, unsigned high);

  Random rng_;
  uint64_t cycle_ = 0;
  uint64_t serial_ = 0;
  bool progressed_ = false;

  std::map<uint64_t, Record> memory_;
  std::map<uint64_t, uint32_t> owners_;
  bool spill_set_[16] = {};
  uint64_t spill_base_[16] = {};
  std::set<uint64_t> spilled_;                 // blocks written at least once
  std::map<uint64_t, unsigned> slot_writes_;   // outstanding writes by spill slot address
  uint32_t slot_last_ctx_[256];
  std::map<uint64_t, uint64_t> slot_answered_;   // cycle of the last write response by slot address
  unsigned slot_open_[16][256] = {};
  unsigned cap_[16] = {};
  unsigned cap_old_[16] = {};
  uint64_t cap_changed_[16] = {};
  unsigned ctx_outstanding_[16] = {};
  std::set<std::pair<uint32_t, uint64_t>> lines_;   // (ctx, address) reads outstanding

  std::set<std::string> violation_kinds_;
  std::vector<AxiErrorRule> rules_;
  unsigned random_error_[16] = {};
  uint32_t random_resp_[16] = {};
  unsigned nth_read_[16] = {};
  uint32_t nth_resp_[16] = {};

  std::list<Read> reads_;
  std::list<Write> writes_;          // in AW order
  std::list<std::vector<uint32_t>> wbeats_;   // W beats ahead of their AW, with wlast in word 8

  // Held outputs
  bool r_hold_ = false;
  uint64_t r_serial_ = 0;
  bool b_hold_ = false;
  uint64_t b_serial_ = 0;
  AxiSlavePins last_out_;
  AxiMasterPins last_in_;
  bool last_valid_ = false;   // last_in_ holds a cycle outside reset
  int wbeat_index_ = 0;       // beat position of the next W beat
};

}  // namespace jrt

#endif
