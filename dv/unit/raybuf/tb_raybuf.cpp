// Unit test of the ray buffer's control field groups
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_ray_buffer.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 256;
constexpr int kMaxReports = 20;

// Fields of the control record and their widths
enum Field { kCtx, kPort, kTag, kFlags, kMask, kSpace, kOffset, kCode, kLeaf, kBlas, kSeq, kNumFields };
constexpr int kWidth[kNumFields] = {4, 2, 32, 8, 8, 1, 32, 4, 3, 42, 8};
const char* const kFieldName[kNumFields] = {"ctx",    "port", "tag",  "flags", "mask", "space",
                                             "offset", "code", "leaf", "blas",  "seq"};

// Groups as a writer sees them: one valid writes every field of the group
enum Group { kOwner, kSpaceGroup, kNext, kLeafGroup, kBlasGroup, kSeqGroup, kNumGroups };
const std::vector<Field> kGroupFields[kNumGroups] = {
    {kCtx, kPort, kTag, kFlags, kMask}, {kSpace}, {kOffset, kCode}, {kLeaf}, {kBlas}, {kSeq}};

// Writers in rising priority, and the groups each one may write
enum Writer { kAdmit, kBoxWb, kPop, kStep, kInst, kCommit, kNumWriters };
const char* const kWriterName[kNumWriters] = {"admission", "box",      "pop",
                                              "leaf step", "instance", "commit"};
constexpr unsigned kWriterGroups[kNumWriters] = {
    1u << kOwner | 1u << kSpaceGroup | 1u << kNext | 1u << kLeafGroup | 1u << kSeqGroup,
    1u << kNext | 1u << kLeafGroup,
    1u << kSpaceGroup | 1u << kNext | 1u << kLeafGroup,
    1u << kLeafGroup,
    1u << kSpaceGroup | 1u << kNext | 1u << kLeafGroup | 1u << kBlasGroup,
    1u << kSeqGroup};

// Readers and the fields each one is given
enum Reader {
  kBoxIssue,
  kLeafIssue,
  kLeafStep,
  kBoxQueue,
  kLeafQueue,
  kSetupWb,
  kFinish,
  kMatch,
  kPark,
  kNumReaders
};
const char* const kReaderName[kNumReaders] = {"box issue", "leaf issue", "leaf step",
                                              "box queue", "leaf queue", "setup writeback",
                                              "finish",    "match",      "park"};
const std::vector<Field> kReaderFields[kNumReaders] = {
    {kCtx, kSpace, kOffset, kBlas},
    {kCtx, kFlags, kMask, kSpace, kOffset, kCode, kLeaf, kBlas},
    {kCtx, kLeaf},
    {kCtx},
    {kCtx},
    {kCtx},
    {kCtx, kPort, kTag, kSeq},
    {kTag, kSeq},
    {kCtx, kFlags, kCode, kLeaf}};

// Position of each writer in a group's write lanes, -1 where it has none
constexpr int kSpaceLane[kNumWriters] = {0, -1, 1, -1, 2, -1};
constexpr int kNextLane[kNumWriters] = {0, 1, 2, -1, 3, -1};
constexpr int kLeafLane[kNumWriters] = {0, 1, 2, 3, 4, -1};
constexpr int kSeqLane[kNumWriters] = {0, -1, -1, -1, -1, 1};

// Position of each reader in a field's read lanes, -1 where it has none
constexpr int kReadLane[kNumFields][kNumReaders] = {
    {0, 1, 2, 3, 4, 5, 6, -1, 7},            // ctx
    {-1, -1, -1, -1, -1, -1, 0, -1, -1},     // port
    {-1, -1, -1, -1, -1, -1, 0, 1, -1},      // tag
    {-1, 0, -1, -1, -1, -1, -1, -1, 1},      // flags
    {-1, 0, -1, -1, -1, -1, -1, -1, -1},     // mask
    {0, 1, -1, -1, -1, -1, -1, -1, -1},      // space
    {0, 1, -1, -1, -1, -1, -1, -1, -1},      // offset
    {-1, 0, -1, -1, -1, -1, -1, -1, 1},      // code
    {-1, 0, 1, -1, -1, -1, -1, -1, 2},       // leaf
    {0, 1, -1, -1, -1, -1, -1, -1, -1},      // blas
    {-1, -1, -1, -1, -1, -1, 0, 1, -1}};     // seq

