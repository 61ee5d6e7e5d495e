// Self-test of the AXI slave memory model: ordering, interleaving, errors and rule checks
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "jrt_axi_mem.h"
#include "jrt_random.h"

using namespace jrt;

namespace {

int passed = 0;
int failed = 0;
uint64_t seed = 1;

void check(bool ok, const std::string &name, const std::string &detail = "") {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  printf("  FAIL %s seed %" PRIu64 " %s\n", name.c_str(), seed, detail.c_str());
}

constexpr uint64_t kRecordBase = 0x200000000ull;
constexpr uint64_t kSpillBase = 0x300000000ull;

uint64_t record_address(uint32_t ctx, unsigned index) {
  return kRecordBase + 0x1000000ull * ctx + 64ull * index;
}

uint64_t spill_base(uint32_t ctx) { return kSpillBase + 0x100000ull * ctx; }

Memory make_image(uint32_t ctx, Random &rng) {
  Memory memory;
  for (unsigned i = 0; i < 64; i++) {
    Record record;
    for (auto &byte : record) byte = uint8_t(rng.next32());
    memory.write(record_address(ctx, i), record);
  }
  return memory;
}

uint32_t word(const Record &record, int i) {
  return uint32_t(record[4 * i]) | (uint32_t(record[4 * i + 1]) << 8) |
         (uint32_t(record[4 * i + 2]) << 16) | (uint32_t(record[4 * i + 3]) << 24);
}

void set_read(AxiMasterPins &in, uint32_t id, uint64_t address, uint32_t ctx) {
  in.arvalid = true;
  in.arid = id;
  in.araddr = address;
  in.arlen = 1;
  in.arsize = 5;
  in.arburst = 1;
  in.arlock = 0;
  in.arcache = 3;
  in.arprot = 2;
  in.arqos = 0;
  in.aruser = ctx;
}

void set_write(AxiMasterPins &in, uint32_t id, uint64_t address, uint32_t ctx) {
  in.awvalid = true;
  in.awid = id;
  in.awaddr = address;
  in.awlen = 1;
  in.awsize = 5;
  in.awburst = 1;
  in.awlock = 0;
  in.awcache = 3;
  in.awprot = 2;
  in.awqos = 0;
  in.awuser = ctx;
}

// Traffic master with its own expectations of every response
struct Master {
  struct ReadOp {
    uint32_t id, ctx;
    uint64_t address;
    uint64_t order;
    int beats = 0;
    uint32_t resp = 0;
  };
  struct WriteOp {
    uint32_t id, ctx;
    uint64_t address;
    uint32_t data[16];
  };

  AxiMem &mem;
  const std::map<uint64_t, Record> &contents;
  Random rng;
  std::deque<ReadOp> pending_reads;     // not yet accepted
  std::vector<ReadOp> open_reads;       // accepted, in accept order
  std::deque<WriteOp> pending_writes;   // address not yet accepted
  std::deque<std::pair<WriteOp, int>> pending_beats;   // data beats to send
  std::vector<WriteOp> open_writes;     // address accepted, awaiting B
  std::map<uint32_t, std::vector<uint64_t>> reads_by_ctx;
  std::vector<std::pair<uint32_t, uint64_t>> finished_reads;   // ctx, address, in finish order
  std::vector<std::pair<uint64_t, uint32_t>> responses;        // address, resp
  uint64_t order = 0;
  uint64_t interleave_seen = 0, out_of_order_seen = 0, write_reorder_seen = 0;
  unsigned errors = 0;
  bool ready_low = false;
  bool w_first = false;   // send W beats ahead of their AW
  uint64_t beats_sent = 0, addresses_sent = 0;

  Master(AxiMem &m, const std::map<uint64_t, Record> &c, uint64_t s) : mem(m), contents(c), rng(s) {}

