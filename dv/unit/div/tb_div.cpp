// Testbench for the divider pool

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjrt_div_pool.h"
#include "verilated.h"

namespace {

constexpr int kEngines = 6;
constexpr int kSteps = 6;
constexpr int kLatency = 8;
constexpr int kTagCount = 1 << 12;
constexpr int kMaxFailPrints = 20;
constexpr uint64_t kWatchdogCycles = 4096;

const char* const kClassNames[] = {"directed", "uniform", "close-exponent", "subnormal",
                                   "near-overflow", "near-underflow"};

struct Vector {
  uint32_t a;
  uint32_t b;
  uint32_t q;
  int kind;
};

struct Pending {
  Vector vector;
  uint64_t issue_cycle;
};

// Thrown to end the run once a bound-checker assertion has failed
struct AssertionStop {};

// Thrown when requests wait and nothing moves for kWatchdogCycles
struct WatchdogStop {};

struct Requester {
  const char* name;
  bool valid = false;
  Vector vector{};
  uint32_t tag = 0;
  double gap = 0.0;
  std::map<uint32_t, Pending> outstanding;
  uint64_t accepted = 0;
};

class Bench {
 public:
  Bench(Vjrt_div_pool* top, uint64_t seed, std::vector<Vector> vectors, VerilatedContext* context)
      : top_(top), context_(context), seed_(seed), rng_(seed), vectors_(std::move(vectors)) {
    requesters_[0].name = "setup";
    requesters_[1].name = "commit";
  }

  int Run();

 private:
  void Fail(const char* what) {
    ++failed_;
    if (failed_ <= kMaxFailPrints) std::printf("FAIL seed=%" PRIu64 " cycle=%" PRIu64 ": %s\n", seed_, cycle_, what);
  }
  void Check(bool ok, const char* what) {
    if (ok) {
      ++passed_;
    } else {
      Fail(what);
    }
  }

  bool Chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  bool NextVector(Vector* vector) {
    if (next_ >= vectors_.size()) return false;
    *vector = vectors_[next_++];
    return true;
  }

  uint32_t FreeTag(const Requester& requester) {
    for (;;) {
      uint32_t tag = static_cast<uint32_t>(rng_() % kTagCount);
      if (!requester.outstanding.count(tag)) return tag;
    }
  }

  void Refill(Requester* requester, bool saturate) {
    if (requester->valid || stop_feeding_) return;
    if (!saturate && Chance(requester->gap)) return;
    Vector vector;
    if (!NextVector(&vector)) return;
    requester->vector = vector;
    requester->tag = FreeTag(*requester);
    requester->valid = true;
  }

  void Drive() {
    top_->s_setup_valid = requesters_[0].valid;
    top_->s_setup_a = requesters_[0].vector.a;
    top_->s_setup_b = requesters_[0].vector.b;
    top_->s_setup_tag = requesters_[0].tag;
    top_->s_commit_valid = requesters_[1].valid;
    top_->s_commit_a = requesters_[1].vector.a;
    top_->s_commit_b = requesters_[1].vector.b;
    top_->s_commit_tag = requesters_[1].tag;
  }

  void TakeResult(int index, bool valid, uint32_t q, uint32_t tag);
  // One clock cycle. Returns the number of requests accepted in it.
  int Cycle(bool saturate);
  void ResetCycles(int cycles, bool check_quiet);
  void Traffic(uint64_t cycles);
  void Drain();
  void Saturation();
  void ResetUnderTraffic();

  Vjrt_div_pool* top_;
  VerilatedContext* context_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  std::vector<Vector> vectors_;
  size_t next_ = 0;
  Requester requesters_[2];
  uint64_t cycle_ = 0;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  uint64_t busy_sum_ = 0;
  bool stop_feeding_ = false;
  bool latency_seen_ = false;
  uint64_t latency_ = 0;
  uint64_t progress_cycle_ = 0;
};

void Bench::TakeResult(int index, bool valid, uint32_t q, uint32_t tag) {
  if (!valid) return;
  Requester& requester = requesters_[index];
  auto found = requester.outstanding.find(tag);
  if (found == requester.outstanding.end()) {
    char text[160];
    std::snprintf(text, sizeof text, "%s result with tag %03x that is not outstanding (q=%08x)", requester.name,
                  tag, q);
    Fail(text);
    return;
  }
  progress_cycle_ = cycle_;
  const Pending& pending = found->second;
  uint64_t latency = cycle_ - pending.issue_cycle;
  if (!latency_seen_) {
    latency_seen_ = true;
    latency_ = latency;
  }
  if (q != pending.vector.q || latency != kLatency) {
    char text[240];
    std::snprintf(text, sizeof text,
                  "%s tag=%03x class=%s a=%08x b=%08x expected=%08x got=%08x latency=%" PRIu64, requester.name, tag,
                  kClassNames[pending.vector.kind], pending.vector.a, pending.vector.b, pending.vector.q, q, latency);
    Fail(text);
  } else {
    ++passed_;
  }
  requester.outstanding.erase(found);
}

int Bench::Cycle(bool saturate) {
  Refill(&requesters_[0], saturate);
  Refill(&requesters_[1], saturate);
  Drive();
  top_->clk = 0;
  top_->eval();

  // Sample the cycle before the rising edge
  bool setup_fire = top_->s_setup_valid && top_->s_setup_ready;
  bool commit_fire = top_->s_commit_valid && top_->s_commit_ready;
  if (top_->m_setup_valid && top_->m_commit_valid) Fail("two results in one cycle");
  TakeResult(0, top_->m_setup_valid, top_->m_setup_q, top_->m_setup_tag);
  TakeResult(1, top_->m_commit_valid, top_->m_commit_q, top_->m_commit_tag);
  busy_sum_ += __builtin_popcount(top_->m_busy);

  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) throw AssertionStop{};