uint64_t field_mask(Field f) { return kWidth[f] == 64 ? ~0ull : (1ull << kWidth[f]) - 1; }

// Bit access on Verilator ports of any width
template <typename T>
void put(T& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const T bit = static_cast<T>(1) << (lsb + i);
    signal = static_cast<T>(((value >> i) & 1) ? (signal | bit) : (signal & ~bit));
  }
}

template <std::size_t N>
void put(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((value >> i) & 1) {
      signal[bit / 32] |= 1u << (bit % 32);
    } else {
      signal[bit / 32] &= ~(1u << (bit % 32));
    }
  }
}

template <typename T>
uint64_t get(const T& signal, int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & (width == 64 ? ~0ull : (1ull << width) - 1);
}

template <std::size_t N>
uint64_t get(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

struct Write {
  bool valid = false;
  int slot = 0;
  unsigned groups = 0;
  uint64_t value[kNumFields] = {};
};

// Reference model of the control record, from the documented lane rules
struct Record {
  uint64_t value[kNumFields] = {};
  bool known[kNumFields] = {};
};

class Model {
 public:
  Record slot[kSlots];

  void reset() {
    for (auto& r : slot) {
      for (int f = 0; f < kNumFields; f++) r.known[f] = false;
      r.value[kSpace] = 0;
      r.known[kSpace] = true;
      r.value[kSeq] = 0;
      r.known[kSeq] = true;
    }
  }

  // A later writer wins a field, and the sequence advances once per slot
  void apply(const Write (&writes)[kNumWriters]) {
    bool advance[kSlots] = {};
    for (int w = 0; w < kNumWriters; w++) {
      const Write& wr = writes[w];
      if (!wr.valid) continue;
      for (int g = 0; g < kNumGroups; g++) {
        if (!(wr.groups >> g & 1)) continue;
        if (g == kSeqGroup) {
          advance[wr.slot] = true;
          continue;
        }
        for (Field f : kGroupFields[g]) {
          slot[wr.slot].value[f] = wr.value[f] & field_mask(f);
          slot[wr.slot].known[f] = true;
        }
      }
    }
    for (int s = 0; s < kSlots; s++) {
      if (advance[s]) slot[s].value[kSeq] = (slot[s].value[kSeq] + 1) & field_mask(kSeq);
    }
  }
};

class Bench {
 public:
  explicit Bench(int seed) : rng_(seed), seed_(seed) {
    top_ = std::make_unique<Vjrt_ray_buffer>();
    idle_record_ports();
  }
  ~Bench() { top_->final(); }

  int passed = 0;
  int failed = 0;
  long read_checks = 0;
  long field_wins = 0;  // fields written by two writers on one slot in one cycle
  long seq_merges = 0;  // slots advanced by both sequence lanes in one cycle
  long busy_cycles = 0;  // cycles with every write and read lane busy
  Model model;
  std::mt19937 rng_;

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (failed <= kMaxReports) {
      std::printf("raybuf: FAIL seed %d cycle %ld: %s\n", seed_, cycle_, what.c_str());
    }
  }

  uint64_t random_bits(int width) {
    const uint64_t value = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    return width == 64 ? value : value & ((1ull << width) - 1);
  }

  int random_slot() { return static_cast<int>(rng_() % kSlots); }

  Write random_write(Writer w, int slot, unsigned groups) {
    Write wr;
    wr.valid = true;
    wr.slot = slot;
    wr.groups = groups & kWriterGroups[w];
    for (int f = 0; f < kNumFields; f++) wr.value[f] = random_bits(kWidth[f]);
    return wr;
  }

  void reset(int cycles) {
    Write none[kNumWriters];
    int reads[kNumReaders] = {};
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) cycle(none, reads, false);
    top_->rst_n = 1;
    model.reset();
  }

  // One clock: drive the lanes, compare every read with the model before the
  // edge, then let the writes land in both
  void cycle(const Write (&writes)[kNumWriters], const int (&reads)[kNumReaders], bool compare) {
    drive(writes, reads);
    top_->clk = 0;
    top_->eval();
    if (compare) compare_reads(reads);
    top_->clk = 1;
    top_->eval();
    if (top_->rst_n) model.apply(writes);
    count_meetings(writes);
    cycle_++;
  }

  // One clock with only the HIT record port driven. Returns what the port
  // shows after the edge.
  struct HitPort {
    bool commit = false, init = false, leaf = false, finish = false;
    int commit_slot = 0, init_slot = 0, leaf_slot = 0, finish_slot = 0;
    uint32_t commit_data[8] = {}, init_data[8] = {};
  };
  struct HitOut {
    bool init_ready, leaf_valid, finish_valid;
    uint32_t data[8], finish_data[8];
  };
  HitOut hit_cycle(const HitPort& in) {
    top_->s_hit_commit_valid = in.commit;
    top_->s_hit_commit_slot = in.commit_slot;
    top_->s_hit_init_valid = in.init;
    top_->s_hit_init_slot = in.init_slot;
    top_->s_hit_leaf_valid = in.leaf;
    top_->s_hit_leaf_slot = in.leaf_slot;
    top_->s_hit_finish_valid = in.finish;
    top_->s_hit_finish_slot = in.finish_slot;
    for (int w = 0; w < 8; w++) {
      top_->s_hit_commit_data[w] = in.commit_data[w];
      top_->s_hit_init_data[w] = in.init_data[w];
    }
    HitOut out;
    top_->clk = 0;
    top_->eval();
    out.init_ready = top_->s_hit_init_ready;
    Write none[kNumWriters];
    int reads[kNumReaders] = {};
    cycle(none, reads, false);
    out.leaf_valid = top_->m_hit_leaf_valid;
    out.finish_valid = top_->m_hit_finish_valid;
    for (int w = 0; w < 8; w++) out.data[w] = top_->m_hit_data[w];
    for (int w = 0; w < 8; w++) out.finish_data[w] = top_->m_hit_finish_data[w];
    top_->s_hit_commit_valid = 0;
    top_->s_hit_init_valid = 0;
    top_->s_hit_leaf_valid = 0;
    top_->s_hit_finish_valid = 0;
    return out;
  }

  // One clock on the CAND ports: a write or a resume read on the one-port array and
  // a job read on its copy. Returns both read words after the edge.
  void cand_cycle(bool write, bool read, int slot, const uint32_t (&wdata)[8], bool job, int job_slot,
                  uint32_t (&rdata)[8], uint32_t (&job_rdata)[8]) {
    top_->s_cand_valid = write || read;
    top_->s_cand_write = write;
    top_->s_cand_slot = slot;
    for (int w = 0; w < 8; w++) top_->s_cand_wdata[w] = wdata[w];
    top_->s_cand_job_valid = job;
    top_->s_cand_job_slot = job_slot;
    Write none[kNumWriters];
    int reads[kNumReaders] = {};
    cycle(none, reads, false);
    for (int w = 0; w < 8; w++) rdata[w] = top_->m_cand_rdata[w];
    for (int w = 0; w < 8; w++) job_rdata[w] = top_->m_cand_job_rdata[w];
    top_->s_cand_valid = 0;
    top_->s_cand_write = 0;
    top_->s_cand_job_valid = 0;
  }

  // Read every field of every slot through the readers, nine slots per cycle
  void sweep() {
    Write none[kNumWriters];
    for (int base = 0; base < kSlots; base += kNumReaders) {
      int reads[kNumReaders];
      for (int r = 0; r < kNumReaders; r++) reads[r] = (base + r) % kSlots;
      cycle(none, reads, true);
      for (int r = 0; r < kNumReaders; r++) reads[r] = (base + (r + 1) % kNumReaders) % kSlots;
      cycle(none, reads, true);
    }
  }

  long cycle_count() const { return cycle_; }

 private:
  std::unique_ptr<Vjrt_ray_buffer> top_;
  int seed_;
  long cycle_ = 0;

  void idle_record_ports() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->s_req_wr_valid = 0;
    top_->s_req_setup_valid = 0;
    top_->s_req_xform_valid = 0;
    top_->s_box_wr_valid = 0;
    top_->s_box_rd_valid = 0;
    top_->s_tri_wr_valid = 0;
    top_->s_tri_rd_valid = 0;
    top_->s_hit_commit_valid = 0;
    top_->s_hit_init_valid = 0;
    top_->s_hit_leaf_valid = 0;
    top_->s_hit_finish_valid = 0;
    top_->s_cand_valid = 0;
    top_->s_cand_job_valid = 0;
    top_->s_cand_write = 0;
    top_->s_cull_init_valid = 0;
    top_->s_cull_wr_valid = 0;
  }

  // Split each writer's lane into the group lanes, as the top level does
  void drive(const Write (&writes)[kNumWriters], const int (&reads)[kNumReaders]) {
    const Write& admit = writes[kAdmit];
    top_->s_owner_wr_valid = admit.valid && (admit.groups >> kOwner & 1);
    top_->s_owner_wr_slot = admit.slot;
    top_->s_owner_wr_ctx = admit.value[kCtx] & field_mask(kCtx);
    top_->s_owner_wr_port = admit.value[kPort] & field_mask(kPort);
    top_->s_owner_wr_tag = admit.value[kTag] & field_mask(kTag);
    top_->s_owner_wr_flags = admit.value[kFlags] & field_mask(kFlags);
    top_->s_owner_wr_mask = admit.value[kMask] & field_mask(kMask);

    const Write& inst = writes[kInst];
    top_->s_blas_wr_valid = inst.valid && (inst.groups >> kBlasGroup & 1);
    top_->s_blas_wr_slot = inst.slot;
    top_->s_blas_wr_data = inst.value[kBlas] & field_mask(kBlas);

    top_->s_space_wr_valid = 0;
    top_->s_next_wr_valid = 0;
    top_->s_leaf_wr_valid = 0;
    top_->s_seq_wr_valid = 0;
    for (int w = 0; w < kNumWriters; w++) {
      const Write& wr = writes[w];
      const bool on = wr.valid;
      if (kSpaceLane[w] >= 0) {
        const int lane = kSpaceLane[w];
        put(top_->s_space_wr_valid, lane, 1, on && (wr.groups >> kSpaceGroup & 1));
        put(top_->s_space_wr_slot, 8 * lane, 8, wr.slot);
        put(top_->s_space_wr_data, lane, 1, wr.value[kSpace]);
      }
      if (kNextLane[w] >= 0) {
        const int lane = kNextLane[w];
        put(top_->s_next_wr_valid, lane, 1, on && (wr.groups >> kNext & 1));
        put(top_->s_next_wr_slot, 8 * lane, 8, wr.slot);
        put(top_->s_next_wr_offset, 32 * lane, 32, wr.value[kOffset]);
        put(top_->s_next_wr_code, 4 * lane, 4, wr.value[kCode]);
      }
      if (kLeafLane[w] >= 0) {
        const int lane = kLeafLane[w];
        put(top_->s_leaf_wr_valid, lane, 1, on && (wr.groups >> kLeafGroup & 1));
        put(top_->s_leaf_wr_slot, 8 * lane, 8, wr.slot);
        put(top_->s_leaf_wr_data, 3 * lane, 3, wr.value[kLeaf]);
      }
      if (kSeqLane[w] >= 0) {
        const int lane = kSeqLane[w];
        put(top_->s_seq_wr_valid, lane, 1, on && (wr.groups >> kSeqGroup & 1));
        put(top_->s_seq_wr_slot, 8 * lane, 8, wr.slot);
      }
    }

    for (int r = 0; r < kNumReaders; r++) {
      for (int f = 0; f < kNumFields; f++) {
        const int lane = kReadLane[f][r];
        if (lane < 0) continue;
        switch (f) {
          case kCtx: put(top_->s_ctx_rd_slot, 8 * lane, 8, reads[r]); break;
          case kPort: put(top_->s_port_rd_slot, 8 * lane, 8, reads[r]); break;
          case kTag: put(top_->s_tag_rd_slot, 8 * lane, 8, reads[r]); break;
          case kFlags: put(top_->s_flags_rd_slot, 8 * lane, 8, reads[r]); break;
          case kMask: put(top_->s_mask_rd_slot, 8 * lane, 8, reads[r]); break;
          case kSpace: put(top_->s_space_rd_slot, 8 * lane, 8, reads[r]); break;
          case kOffset: put(top_->s_offset_rd_slot, 8 * lane, 8, reads[r]); break;
          case kCode: put(top_->s_code_rd_slot, 8 * lane, 8, reads[r]); break;
          case kLeaf: put(top_->s_leaf_rd_slot, 8 * lane, 8, reads[r]); break;
          case kBlas: put(top_->s_blas_rd_slot, 8 * lane, 8, reads[r]); break;
          default: put(top_->s_seq_rd_slot, 8 * lane, 8, reads[r]); break;
        }
      }
    }
  }

  uint64_t read_field(Field f, int lane) {
    const int w = kWidth[f];
    switch (f) {
      case kCtx: return get(top_->m_ctx_rd_data, w * lane, w);
      case kPort: return get(top_->m_port_rd_data, w * lane, w);
      case kTag: return get(top_->m_tag_rd_data, w * lane, w);
      case kFlags: return get(top_->m_flags_rd_data, w * lane, w);
      case kMask: return get(top_->m_mask_rd_data, w * lane, w);
      case kSpace: return get(top_->m_space_rd_data, w * lane, w);
      case kOffset: return get(top_->m_offset_rd_data, w * lane, w);
      case kCode: return get(top_->m_code_rd_data, w * lane, w);
      case kLeaf: return get(top_->m_leaf_rd_data, w * lane, w);
      case kBlas: return get(top_->m_blas_rd_data, w * lane, w);
      default: return get(top_->m_seq_rd_data, w * lane, w);
    }
  }

  void compare_reads(const int (&reads)[kNumReaders]) {
    for (int r = 0; r < kNumReaders; r++) {
      const Record& expect = model.slot[reads[r]];
      for (Field f : kReaderFields[r]) {
        if (!expect.known[f]) continue;
        const uint64_t got = read_field(f, kReadLane[f][r]);
        read_checks++;
        if (got == expect.value[f]) {
          passed++;
          continue;
        }
        char text[160];
        std::snprintf(text, sizeof text, "%s read of slot %d field %s gave %llx, expected %llx",
                      kReaderName[r], reads[r], kFieldName[f],
                      static_cast<unsigned long long>(got),
                      static_cast<unsigned long long>(expect.value[f]));
        check(false, text);
      }
    }
  }

  void count_meetings(const Write (&writes)[kNumWriters]) {
    for (int a = 0; a < kNumWriters; a++) {
      for (int b = a + 1; b < kNumWriters; b++) {
        if (!writes[a].valid || !writes[b].valid || writes[a].slot != writes[b].slot) continue;
        const unsigned shared = writes[a].groups & writes[b].groups;
        if (shared & ~(1u << kSeqGroup)) field_wins++;
        if (shared & (1u << kSeqGroup)) seq_merges++;
      }
    }
  }
};