  void drive(AxiMasterPins &in) {
    in = AxiMasterPins();
    in.rready = !ready_low;
    in.bready = !ready_low;
    if (!pending_reads.empty() && open_reads.size() < 48) {
      const ReadOp &r = pending_reads.front();
      set_read(in, r.id, r.address, r.ctx);
    }
    if (!pending_writes.empty()) {
      const WriteOp &w = pending_writes.front();
      set_write(in, w.id, w.address, w.ctx);
    }
    if (!pending_beats.empty()) {
      if (w_first || beats_sent / 2 < addresses_sent) {
        const auto &b = pending_beats.front();
        in.wvalid = true;
        for (int i = 0; i < 8; i++) in.wdata[i] = b.first.data[8 * b.second + i];
        in.wstrb = 0xFFFFFFFFu;
        in.wlast = b.second == 1;
      }
    }
  }

  void observe(const AxiMasterPins &in, const AxiSlavePins &out) {
    if (in.arvalid && out.arready) {
      ReadOp r = pending_reads.front();
      pending_reads.pop_front();
      r.order = order++;
      open_reads.push_back(r);
      reads_by_ctx[r.ctx].push_back(r.address);
    }
    if (in.awvalid && out.awready) {
      open_writes.push_back(pending_writes.front());
      pending_writes.pop_front();
      addresses_sent++;
    }
    if (in.wvalid && out.wready) {
      pending_beats.pop_front();
      beats_sent++;
    }
    if (out.rvalid && in.rready) read_beat(out);
    if (out.bvalid && in.bready) write_response(out);
  }

  void read_beat(const AxiSlavePins &out) {
    // The beat belongs to the oldest open read of its ID
    size_t index = open_reads.size();
    for (size_t i = 0; i < open_reads.size(); i++) {
      if (open_reads[i].id == out.rid) {
        index = i;
        break;
      }
    }
    if (index == open_reads.size()) {
      check(false, "read response", "R beat for ID " + std::to_string(out.rid) + " with no read open");
      return;
    }
    ReadOp &r = open_reads[index];
    if (r.beats == 0) {
      for (const auto &other : open_reads) {
        if (other.beats == 1) {
          interleave_seen++;
          break;
        }
      }
      r.resp = out.rresp;
    }
    check(out.rresp == r.resp, "read response", "resp changed between beats");
    check(out.rlast == (r.beats == 1), "read rlast");
    if (out.rresp == kRespOkay) {
      auto found = contents.find(r.address);
      bool data_ok = found != contents.end();
      for (int i = 0; data_ok && i < 8; i++) data_ok = out.rdata[i] == word(found->second, 8 * r.beats + i);
      check(data_ok, "read data", "address " + std::to_string(r.address));
    } else {
      errors++;
    }
    r.beats++;
    if (r.beats == 2) {
      if (index != 0) out_of_order_seen++;
      finished_reads.push_back({r.ctx, r.address});
      responses.push_back({r.address, r.resp});
      open_reads.erase(open_reads.begin() + long(index));
    }
  }

  void write_response(const AxiSlavePins &out) {
    size_t index = open_writes.size();
    for (size_t i = 0; i < open_writes.size(); i++) {
      if (open_writes[i].id == out.bid) {
        index = i;
        break;
      }
    }
    if (index == open_writes.size()) {
      check(false, "write response", "B for ID " + std::to_string(out.bid) + " with no write open");
      return;
    }
    if (index != 0) write_reorder_seen++;
    open_writes.erase(open_writes.begin() + long(index));
  }

