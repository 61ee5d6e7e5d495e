// AXI4 slave memory model and protocol checker
#include "jrt_axi_mem.h"

#include <cinttypes>
#include <cstdio>
#include <cstring>

namespace jrt {

namespace {

constexpr uint64_t kSpillBytes = 256 * 2048;
constexpr uint64_t kAddressLimit = uint64_t(1) << 48;
constexpr unsigned kCapGrace = 64;
constexpr uint64_t kFillFollows = 8;

std::string hex(uint64_t value) {
  char text[32];
  snprintf(text, sizeof text, "%012" PRIx64, value);
  return text;
}

uint32_t load32(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) | (uint32_t(bytes[2]) << 16) |
         (uint32_t(bytes[3]) << 24);
}

}  // namespace

void AxiMem::load(const Memory &image, uint32_t ctx_mask) {
  for (const auto &item : image.records()) {
    memory_[item.first] = item.second;
    owners_[item.first] |= ctx_mask;
  }
}

void AxiMem::set_spill_area(uint32_t ctx, uint64_t base) {
  spill_set_[ctx & 15] = true;
  spill_base_[ctx & 15] = base;
}

bool AxiMem::read_record(uint64_t address, Record &record) const {
  auto found = memory_.find(address);
  if (found == memory_.end()) return false;
  record = found->second;
  return true;
}

void AxiMem::set_cap(uint32_t ctx, unsigned cap) {
  ctx &= 15;
  cap_old_[ctx] = cap_[ctx];
  cap_[ctx] = cap;
  cap_changed_[ctx] = cycle_;
}

// A cap change takes effect at the block's next decision, so the old value
// still holds for a short while after the register write
unsigned AxiMem::cap_limit(uint32_t ctx) const {
  if (cap_[ctx] == 0) return ~0u;
  if (cycle_ < cap_changed_[ctx] + kCapGrace && cap_old_[ctx] > cap_[ctx]) return cap_old_[ctx];
  return cap_[ctx];
}

void AxiMem::set_random_errors(uint32_t ctx, unsigned per_mille, uint32_t resp) {
  random_error_[ctx & 15] = per_mille;
  random_resp_[ctx & 15] = resp;
}

void AxiMem::error_on_read(uint32_t ctx, unsigned nth, uint32_t resp) {
  nth_read_[ctx & 15] = nth;
  nth_resp_[ctx & 15] = resp;
}

// Each kind of violation is reported once, at its first cycle
void AxiMem::violation(const std::string &text) {
  std::string kind;
  for (char c : text) {
    if (c < '0' || c > '9') kind += c;
  }
  if (!violation_kinds_.insert(kind).second) return;
  char prefix[48];
  snprintf(prefix, sizeof prefix, "cycle %" PRIu64 ": ", cycle_);
  if (violations.size() < 200) violations.push_back(prefix + text);
}

bool AxiMem::in_spill(uint32_t ctx, uint64_t address) const {
  return spill_set_[ctx] && address >= spill_base_[ctx] && address < spill_base_[ctx] + kSpillBytes;
}

unsigned AxiMem::latency(unsigned low, unsigned high) {
  if (high <= low) return low;
  // Mostly short, with a tail of long ones
  if (rng_.below(8) == 0) return low + rng_.below(high - low + 1);
  return low + rng_.below((high - low) / 4 + 1);
}

uint32_t AxiMem::pick_error(uint32_t ctx, uint64_t address, bool write) {
  for (auto &rule : rules_) {
    if (rule.remaining == 0) continue;
    if (address < rule.low || address >= rule.high) continue;
    if (!((rule.ctx_mask >> ctx) & 1)) continue;
    if (write ? !rule.writes : !rule.reads) continue;
    if (rule.remaining > 0) rule.remaining--;
    return rule.resp;
  }
  if (!write && nth_read_[ctx] != 0) {
    if (--nth_read_[ctx] == 0) return nth_resp_[ctx];
  }
  if (random_error_[ctx] != 0 && rng_.below(1000) < random_error_[ctx]) return random_resp_[ctx];
  return kRespOkay;
}