// Every slot gets known contents through the admission and instance lanes
void preload(Bench& b) {
  int reads[kNumReaders] = {};
  for (int s = 0; s < kSlots; s++) {
    Write writes[kNumWriters];
    writes[kAdmit] = b.random_write(kAdmit, s, ~0u);
    writes[kInst] = b.random_write(kInst, (s + kSlots / 2) % kSlots, 1u << kBlasGroup);
    b.cycle(writes, reads, false);
  }
  b.sweep();
}

// Every write lane and every read lane busy, all on different slots, then the
// written slots read back in the next cycle
void test_all_lanes(Bench& b, int rounds) {
  std::vector<int> order(kSlots);
  for (int s = 0; s < kSlots; s++) order[s] = s;
  for (int i = 0; i < rounds; i++) {
    std::shuffle(order.begin(), order.end(), b.rng_);
    Write writes[kNumWriters];
    int reads[kNumReaders];
    for (int w = 0; w < kNumWriters; w++) writes[w] = b.random_write(Writer(w), order[w], ~0u);
    for (int r = 0; r < kNumReaders; r++) reads[r] = order[kNumWriters + r];
    b.cycle(writes, reads, true);
    b.busy_cycles++;

    Write none[kNumWriters];
    for (int r = 0; r < kNumReaders; r++) reads[r] = order[(r + i) % kNumWriters];
    b.cycle(none, reads, true);
  }
}