  int accepted = 0;
  Requester* fired[2] = {setup_fire ? &requesters_[0] : nullptr, commit_fire ? &requesters_[1] : nullptr};
  for (Requester* requester : fired) {
    if (!requester) continue;
    requester->outstanding[requester->tag] = Pending{requester->vector, cycle_};
    requester->valid = false;
    ++requester->accepted;
    ++accepted;
  }
  if (accepted) progress_cycle_ = cycle_;
  ++cycle_;

  // Cycle watchdog
  bool waiting = requesters_[0].valid || requesters_[1].valid || !requesters_[0].outstanding.empty() ||
                 !requesters_[1].outstanding.empty();
  if (waiting && cycle_ - progress_cycle_ > kWatchdogCycles) {
    std::printf("div: WATCHDOG seed %" PRIu64 ", no request accepted and no result for %" PRIu64 " cycles\n", seed_,
                kWatchdogCycles);
    Fail("watchdog");
    throw WatchdogStop{};
  }
  return accepted;
}

void Bench::ResetCycles(int cycles, bool check_quiet) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; ++i) {
    Drive();
    top_->clk = 0;
    top_->eval();
    if (i > 0 || check_quiet) {
      Check(!top_->s_setup_ready && !top_->s_commit_ready, "ready high in reset");
    }
    if (i > 0) Check(!top_->m_setup_valid && !top_->m_commit_valid, "result valid in reset");
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }
  top_->rst_n = 1;
  progress_cycle_ = cycle_;
}

void Bench::Traffic(uint64_t cycles) {
  const double gaps[] = {0.0, 0.1, 0.3, 0.6, 0.9};
  for (uint64_t i = 0; i < cycles; ++i) {
    if (i % 997 == 0) {
      requesters_[0].gap = gaps[rng_() % 5];
      requesters_[1].gap = gaps[rng_() % 5];
    }
    Cycle(false);
  }
}

void Bench::Drain() {
  stop_feeding_ = true;
  for (int i = 0; i < 64; ++i) Cycle(false);
  // A request held in valid but not yet accepted still goes through
  for (int i = 0; i < 64 && (requesters_[0].valid || requesters_[1].valid); ++i) Cycle(false);
  for (int i = 0; i < kLatency + 2; ++i) Cycle(false);
  for (Requester& requester : requesters_) {
    Check(!requester.valid, "request never accepted");
    for (const auto& entry : requester.outstanding) {
      char text[200];
      std::snprintf(text, sizeof text, "%s tag=%03x never returned (a=%08x b=%08x)", requester.name, entry.first,
                    entry.second.vector.a, entry.second.vector.b);
      Fail(text);
    }
    requester.outstanding.clear();
  }
  stop_feeding_ = false;
}

void Bench::Saturation() {
  constexpr uint64_t kWarmup = 200;
  constexpr uint64_t kWindow = 36000;
  for (uint64_t i = 0; i < kWarmup; ++i) Cycle(true);
  uint64_t setup_before = requesters_[0].accepted;
  uint64_t commit_before = requesters_[1].accepted;
  uint64_t busy_before = busy_sum_;
  uint64_t accepted = 0;
  for (uint64_t i = 0; i < kWindow; ++i) accepted += Cycle(true);
  uint64_t setup = requesters_[0].accepted - setup_before;
  uint64_t commit = requesters_[1].accepted - commit_before;
  double throughput = static_cast<double>(accepted) / kWindow;
  double occupancy = static_cast<double>(busy_sum_ - busy_before) / (kWindow * kEngines);
  double setup_share = static_cast<double>(setup) / static_cast<double>(accepted);
  std::printf("div: saturation over %" PRIu64 " cycles: %" PRIu64 " divides, throughput %.4f per cycle (%d/%d = %.4f)\n",
              kWindow, accepted, throughput, kEngines, kSteps, static_cast<double>(kEngines) / kSteps);
  std::printf("div: engine occupancy %.2f%%, setup %" PRIu64 " (%.2f%%), commit %" PRIu64 " (%.2f%%)\n",
              100.0 * occupancy, setup, 100.0 * setup_share, commit, 100.0 * (1.0 - setup_share));
  Check(throughput > static_cast<double>(kEngines) / kSteps - 0.001, "saturation throughput below one divide per cycle");
  Check(occupancy > 0.999, "engines not all busy under saturation");
  Check(setup_share > 0.49 && setup_share < 0.51, "requesters not served within 1% of half each");
}