void AxiMem::check_address(const char *channel, uint32_t len, uint32_t size, uint32_t burst,
                           uint32_t lock, uint32_t cache, uint32_t prot, uint32_t qos,
                           uint64_t address) {
  std::string c = channel;
  if (len != 1) violation(c + "LEN " + std::to_string(len) + ", expected 1");
  if (size != 5) violation(c + "SIZE " + std::to_string(size) + ", expected 5");
  if (burst != 1) violation(c + "BURST " + std::to_string(burst) + ", expected INCR");
  if (lock != 0) violation(c + "LOCK set");
  if (cache != 3) violation(c + "CACHE " + std::to_string(cache) + ", expected 0b0011");
  if (prot != 2) violation(c + "PROT " + std::to_string(prot) + ", expected 0b010");
  if (qos != 0) violation(c + "QOS " + std::to_string(qos) + ", expected 0");
  if (address & 63) violation(c + "ADDR " + hex(address) + " is not 64-byte aligned");
  if (address >= kAddressLimit) violation(c + "ADDR " + hex(address) + " is beyond 48 bits");
}

AxiMem::Read *AxiMem::read_head(uint32_t id) {
  Read *head = nullptr;
  for (auto &r : reads_) {
    if (r.id == id && (!head || r.serial < head->serial)) head = &r;
  }
  return head;
}

AxiMem::Write *AxiMem::write_head(uint32_t id) {
  for (auto &w : writes_) {
    if (w.id == id) return &w;
  }
  return nullptr;
}

void AxiMem::reset() {
  violation_kinds_.clear();
  reads_.clear();
  writes_.clear();
  wbeats_.clear();
  lines_.clear();
  slot_writes_.clear();
  slot_answered_.clear();
  memset(slot_open_, 0, sizeof slot_open_);
  for (unsigned &count : ctx_outstanding_) count = 0;
  r_hold_ = false;
  b_hold_ = false;
  last_valid_ = false;
  wbeat_index_ = 0;
}

void AxiMem::drive(AxiSlavePins &out, bool in_reset) {
  AxiSlavePins pins;
  if (in_reset) {
    out = pins;
    return;
  }
  pins.arready = rng_.below(100) < config.ar_ready_pct;
  if (config.ar_ready_period) pins.arready = cycle_ % config.ar_ready_period == 0;
  pins.awready = rng_.below(100) < config.aw_ready_pct;
  pins.wready = rng_.below(100) < config.w_ready_pct;

  // Read data: hold a presented beat, otherwise pick among due heads of their IDs
  Read *beat = nullptr;
  if (r_hold_) {
    for (auto &r : reads_) {
      if (r.serial == r_serial_) beat = &r;
    }
  } else if (rng_.below(100) >= config.r_idle_pct) {
    std::vector<Read *> started, fresh;
    for (auto &r : reads_) {
      if (r.due > cycle_ || read_head(r.id) != &r) continue;
      (r.beats_sent ? started : fresh).push_back(&r);
    }
    bool start_new = !fresh.empty() && (started.empty() || rng_.below(100) < config.interleave_pct);
    if (start_new) {
      beat = fresh[rng_.below(uint32_t(fresh.size()))];
    } else if (!started.empty()) {
      beat = started[rng_.below(uint32_t(started.size()))];
    }
  }
  if (beat) {
    r_hold_ = true;
    r_serial_ = beat->serial;
    pins.rvalid = true;
    pins.rid = beat->id;
    pins.rresp = beat->resp;
    pins.rlast = beat->beats_sent == 1;
    for (int i = 0; i < 8; i++) pins.rdata[i] = beat->resp ? 0 : beat->data[8 * beat->beats_sent + i];
  }

  // Write responses, in order within an ID
  Write *response = nullptr;
  if (b_hold_) {
    for (auto &w : writes_) {
      if (w.serial == b_serial_) response = &w;
    }
  } else if (rng_.below(100) >= config.b_idle_pct) {
    std::vector<Write *> due;
    for (auto &w : writes_) {
      if (w.beats == 2 && w.due <= cycle_ && write_head(w.id) == &w) due.push_back(&w);
    }
    if (!due.empty()) response = due[rng_.below(uint32_t(due.size()))];
  }
  if (response) {
    b_hold_ = true;
    b_serial_ = response->serial;
    pins.bvalid = true;
    pins.bid = response->id;
    pins.bresp = response->resp;
  }
  out = pins;
}