// Two writers on one slot in one cycle, for every pair, with the other lanes
// busy elsewhere. A read of the slot in the same cycle sees the old record.
void test_same_slot(Bench& b) {
  for (int first = 0; first < kNumWriters; first++) {
    for (int second = first + 1; second < kNumWriters; second++) {
      for (int round = 0; round < 8; round++) {
        std::vector<int> order(kSlots);
        for (int s = 0; s < kSlots; s++) order[s] = s;
        std::shuffle(order.begin(), order.end(), b.rng_);
        const int shared = order[0];
        Write writes[kNumWriters];
        for (int w = 0; w < kNumWriters; w++) {
          const bool pair = w == first || w == second;
          const unsigned groups = round < 4 ? ~0u : static_cast<unsigned>(b.rng_());
          writes[w] = b.random_write(Writer(w), pair ? shared : order[1 + w], groups);
        }
        int reads[kNumReaders];
        for (int r = 0; r < kNumReaders; r++) reads[r] = shared;
        b.cycle(writes, reads, true);
        b.busy_cycles++;

        Write none[kNumWriters];
        b.cycle(none, reads, true);
      }
    }
  }

  // All six writers on one slot
  for (int round = 0; round < 16; round++) {
    const int shared = b.random_slot();
    Write writes[kNumWriters];
    for (int w = 0; w < kNumWriters; w++) writes[w] = b.random_write(Writer(w), shared, ~0u);
    int reads[kNumReaders];
    for (int r = 0; r < kNumReaders; r++) reads[r] = shared;
    b.cycle(writes, reads, true);
    Write none[kNumWriters];
    b.cycle(none, reads, true);
  }
}