void Bench::ResetUnderTraffic() {
  for (int round = 0; round < 4; ++round) {
    requesters_[0].gap = 0.2;
    requesters_[1].gap = 0.2;
    uint64_t cycles = 20 + rng_() % 60;
    for (uint64_t i = 0; i < cycles; ++i) Cycle(false);

    // Drop everything in flight, including requests held in valid
    ResetCycles(1 + static_cast<int>(rng_() % 3), round % 2 == 0);
    for (Requester& requester : requesters_) {
      requester.outstanding.clear();
      requester.valid = false;
    }

    // Cycle in which reset is sampled high: closed. The one after: open.
    requesters_[0].gap = 0.0;
    requesters_[1].gap = 0.0;
    Refill(&requesters_[0], true);
    Refill(&requesters_[1], true);
    Drive();
    top_->clk = 0;
    top_->eval();
    Check(!top_->s_setup_ready && !top_->s_commit_ready, "ready high in the cycle leaving reset");
    Check(!top_->m_setup_valid && !top_->m_commit_valid, "result valid in the cycle leaving reset");
    top_->clk = 1;
    top_->eval();
    ++cycle_;

    Drive();
    top_->clk = 0;
    top_->eval();
    Check(top_->s_setup_ready || top_->s_commit_ready, "not ready in the first cycle after reset");
    int accepted = Cycle(false);
    Check(accepted == 1, "no request accepted in the first cycle after reset");
    Drain();
  }
}

int Bench::Run() {
  try {
    top_->clk = 0;
    top_->rst_n = 0;
    ResetCycles(4, false);

    // Directed cases, then a first share of the random ones
    size_t directed = 0;
    while (directed < vectors_.size() && vectors_[directed].kind == 0) ++directed;
    requesters_[0].gap = 0.3;
    requesters_[1].gap = 0.3;
    while (next_ < directed) Cycle(false);
    Drain();

    size_t random_cases = vectors_.size() - directed;
    size_t first_share = directed + random_cases / 3;
    while (next_ < first_share) Traffic(1000);
    Drain();

    Saturation();
    Drain();

    ResetUnderTraffic();

    while (next_ < vectors_.size()) Traffic(1000);
    Drain();

    Check(latency_seen_ && latency_ == kLatency, "latency differs from 8 cycles");
  } catch (const AssertionStop&) {
    Fail("a bound-checker assertion failed, run ended");
  } catch (const WatchdogStop&) {
  }
  std::printf("div: latency %" PRIu64 " cycles from request accepted to result valid\n", latency_);
  std::printf("div: %" PRIu64 " vectors used, %" PRIu64 " cycles, setup %" PRIu64 " and commit %" PRIu64
              " requests\n",
              static_cast<uint64_t>(next_), cycle_, requesters_[0].accepted, requesters_[1].accepted);
  std::printf("div: %" PRIu64 " passed, %" PRIu64 " failed\n", passed_, failed_);
  return failed_ == 0 ? 0 : 1;
}

std::vector<Vector> LoadVectors(const char* path) {
  std::vector<Vector> vectors;
  FILE* file = std::fopen(path, "r");
  if (!file) return vectors;
  size_t count = 0;
  if (std::fscanf(file, "%zu", &count) != 1) count = 0;
  vectors.reserve(count);
  Vector vector;
  while (std::fscanf(file, "%x %x %x %d", &vector.a, &vector.b, &vector.q, &vector.kind) == 4) {
    vectors.push_back(vector);
  }
  std::fclose(file);
  if (vectors.size() != count) vectors.clear();
  return vectors;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Assertion failures are counted at the end instead of stopping the run
  context->fatalOnError(false);

  const char* vectors_arg = context->commandArgsPlusMatch("vectors=");
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  std::string vectors_path = *vectors_arg ? std::string(vectors_arg + std::strlen("+vectors=")) : "";
  uint64_t seed = *seed_arg ? std::strtoull(seed_arg + std::strlen("+seed="), nullptr, 0) : 1;

  std::vector<Vector> vectors = LoadVectors(vectors_path.c_str());
  if (vectors.empty()) {
    std::printf("div: cannot read vectors from '%s'\n", vectors_path.c_str());
    std::printf("div: 0 passed, 1 failed\n");
    return 1;
  }

  auto top = std::make_unique<Vjrt_div_pool>(context.get());
  Bench bench(top.get(), seed, std::move(vectors), context.get());
  int status = bench.Run();
  top->final();
  return status;
}