void AxiMem::accept_read(const AxiMasterPins &in) {
  uint32_t ctx = in.aruser & 15;
  uint64_t address = in.araddr;
  stats.reads++;
  stats.reads_by_ctx[ctx]++;
  if (in.arid < 32) stats.node_reads_by_ctx[ctx]++;
  else if (in.arid < 40) stats.fill_reads_by_ctx[ctx]++;

  if (config.check_ids && in.arid > 39) violation("ARID " + std::to_string(in.arid) + " is outside 0 to 39");
  if (config.one_read_per_id && read_head(in.arid)) {
    violation("ARID " + std::to_string(in.arid) + " has a read outstanding already");
  }
  if (config.check_one_read_per_line && lines_.count({ctx, address})) {
    violation("second read of " + hex(address) + " for context " + std::to_string(ctx) +
              " while the first is outstanding");
  }

  // Isolation: the record must belong to the context's BVHs or spill area
  auto owner = owners_.find(address);
  bool owned = owner != owners_.end() && ((owner->second >> ctx) & 1);
  bool spill = in_spill(ctx, address);
  if (config.check_isolation && !owned && !spill) {
    violation("read of " + hex(address) + " on AxUSER " + std::to_string(ctx) +
              " is outside that context's BVHs and spill area");
  }
  if (spill && config.check_isolation) {
    uint64_t slot_address = address - ((address - spill_base_[ctx]) % 2048);
    if (!spilled_.count(address)) violation("fill of " + hex(address) + " that was never spilled");
    auto pending = slot_writes_.find(slot_address);
    if (pending != slot_writes_.end() && pending->second != 0) {
      violation("fill of " + hex(address) + " while a spill write of its slot is outstanding");
    }
    auto answered = slot_answered_.find(slot_address);
    if (answered != slot_answered_.end() && cycle_ - answered->second <= kFillFollows) stats.fills_after_write++;
  }

  ctx_outstanding_[ctx]++;
  if (ctx_outstanding_[ctx] > cap_limit(ctx)) {
    violation("context " + std::to_string(ctx) + " has " + std::to_string(ctx_outstanding_[ctx]) +
              " transactions outstanding, cap " + std::to_string(cap_[ctx]));
  }
  lines_.insert({ctx, address});

  Read r;
  r.serial = serial_++;
  r.id = in.arid;
  r.ctx = ctx;
  r.address = address;
  unsigned wait = latency(config.read_latency_min, config.read_latency_max);
  r.due = cycle_ + 1 + wait;
  r.issued = cycle_;
  Record record;
  bool present = read_record(address, record);
  r.resp = pick_error(ctx, address, false);
  if (r.resp == kRespOkay && !present) r.resp = kRespDecErr;
  if (!present) record.fill(0);
  for (int i = 0; i < 16; i++) r.data[i] = load32(record.data() + 4 * i);
  reads_.push_back(r);
}