  bool done() const {
    return pending_reads.empty() && open_reads.empty() && pending_writes.empty() &&
           pending_beats.empty() && open_writes.empty();
  }
};

// One clock of memory and master
void clock(AxiMem &mem, Master &master, bool in_reset = false) {
  AxiSlavePins out;
  AxiMasterPins in;
  mem.drive(out, in_reset);
  master.drive(in);
  if (in_reset) in = AxiMasterPins();
  mem.sample(in, out, in_reset);
  if (!in_reset) master.observe(in, out);
}

bool run_until_done(AxiMem &mem, Master &master, unsigned limit) {
  for (unsigned i = 0; i < limit; i++) {
    if (master.done() && mem.idle()) return true;
    clock(mem, master);
  }
  return master.done() && mem.idle();
}

std::map<uint64_t, Record> load_contexts(AxiMem &mem, unsigned contexts) {
  std::map<uint64_t, Record> contents;
  Random rng(seed * 77 + 5);
  for (uint32_t c = 0; c < contexts; c++) {
    Memory image = make_image(c, rng);
    mem.load(image, 1u << c);
    mem.set_spill_area(c, spill_base(c));
    for (const auto &item : image.records()) contents[item.first] = item.second;
  }
  return contents;
}

// Reads of several IDs: data, order within an ID, reordering between IDs, interleaving
void test_reads() {
  AxiMem mem(seed);
  mem.config.one_read_per_id = false;
  mem.config.check_one_read_per_line = false;
  auto contents = load_contexts(mem, 4);
  Master master(mem, contents, seed + 1);
  Random rng(seed + 2);
  for (int i = 0; i < 3000; i++) {
    Master::ReadOp r;
    r.id = rng.below(8);
    r.ctx = rng.below(4);
    r.address = record_address(r.ctx, rng.below(64));
    master.pending_reads.push_back(r);
  }
  bool finished = run_until_done(mem, master, 200000);
  check(finished, "reads finish", "open " + std::to_string(master.open_reads.size()));
  check(mem.violations.empty(), "reads clean", mem.violations.empty() ? "" : mem.violations[0]);
  check(master.out_of_order_seen > 100, "reads out of order between IDs",
        std::to_string(master.out_of_order_seen));
  check(master.interleave_seen > 100, "read beats interleaved", std::to_string(master.interleave_seen));
  check(mem.stats.interleaved > 0 && mem.stats.out_of_order > 0, "model counts reordering");
  check(mem.stats.ar_stalls > 100, "AR backpressure", std::to_string(mem.stats.ar_stalls));
  check(master.errors == 0, "no errors without injection");
  check(mem.stats.latency_min >= mem.config.read_latency_min &&
            mem.stats.latency_max >= mem.config.read_latency_max / 2,
        "latency spread",
        std::to_string(mem.stats.latency_min) + " to " + std::to_string(mem.stats.latency_max));
}

// Spill writes with W ahead of and behind AW, then read back
void test_writes() {
  for (int mode = 0; mode < 2; mode++) {
    AxiMem mem(seed + 10 + mode);
    auto contents = load_contexts(mem, 2);
    Master master(mem, contents, seed + 11);
    master.w_first = mode == 1;
    Random rng(seed + 12);
    std::map<uint64_t, Record> written;
    for (int i = 0; i < 600; i++) {
      Master::WriteOp w;
      w.ctx = rng.below(2);
      uint32_t slot = rng.below(256);
      uint32_t block = rng.below(32);
      w.id = slot % 32;
      w.address = spill_base(w.ctx) + 2048ull * slot + 64ull * block;
      Record record;
      for (int k = 0; k < 16; k++) {
        w.data[k] = rng.next32();
        for (int b = 0; b < 4; b++) record[4 * k + b] = uint8_t(w.data[k] >> (8 * b));
      }
      written[w.address] = record;
      master.pending_writes.push_back(w);
      master.pending_beats.push_back({w, 0});
      master.pending_beats.push_back({w, 1});
    }
    // Spill writes of one slot may overlap, so the fill checks stay off until every write is done
    bool finished = run_until_done(mem, master, 100000);
    check(finished, "writes finish", "mode " + std::to_string(mode));
    check(mem.violations.empty(), "writes clean", mem.violations.empty() ? "" : mem.violations[0]);
    check(master.write_reorder_seen > 10, "write responses out of order between IDs",
          std::to_string(master.write_reorder_seen));
    check(mem.stats.aw_stalls > 10 && mem.stats.w_stalls > 10, "AW and W backpressure");

    // Read back every block as a fill
    std::map<uint64_t, Record> after = contents;
    for (const auto &item : written) after[item.first] = item.second;
    Master reader(mem, after, seed + 13);
    for (const auto &item : written) {
      Master::ReadOp r;
      uint32_t ctx = item.first >= spill_base(1) ? 1 : 0;
      r.ctx = ctx;
      r.id = 32 + rng.below(8);
      r.address = item.first;
      reader.pending_reads.push_back(r);
    }
    mem.config.one_read_per_id = false;
    check(run_until_done(mem, reader, 100000), "fills finish");
    check(mem.violations.empty(), "fills clean", mem.violations.empty() ? "" : mem.violations[0]);
  }
}

// Error injection by range, at random per context and on the nth read
void test_errors() {
  AxiMem mem(seed + 20);
  mem.config.one_read_per_id = false;
  mem.config.check_one_read_per_line = false;
  auto contents = load_contexts(mem, 4);
  AxiErrorRule rule;
  rule.low = record_address(1, 8);
  rule.high = record_address(1, 12);
  rule.resp = kRespSlvErr;
  rule.ctx_mask = 1u << 1;
  mem.add_error_rule(rule);
  mem.set_random_errors(2, 100, kRespDecErr);
  mem.error_on_read(3, 5, kRespSlvErr);

  Master master(mem, contents, seed + 21);
  Random rng(seed + 22);
  for (int i = 0; i < 4000; i++) {
    Master::ReadOp r;
    r.id = rng.below(16);
    r.ctx = rng.below(4);
    r.address = record_address(r.ctx, rng.below(64));
    master.pending_reads.push_back(r);
  }
  check(run_until_done(mem, master, 300000), "error traffic finishes");
  check(mem.violations.empty(), "error traffic clean", mem.violations.empty() ? "" : mem.violations[0]);

  unsigned by_ctx[4] = {}, wrong_range = 0, wrong_kind = 0;
  for (const auto &e : mem.error_log) {
    by_ctx[e.ctx]++;
    if (e.ctx == 1 && (e.address < rule.low || e.address >= rule.high)) wrong_range++;
    if (e.ctx == 1 && e.resp != kRespSlvErr) wrong_kind++;
    if (e.ctx == 2 && e.resp != kRespDecErr) wrong_kind++;
  }
  unsigned in_range = 0;
  for (const auto &r : master.responses) {
    if (r.first >= rule.low && r.first < rule.high) {
      in_range++;
      check(r.second == kRespSlvErr, "range error returned", std::to_string(r.first));
    }
  }
  check(by_ctx[0] == 0, "context 0 sees no error", std::to_string(by_ctx[0]));
  check(by_ctx[1] == in_range && in_range > 0, "range errors only in range",
        std::to_string(by_ctx[1]) + " of " + std::to_string(in_range));
  check(wrong_range == 0 && wrong_kind == 0, "error kinds and ranges");
  uint64_t ctx2 = mem.stats.reads_by_ctx[2];
  check(by_ctx[2] > ctx2 / 20 && by_ctx[2] < ctx2 / 5, "random errors near 10 percent",
        std::to_string(by_ctx[2]) + " of " + std::to_string(ctx2));
  check(by_ctx[3] == 1, "one-shot error on context 3", std::to_string(by_ctx[3]));
  bool fifth = false;
  for (const auto &e : mem.error_log) {
    if (e.ctx == 3) fifth = e.address == master.reads_by_ctx[3][4];
  }
  check(fifth, "one-shot error hits the fifth read");
  check(master.errors == mem.error_log.size() * 2, "error on both beats");
}

// Reset drops outstanding transactions and nothing comes back
void test_reset() {
  AxiMem mem(seed + 30);
  mem.config.one_read_per_id = false;
  mem.config.read_latency_min = 50;
  mem.config.read_latency_max = 100;
  auto contents = load_contexts(mem, 1);
  Master master(mem, contents, seed + 31);
  for (int i = 0; i < 20; i++) {
    Master::ReadOp r;
    r.id = uint32_t(i);
    r.ctx = 0;
    r.address = record_address(0, unsigned(i));
    master.pending_reads.push_back(r);
  }
  for (int i = 0; i < 40; i++) clock(mem, master);
  check(!mem.idle(), "reads outstanding before reset");
  mem.reset();
  bool quiet = true;
  for (int i = 0; i < 5; i++) {
    AxiSlavePins out;
    mem.drive(out, true);
    quiet = quiet && !out.rvalid && !out.bvalid && !out.arready;
    mem.sample(AxiMasterPins(), out, true);
  }
  master.open_reads.clear();
  master.pending_reads.clear();
  for (int i = 0; i < 300; i++) {
    AxiSlavePins out;
    AxiMasterPins in;
    in.rready = in.bready = true;
    mem.drive(out, false);
    quiet = quiet && !out.rvalid && !out.bvalid;
    mem.sample(in, out, false);
  }
  check(quiet && mem.idle(), "reset forgets outstanding reads");
  check(mem.violations.empty(), "reset clean", mem.violations.empty() ? "" : mem.violations[0]);
}

// Each rule violation is caught with its own message
struct Violation {
  const char *name;
  const char *expect;
  std::function<void(AxiMem &)> run;
};

void one_read(AxiMem &mem, std::function<void(AxiMasterPins &)> edit, bool in_reset = false,
              unsigned cycles = 20) {
  bool sent = false;
  for (unsigned i = 0; i < cycles; i++) {
    AxiSlavePins out;
    AxiMasterPins in;
    in.rready = in.bready = !in_reset;
    mem.drive(out, in_reset);
    if (!sent) {
      set_read(in, 1, record_address(0, 3), 0);
      edit(in);
    }
    mem.sample(in, out, in_reset);
    if (in.arvalid && out.arready) sent = true;
  }
}

void write_block(AxiMem &mem, uint32_t id, uint64_t address, uint32_t ctx,
                 std::function<void(AxiMasterPins &, int)> edit, bool wait_response) {
  int state = 0;   // 0 address, 1 beat 0, 2 beat 1, 3 response
  for (int i = 0; i < 200 && state < 4; i++) {
    AxiSlavePins out;
    AxiMasterPins in;
    in.rready = in.bready = true;
    mem.drive(out, false);
    if (state == 0) set_write(in, id, address, ctx);
    if (state == 1 || state == 2) {
      in.wvalid = true;
      in.wstrb = 0xFFFFFFFFu;
      in.wlast = state == 2;
      for (int k = 0; k < 8; k++) in.wdata[k] = uint32_t(k + 8 * state);
    }
    edit(in, state);
    mem.sample(in, out, false);
    if (state == 0 && in.awvalid && out.awready) state = 1;
    else if ((state == 1 || state == 2) && in.wvalid && out.wready) state = wait_response ? state + 1 : (state == 2 ? 4 : 2);
    else if (state == 3 && out.bvalid) state = 4;
  }
}

void test_violations() {
  const uint64_t spill0 = spill_base(0);
  std::vector<Violation> cases = {
      {"arlen", "ARLEN 3", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arlen = 3; }); }},
      {"arsize", "ARSIZE 4", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arsize = 4; }); }},
      {"arburst", "ARBURST 0", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arburst = 0; }); }},
      {"align", "not 64-byte aligned", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.araddr += 32; }); }},
      {"arcache", "ARCACHE 0", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arcache = 0; }); }},
      {"arprot", "ARPROT 0", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arprot = 0; }); }},
      {"arid", "outside 0 to 39", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.arid = 45; }); }},
      {"isolation", "outside that context", [](AxiMem &m) { one_read(m, [](AxiMasterPins &p) { p.aruser = 1; }); }},
      {"reset valid", "valid asserted during reset", [](AxiMem &m) { one_read(m, [](AxiMasterPins &) {}, true, 3); }},
      {"rready", "RREADY low", [](AxiMem &m) {
         one_read(m, [](AxiMasterPins &p) { p.rready = false; });
       }},
      {"withdraw", "withdrawn", [](AxiMem &m) {
         m.config.ar_ready_pct = 0;
         int n = 0;
         one_read(m, [&n](AxiMasterPins &p) { p.arvalid = (n++ == 0); });
       }},
      {"second read per id", "has a read outstanding", [](AxiMem &m) {
         m.config.read_latency_min = 50;
         m.config.read_latency_max = 50;
         one_read(m, [](AxiMasterPins &) {}, false, 5);
         one_read(m, [](AxiMasterPins &p) { p.araddr += 64; }, false, 5);
       }},
      {"second read per line", "while the first is outstanding", [](AxiMem &m) {
         m.config.read_latency_min = 50;
         m.config.read_latency_max = 50;
         one_read(m, [](AxiMasterPins &) {}, false, 5);
         one_read(m, [](AxiMasterPins &p) { p.arid = 2; }, false, 5);
       }},
      {"cap", "transactions outstanding, cap 1", [](AxiMem &m) {
         m.set_cap(0, 1);
         m.config.read_latency_min = 50;
         m.config.read_latency_max = 50;
         one_read(m, [](AxiMasterPins &) {}, false, 5);
         one_read(m, [](AxiMasterPins &p) { p.arid = 2; p.araddr += 64; }, false, 5);
       }},
      {"wstrb", "WSTRB", [spill0](AxiMem &m) {
         write_block(m, 0, spill0, 0, [](AxiMasterPins &p, int s) { if (s == 1) p.wstrb = 0xFFFF; }, false);
       }},
      {"wlast", "WLAST high on beat 0", [spill0](AxiMem &m) {
         write_block(m, 0, spill0, 0, [](AxiMasterPins &p, int s) { if (s == 1) p.wlast = true; }, false);
       }},
      {"write region", "outside that context's spill area", [](AxiMem &m) {
         write_block(m, 0, record_address(0, 1), 0, [](AxiMasterPins &, int) {}, false);
       }},
      {"awid", "expected the slot modulo 32", [spill0](AxiMem &m) {
         write_block(m, 4, spill0 + 2048 * 3, 0, [](AxiMasterPins &, int) {}, false);
       }},
      {"fill before spill", "never spilled", [spill0](AxiMem &m) {
         one_read(m, [spill0](AxiMasterPins &p) { p.araddr = spill0 + 2048 * 5; p.arid = 32; });
       }},
      {"fill overtakes spill", "spill write of its slot is outstanding", [spill0](AxiMem &m) {
         write_block(m, 5, spill0 + 2048 * 5, 0, [](AxiMasterPins &, int) {}, true);
         m.config.write_latency_min = 100;
         m.config.write_latency_max = 100;
         write_block(m, 5, spill0 + 2048 * 5 + 64, 0, [](AxiMasterPins &, int) {}, false);
         one_read(m, [spill0](AxiMasterPins &p) { p.araddr = spill0 + 2048 * 5; p.arid = 33; });
       }},
  };
  for (const auto &c : cases) {
    AxiMem mem(seed + 40);
    load_contexts(mem, 2);
    c.run(mem);
    bool found = false;
    for (const auto &v : mem.violations) found = found || v.find(c.expect) != std::string::npos;
    check(found, std::string("violation caught: ") + c.name,
          mem.violations.empty() ? "none reported" : mem.violations[0]);
  }

  // And a well-formed read and write report nothing
  AxiMem mem(seed + 41);
  load_contexts(mem, 1);
  one_read(mem, [](AxiMasterPins &) {});
  write_block(mem, 7, spill0 + 2048 * 7, 0, [](AxiMasterPins &, int) {}, true);
  check(mem.violations.empty(), "clean transfers pass", mem.violations.empty() ? "" : mem.violations[0]);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc > 1) seed = strtoull(argv[1], nullptr, 0);
  test_reads();
  test_writes();
  test_errors();
  test_reset();
  test_violations();
  printf("axi-model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
