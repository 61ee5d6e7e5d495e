// Transaction-level reference model: one ray in, its results out
#ifndef JRT_MODEL_H
#define JRT_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jrt_kernels.h"

namespace jrt {

enum Status : uint32_t {
  kHit = 0,
  kMiss = 1,
  kAnyHit = 2,
  kRetry = 3,
  kRejected = 4,
  kInvalid = 5,
  kMemError = 6,
  kStackOverflow = 7,
  kBvhError = 8,
  kAborted = 9,
};

const char *status_name(uint32_t status);

using Record = std::array<uint8_t, 64>;

// Sparse memory of 64-byte records keyed by their aligned address
class Memory {
 public:
  void write(uint64_t address, const Record &record) { records_[address] = record; }
  bool contains(uint64_t address) const { return records_.count(address) != 0; }
  // False for an address that holds no record
  bool read(uint64_t address, Record &record) const;
  const std::map<uint64_t, Record> &records() const { return records_; }

  // Text image: one line per record, "address hex-bytes"
  bool save(const std::string &path) const;
  bool load(const std::string &path);

 private:
  std::map<uint64_t, Record> records_;
};

struct ContextConfig {
  uint64_t root = 0;
  uint64_t spill_base = 0;
  uint32_t state = 1;   // STATE code, RUNNING by default
};

// Both request beats as eight 32-bit words each, word 0 at bits 31:0
struct RayRequest {
  uint32_t beat0[8] = {};
  uint32_t beat1[8] = {};

  static RayRequest make(const uint32_t org[3], const uint32_t dir[3], uint32_t tmin,
                         uint32_t tmax, uint32_t tag, uint32_t context, uint32_t flags,
                         uint32_t mask);
  uint32_t org(int i) const { return beat0[i]; }
  uint32_t dir(int i) const { return beat0[3 + i]; }
  uint32_t tmin() const { return beat0[6]; }
  uint32_t tmax() const { return beat0[7]; }
  uint32_t tag() const { return beat1[0]; }
  uint32_t context() const { return beat1[1] & 0xF; }
  uint32_t flags() const { return (beat1[1] >> 8) & 0xFF; }
  uint32_t mask() const { return (beat1[1] >> 16) & 0xFF; }
};

// A result record; slot and sequence are only known to the design
struct ResultRecord {
  uint32_t status = kMiss;
  uint32_t tag = 0;
  uint32_t context = 0;
  bool front = false;
  uint32_t slot = 0;
  uint32_t sequence = 0;
  uint32_t t = 0, u = 0, v = 0;
  uint32_t primitive = 0;
  uint32_t instance = 0;

  // Beats as four 32-bit words each, word 0 at bits 31:0
  void encode(uint32_t beat0[4], uint32_t beat1[4]) const;
  static ResultRecord decode(const uint32_t beat0[4], const uint32_t beat1[4]);
  bool operator==(const ResultRecord &other) const;
  std::string text() const;
};

// Decision on the index-th ANYHIT record of the ray: 0 ignore, 1 accept,
// 2 accept and terminate
using DecisionFn = std::function<uint32_t(const ResultRecord &record, unsigned index)>;

// One block written to the spill area: its index and its eight stack entries
// as they sit in memory, entry i at byte 8i
struct SpillBlock {
  unsigned block = 0;
  uint64_t entries[8] = {};
};

struct Prediction {
  ResultRecord final;
  std::vector<ResultRecord> anyhits;
  std::vector<uint64_t> reads;   // record addresses in the order the ray needs them
  unsigned box_steps = 0;
  unsigned triangle_tests = 0;
  unsigned instance_entries = 0;
  unsigned max_depth = 0;
  std::vector<SpillBlock> spills;   // in the order the ray stages them
  unsigned fills = 0;

  // Final statuses allowed for this ray once its context is in ERROR
  std::set<uint32_t> allowed_after_error() const;
  bool allows_after_error(const ResultRecord &got) const;
};

struct ModelOptions {
  // A read of an address with no record finishes the ray with MEM_ERROR
  bool unmapped_is_error = true;
  // Record addresses whose reads answer with an error
  std::set<uint64_t> error_addresses;
  // Step-by-step text trace to stdout
  bool trace = false;
};

class Model {
 public:
  explicit Model(const Memory &memory, ModelOptions options = ModelOptions())
      : memory_(memory), options_(options) {}

  Prediction predict(const ContextConfig &context, const RayRequest &ray,
                     const DecisionFn &decide = DecisionFn()) const;

  // The request checks of the specification's Ray validity section
  static bool ray_valid(const RayRequest &ray);

  ModelOptions &options() { return options_; }

 private:
  const Memory &memory_;
  ModelOptions options_;
};

// Stack depth at which a further push finishes the ray (8 on chip, 32 blocks)
constexpr unsigned kStackCapacity = 8 + 32 * 8;

}  // namespace jrt

#endif