void AxiMem::accept_write_address(const AxiMasterPins &in) {
  uint32_t ctx = in.awuser & 15;
  uint64_t address = in.awaddr;
  stats.writes++;
  stats.writes_by_ctx[ctx]++;

  Write w;
  w.serial = serial_++;
  w.id = in.awid;
  w.ctx = ctx;
  w.address = address;
  w.issued = cycle_;
  w.spill = in_spill(ctx, address);
  if (w.spill) {
    uint64_t offset = address - spill_base_[ctx];
    w.slot = uint32_t(offset / 2048);
    if (config.check_ids && in.awid != w.slot % 32) {
      violation("AWID " + std::to_string(in.awid) + " for slot " + std::to_string(w.slot) +
                ", expected the slot modulo 32");
    }
    slot_writes_[address - offset % 2048]++;
    if (w.slot < 256) {
      uint32_t last = slot_last_ctx_[w.slot];
      if (last < 16 && last != ctx) {
        stats.slot_handoffs++;
        if (slot_open_[last][w.slot]) stats.handoffs_over_open_write++;
      }
      slot_last_ctx_[w.slot] = ctx;
      slot_open_[ctx][w.slot]++;
    }
  } else if (config.check_isolation) {
    violation("write of " + hex(address) + " on AxUSER " + std::to_string(ctx) +
              " is outside that context's spill area");
  }
  ctx_outstanding_[ctx]++;
  if (ctx_outstanding_[ctx] > cap_limit(ctx)) {
    violation("context " + std::to_string(ctx) + " has " + std::to_string(ctx_outstanding_[ctx]) +
              " transactions outstanding, cap " + std::to_string(cap_[ctx]));
  }
  w.resp = pick_error(ctx, address, true);

  // W beats that came ahead of this address
  while (w.beats < 2 && !wbeats_.empty()) {
    const auto &b = wbeats_.front();
    for (int i = 0; i < 8; i++) w.data[8 * w.beats + i] = b[i];
    w.beats++;
    wbeats_.pop_front();
  }
  if (w.beats == 2) {
    w.due = cycle_ + 1 + latency(config.write_latency_min, config.write_latency_max) + config.write_delay_by_ctx[ctx];
    write_complete(w);
  }
  writes_.push_back(w);
}

void AxiMem::write_complete(const Write &w) {
  if (!w.spill || !on_spill_write) return;
  AxiSpillWrite spill;
  spill.address_cycle = w.issued;
  spill.cycle = cycle_;
  spill.ctx = w.ctx;
  spill.slot = w.slot;
  spill.block = uint32_t((w.address - spill_base_[w.ctx]) % 2048 / 64);
  spill.address = w.address;
  memcpy(spill.data, w.data, sizeof spill.data);
  on_spill_write(spill);
}

void AxiMem::accept_write_beat(const AxiMasterPins &in) {
  for (auto &w : writes_) {
    if (w.beats < 2) {
      for (int i = 0; i < 8; i++) w.data[8 * w.beats + i] = in.wdata[i];
      w.beats++;
      if (w.beats == 2) {
        w.due = cycle_ + 1 + latency(config.write_latency_min, config.write_latency_max) +
                config.write_delay_by_ctx[w.ctx & 15];
        write_complete(w);
      }
      return;
    }
  }
  wbeats_.push_back(std::vector<uint32_t>(in.wdata, in.wdata + 8));
  if (wbeats_.size() > 16) violation("more than 16 W beats ahead of their write addresses");
}