// Random lanes, half of them on a few hot slots so that writers meet often
void test_random(Bench& b, int cycles) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int i = 0; i < cycles; i++) {
    Write writes[kNumWriters];
    for (int w = 0; w < kNumWriters; w++) {
      if (unit(b.rng_) < 0.3) continue;
      const int slot = unit(b.rng_) < 0.5 ? static_cast<int>(b.rng_() % 4) : b.random_slot();
      const unsigned groups = unit(b.rng_) < 0.5 ? ~0u : static_cast<unsigned>(b.rng_());
      writes[w] = b.random_write(Writer(w), slot, groups);
    }
    int reads[kNumReaders];
    for (int r = 0; r < kNumReaders; r++) {
      reads[r] = unit(b.rng_) < 0.5 ? static_cast<int>(b.rng_() % 4) : b.random_slot();
    }
    b.cycle(writes, reads, true);
  }
}

// Reset in mid-traffic clears space and the park sequence of every slot, and
// a write in the first cycle after reset lands
void test_reset(Bench& b) {
  test_random(b, 500);
  b.reset(3);
  b.sweep();
  const int slot = b.random_slot();
  Write writes[kNumWriters];
  int reads[kNumReaders];
  for (int r = 0; r < kNumReaders; r++) reads[r] = slot;
  writes[kAdmit] = b.random_write(kAdmit, slot, ~0u);
  writes[kInst] = b.random_write(kInst, (slot + 1) % kSlots, ~0u);
  b.cycle(writes, reads, true);
  Write none[kNumWriters];
  b.cycle(none, reads, true);
  preload(b);
}

// HIT record: commit and setup writes, then leaf and finish reads, each read
// shown one cycle later with its own valid. Commit is never refused and holds
// off setup's write. The finish lane reads its own copy, so a leaf read and a
// finish read of different slots both return in the same cycle.
void test_hit_record(Bench& b) {
  std::vector<std::vector<uint32_t>> written(kSlots);
  for (int i = 0; i < 32; i++) {
    Bench::HitPort in;
    const int slot = i < 16 ? i : 64 + i;
    std::vector<uint32_t> data(8);
    for (auto& word : data) word = static_cast<uint32_t>(b.rng_());
    if (i < 16) {
      in.commit = true;
      in.commit_slot = slot;
      std::copy(data.begin(), data.end(), in.commit_data);
    } else {
      in.init = true;
      in.init_slot = slot;
      std::copy(data.begin(), data.end(), in.init_data);
    }
    const Bench::HitOut out = b.hit_cycle(in);
    b.check(i < 16 || out.init_ready, "HIT setup write refused with no commit write");
    b.check(!out.leaf_valid && !out.finish_valid, "HIT read valid after a write-only cycle");
    written[slot] = data;
  }

  // A commit write in the same cycle holds off setup's write
  Bench::HitPort both;
  both.commit = true;
  both.commit_slot = 200;
  both.init = true;
  both.init_slot = 201;
  b.check(!b.hit_cycle(both).init_ready, "HIT setup write ready beside a commit write");

  for (int slot = 0; slot < kSlots; slot++) {
    if (written[slot].empty()) continue;
    const bool by_leaf = slot % 2 == 0;
    Bench::HitPort in;
    in.leaf = by_leaf;
    in.finish = !by_leaf;
    in.leaf_slot = in.finish_slot = slot;
    const Bench::HitOut out = b.hit_cycle(in);
    const std::string who = std::string(by_leaf ? "leaf" : "finish") + " read of HIT slot " +
                            std::to_string(slot);
    b.check(out.leaf_valid == by_leaf && out.finish_valid == !by_leaf, who + " shown with the wrong valid");
    const uint32_t* data = by_leaf ? out.data : out.finish_data;
    b.check(std::equal(written[slot].begin(), written[slot].end(), data), who + " returned other data");
  }

  // Leaf and finish reads in one cycle, on different slots and then on one slot
  for (int same = 0; same < 2; same++) {
    Bench::HitPort reads;
    reads.leaf = true;
    reads.leaf_slot = 3;
    reads.finish = true;
    reads.finish_slot = same ? 3 : 80;
    const Bench::HitOut out = b.hit_cycle(reads);
    b.check(out.leaf_valid && out.finish_valid, "HIT leaf and finish reads not shown together");
    b.check(std::equal(written[3].begin(), written[3].end(), out.data), "HIT leaf read beside a finish read");
    b.check(std::equal(written[reads.finish_slot].begin(), written[reads.finish_slot].end(), out.finish_data),
            "HIT finish read beside a leaf read");
  }
  Bench::HitOut out = b.hit_cycle(Bench::HitPort());
  b.check(!out.leaf_valid && !out.finish_valid, "HIT read valid in an idle cycle");
}