void AxiMem::sample(const AxiMasterPins &in, const AxiSlavePins &out, bool in_reset) {
  progressed_ = false;
  if (in_reset) {
    if (in.arvalid || in.awvalid || in.wvalid) violation("AXI valid asserted during reset");
    if (in.rready || in.bready) violation("RREADY or BREADY high during reset");
    last_valid_ = false;
    cycle_++;
    return;
  }
  if (!in.rready) violation("RREADY low outside reset");
  if (!in.bready) violation("BREADY low outside reset");

  // A valid that was not taken must stay, with its payload
  if (last_valid_) {
    const AxiMasterPins &p = last_in_;
    if (p.arvalid && !last_out_.arready &&
        (!in.arvalid || in.arid != p.arid || in.araddr != p.araddr || in.aruser != p.aruser ||
         in.arlen != p.arlen)) {
      violation("AR changed or withdrawn before its handshake");
    }
    if (p.awvalid && !last_out_.awready &&
        (!in.awvalid || in.awid != p.awid || in.awaddr != p.awaddr || in.awuser != p.awuser ||
         in.awlen != p.awlen)) {
      violation("AW changed or withdrawn before its handshake");
    }
    if (p.wvalid && !last_out_.wready &&
        (!in.wvalid || memcmp(in.wdata, p.wdata, sizeof in.wdata) != 0 || in.wlast != p.wlast ||
         in.wstrb != p.wstrb)) {
      violation("W changed or withdrawn before its handshake");
    }
  }

  if (in.arvalid) {
    check_address("AR", in.arlen, in.arsize, in.arburst, in.arlock, in.arcache, in.arprot, in.arqos,
                  in.araddr);
    if (!out.arready) stats.ar_stalls++;
  }
  if (in.awvalid) {
    check_address("AW", in.awlen, in.awsize, in.awburst, in.awlock, in.awcache, in.awprot, in.awqos,
                  in.awaddr);
    if (!out.awready) stats.aw_stalls++;
  }
  if (in.wvalid) {
    if (in.wstrb != 0xFFFFFFFFu) violation("WSTRB is not all ones");
    if (in.wlast != (wbeat_index_ == 1)) {
      violation(std::string("WLAST ") + (in.wlast ? "high on beat 0" : "low on beat 1"));
    }
    if (!out.wready) stats.w_stalls++;
  }

  // Handshakes
  if (in.arvalid && out.arready) {
    accept_read(in);
    progressed_ = true;
  }
  if (in.awvalid && out.awready) {
    accept_write_address(in);
    progressed_ = true;
  }
  if (in.wvalid && out.wready) {
    accept_write_beat(in);
    wbeat_index_ ^= 1;
    progressed_ = true;
  }
  if (out.rvalid && in.rready) {
    progressed_ = true;
    for (auto it = reads_.begin(); it != reads_.end(); ++it) {
      if (it->serial != r_serial_) continue;
      Read &r = *it;
      for (const auto &other : reads_) {
        if (r.beats_sent == 0 && other.serial != r.serial && other.beats_sent == 1) stats.interleaved++;
      }
      if (r.beats_sent == 0 && r.resp != kRespOkay) {
        stats.errors++;
        error_log.push_back({cycle_, r.ctx, r.address, r.resp, false});
      }
      r.beats_sent++;
      if (r.beats_sent == 2) {
        for (const auto &other : reads_) {
          if (other.serial < r.serial && other.id != r.id) {
            stats.out_of_order++;
            break;
          }
        }
        unsigned took = unsigned(cycle_ - r.issued);
        if (took < stats.latency_min) stats.latency_min = took;
        if (took > stats.latency_max) stats.latency_max = took;
        ctx_outstanding_[r.ctx]--;
        lines_.erase({r.ctx, r.address});
        reads_.erase(it);
      }
      break;
    }
    r_hold_ = false;
  }
  if (out.bvalid && in.bready) {
    progressed_ = true;
    for (auto it = writes_.begin(); it != writes_.end(); ++it) {
      if (it->serial != b_serial_) continue;
      Write &w = *it;
      if (w.serial != writes_.front().serial) stats.write_out_of_order++;
      if (w.resp == kRespOkay) {
        Record record;
        for (int i = 0; i < 16; i++) {
          for (int k = 0; k < 4; k++) record[4 * i + k] = uint8_t(w.data[i] >> (8 * k));
        }
        memory_[w.address] = record;
      } else {
        stats.errors++;
        error_log.push_back({cycle_, w.ctx, w.address, w.resp, true});
      }
      if (w.spill) spilled_.insert(w.address);
      if (w.spill) slot_writes_[w.address - (w.address - spill_base_[w.ctx]) % 2048]--;
      if (w.spill && w.slot < 256) slot_open_[w.ctx][w.slot]--;
      if (w.spill) slot_answered_[w.address - (w.address - spill_base_[w.ctx]) % 2048] = cycle_;
      ctx_outstanding_[w.ctx]--;
      writes_.erase(it);
      break;
    }
    b_hold_ = false;
  }

  last_in_ = in;
  last_out_ = out;
  last_valid_ = true;
  cycle_++;
}

}  // namespace jrt