// CAND: every write reaches the job copy, and a job read returns in the same
// cycle as a write or a resume read of another slot
void test_cand_record(Bench& b) {
  std::vector<std::vector<uint32_t>> written(kSlots);
  uint32_t data[8], rdata[8], job_rdata[8];
  for (int slot = 0; slot < kSlots; slot += 7) {
    for (auto& word : data) word = static_cast<uint32_t>(b.rng_());
    b.cand_cycle(true, false, slot, data, false, 0, rdata, job_rdata);
    written[slot].assign(data, data + 8);
  }
  for (int slot = 0; slot < kSlots; slot += 7) {
    const int other = (slot + 7) % kSlots - (slot + 7) % kSlots % 7;
    const bool write = slot % 2 == 0;
    for (auto& word : data) word = static_cast<uint32_t>(b.rng_());
    b.cand_cycle(write, !write, other, data, true, slot, rdata, job_rdata);
    const std::string who = "CAND job read of slot " + std::to_string(slot);
    b.check(std::equal(written[slot].begin(), written[slot].end(), job_rdata),
            who + (write ? " beside a write" : " beside a resume read") + " returned other data");
    if (!write) {
      b.check(std::equal(written[other].begin(), written[other].end(), rdata),
              "CAND resume read of slot " + std::to_string(other) + " beside a job read returned other data");
    }
    if (write) written[other].assign(data, data + 8);
  }
}

bool stop_on_failure(const Bench& b) {
  const bool asserted = Verilated::threadContextp()->gotError();
  if (b.failed == 0 && !asserted) return false;
  std::printf("raybuf: %d passed, %d failed\n", b.passed, b.failed + (asserted ? 1 : 0));
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // A failing assertion is reported and counted rather than stopping the run
  Verilated::fatalOnError(false);
  int seed = 1;
  int count = 20000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::atoi(argv[i] + 6);
    if (std::strncmp(argv[i], "+count=", 7) == 0) count = std::atoi(argv[i] + 7);
  }
  Bench b(seed);
  b.reset(5);
  b.sweep();
  if (stop_on_failure(b)) return 1;
  preload(b);
  if (stop_on_failure(b)) return 1;
  test_all_lanes(b, 500);
  if (stop_on_failure(b)) return 1;
  test_same_slot(b);
  if (stop_on_failure(b)) return 1;
  test_random(b, count);
  if (stop_on_failure(b)) return 1;
  test_reset(b);
  if (stop_on_failure(b)) return 1;
  test_random(b, count / 4);
  if (stop_on_failure(b)) return 1;
  test_hit_record(b);
  if (stop_on_failure(b)) return 1;
  test_cand_record(b);
  if (stop_on_failure(b)) return 1;

  b.check(b.field_wins > 0, "no two writers met on one field of a slot");
  b.check(b.seq_merges > 0, "the two sequence lanes never met on a slot");
  b.check(!Verilated::threadContextp()->gotError(), "an assertion of a bound checker failed");
  std::printf("raybuf: seed %d, %ld cycles, %ld field reads, %ld cycles with every lane busy, "
              "%ld shared-field writes, %ld merged sequence steps\n",
              seed, b.cycle_count(), b.read_checks, b.busy_cycles, b.field_wins, b.seq_merges);
  std::printf("raybuf: %d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
