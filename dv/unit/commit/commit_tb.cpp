// Hit commit testbench: rays walk leaves of crafted candidates through jrt_hit_commit,
// and every HIT write, step, culling refresh and result is checked against exact
// rational arithmetic on the candidates and the culling bound rule. HIT and CAND are
// modelled as the ray buffer keeps them, written by commit and read back by its jobs and
// resumes. A resumed ray waits for leaf issue like any ready ray and comes in its slot.
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjrt_hit_commit.h"
#include "cull_bound.h"
#include "verilated.h"

#ifdef JRT_HAVE_MODEL
#include "jrt_kernels.h"
#endif

namespace {

constexpr int kPipeDelay = 20;
constexpr int kMaxReports = 12;
constexpr uint32_t kTerminate = 1u << 2;
constexpr uint32_t kPosInf = 0x7F800000u;
constexpr uint32_t kOne = 0x3F800000u;

enum Step { kNext = 0, kPop = 1, kWait = 2 };
enum Status { kHit = 0, kMiss = 1, kAnyHit = 2 };
enum Decision { kIgnore = 0, kAccept = 1, kAcceptTerminate = 2 };

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next64() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t next32() { return uint32_t(next64() >> 32); }
  uint32_t below(uint32_t bound) { return uint32_t((next64() >> 32) % bound); }

 private:
  uint64_t state_;
};

float value_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

// Finite FP32 as sign * mantissa * 2^exponent
void split(uint32_t bits, int64_t& mantissa, int& exponent) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  mantissa = field ? int64_t(fraction | 0x800000) : int64_t(fraction);
  exponent = field ? int(field) - 150 : -149;
  if (bits >> 31) mantissa = -mantissa;
}

int sign_of(__int128 x) { return x > 0 ? 1 : (x < 0 ? -1 : 0); }

// Sign of a * 2^p - b * 2^q
int compare_scaled(__int128 a, int p, __int128 b, int q) {
  if (b == 0) return sign_of(a);
  if (a == 0) return -sign_of(b);
  if (p - q >= 64) return sign_of(a);
  if (q - p >= 64) return -sign_of(b);
  if (p >= q) return sign_of((a << (p - q)) - b);
  return sign_of(a - (b << (q - p)));
}

// Exact order of t1 / d1 against t2 / d2, finite values and nonzero denominators
int compare_ratio_exact(uint32_t t1, uint32_t d1, uint32_t t2, uint32_t d2) {
  int64_t mt1, md1, mt2, md2;
  int et1, ed1, et2, ed2;
  split(t1, mt1, et1);
  split(d1, md1, ed1);
  split(t2, mt2, et2);
  split(d2, md2, ed2);
  // t1/d1 - t2/d2 = (t1 d2 - t2 d1) / (d1 d2)
  int order = compare_scaled(__int128(mt1) * md2, et1 + ed2, __int128(mt2) * md1, et2 + ed1);
  return (md1 < 0) != (md2 < 0) ? -order : order;
}

// Order of t / d against a plain value, which may be +inf
int compare_with_value(uint32_t t, uint32_t d, uint32_t value) {
  if (value == kPosInf) return -1;
  return compare_ratio_exact(t, d, value, kOne);
}

uint32_t divide(uint32_t a, uint32_t b) {
  volatile float quotient = value_of(a) / value_of(b);
  uint32_t bits = bits_of(quotient);
  if ((bits & 0x7FFFFFFFu) > kPosInf) bits = 0x7FC00000u;
  return bits;
}

bool fp_less(uint32_t a, uint32_t b) { return value_of(a) < value_of(b); }

uint32_t refresh_rule(uint32_t old_cull, uint32_t t, uint32_t det) {
  uint32_t bound = cull::bound(t, det);
  return fp_less(bound, old_cull) ? bound : old_cull;
}

struct Record {
  uint32_t t = 0, det = kOne, u = 0, v = 0, prim = 0, inst = 0;
  bool front = false;
};

struct Triangle {
  bool candidate;
  bool opaque;
  Record rec;
};

struct Ray {
  int slot;
  uint32_t tmin, tmax, flags;
  std::vector<std::vector<Triangle>> leaves;
  size_t leaf = 0, index = 0;
  bool empty = true;
  Record best;
  uint32_t cull;
  bool improved = false;
  bool finished = false;
  bool busy = false;  // something of the ray is inside commit or waiting on the testbench
  bool await_step = false;
  bool await_job = false;
  bool resume_ready = false;
  int resume_decision = 0;
  uint64_t resume_since = 0;

  // Expectations of the decision in flight
  bool expect_hit = false, expect_cand = false;
  Record expect_rec;
  int expect_step = 0;
  bool expect_improved = false;
  int expect_job = -1;  // -1 none, else 0 refresh, 1 finish, 2 any-hit
  Record job_rec;
  uint32_t expect_cull = 0;
  Record parked;
  bool parked_last = false;
};

struct TriInput {
  bool valid = false;
  bool resume = false;
  int ray = -1;
};

struct DivideInFlight {
  uint64_t due;
  uint32_t q;
  uint32_t tag;
};

constexpr int kSlots = 256;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vjrt_hit_commit> dut;
  Rng rng{1};
  long seed = 1;
  long passed = 0, failed = 0;
  int reports = 0;
  uint64_t cycle = 0;
  std::vector<Ray> rays;
  std::deque<TriInput> pipe;
  std::vector<DivideInFlight> divides;
  std::deque<int> finish_queue;
  std::deque<std::pair<uint64_t, int>> resume_queue;  // (earliest cycle, ray)
  // HIT and CAND arrays, and the reads that return in the next cycle
  std::vector<Record> hit_mem = std::vector<Record>(kSlots);
  std::vector<bool> hit_empty = std::vector<bool>(kSlots, true);
  std::vector<Record> cand_mem = std::vector<Record>(kSlots);
  bool hit_read = false, hit_read_empty = false;
  Record hit_read_rec, cand_read_rec, cand_job_read_rec;
  std::vector<uint64_t> joined = std::vector<uint64_t>(kSlots, 0);
  long wins = 0, ties = 0, at_tmin = 0, at_tmax = 0, parks = 0, refreshes = 0,
       negative = 0;
  long divides_sent = 0, divides_expected = 0;
  // Saturated leaf issue: a triangle in every cycle that has room
  bool saturate = false;
  bool slow_drain = false;  // divides and results taken one cycle in eight
  bool burst_finish = false;  // finishes held back and offered in bursts
  bool all_park = false;  // every triangle a non-opaque winner
  long cycles_saturated = 0, triangles_saturated = 0;
  long fin_wait_max = 0, rsm_wait_max = 0;
  long park_triangles = 0, park_wins = 0, park_cycles = 0;

  void fail(const Ray& ray, const std::string& what) {
    failed++;
    if (reports++ < kMaxReports) {
      std::printf("commit: FAIL seed %ld slot %d leaf %zu index %zu: %s\n", seed, ray.slot,
                  ray.leaf, ray.index, what.c_str());
    }
  }

  void check(bool ok, const Ray& ray, const std::string& what) {
    if (ok) {
      passed++;
    } else {
      fail(ray, what);
    }
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    cycle++;
  }
};

std::string record_text(const Record& r) {
  char text[160];
  std::snprintf(text, sizeof text, "T %08x det %08x U %08x V %08x prim %u inst %u front %d",
                r.t, r.det, r.u, r.v, r.prim, r.inst, r.front);
  return text;
}

bool same_record(const Record& a, const Record& b) {
  return a.t == b.t && a.det == b.det && a.u == b.u && a.v == b.v && a.prim == b.prim &&
         a.inst == b.inst && a.front == b.front;
}

// Small rationals with many equal quotients, both signs and some wide exponents
uint32_t crafted_value(Rng& rng, bool allow_zero) {
  static const float kSmall[] = {1, 2, 3, 4, 5, 6, 8, 0.5f, 0.75f, 1.5f, 3.0f / 1024};
  float value = kSmall[rng.below(sizeof kSmall / sizeof kSmall[0])];
  int roll = int(rng.below(16));
  if (roll == 0) value = std::ldexp(value, int(rng.below(60)) - 30);
  if (roll == 1) value = std::ldexp(value, -140 + int(rng.below(10)));
  if (roll == 2) value = std::ldexp(value, 100 + int(rng.below(20)));
  if (allow_zero && roll == 3) value = 0;
  uint32_t bits = bits_of(value);
  if (rng.below(5) == 0) bits ^= 0x80000000u;
  return bits;
}

Triangle crafted_triangle(Rng& rng) {
  Triangle tri;
  tri.candidate = rng.below(10) != 0;
  tri.opaque = rng.below(6) != 0;
  tri.rec.det = crafted_value(rng, false);
  tri.rec.t = crafted_value(rng, true);
  // Keep most distances positive with the sign of det
  if (rng.below(4) != 0) tri.rec.t = (tri.rec.t & 0x7FFFFFFFu) | (tri.rec.det & 0x80000000u);
  // Scale both into the subnormal or the top range, keeping the quotient
  int scale = int(rng.below(12));
  if (scale < 2) {
    int shift = scale == 0 ? -130 - int(rng.below(12)) : 90 + int(rng.below(30));
    uint32_t t = bits_of(std::ldexp(value_of(tri.rec.t), shift));
    uint32_t det = bits_of(std::ldexp(value_of(tri.rec.det), shift));
    if ((det & 0x7FFFFFFFu) != 0 && (det & 0x7F800000u) != kPosInf &&
        (t & 0x7F800000u) != kPosInf) {
      tri.rec.t = t;
      tri.rec.det = det;
    }
  }
  tri.rec.u = crafted_value(rng, true);
  tri.rec.v = crafted_value(rng, true);
  tri.rec.prim = rng.below(4);
  tri.rec.inst = rng.below(3) == 0 ? 0xFFFFFFFFu : rng.below(3);
  tri.rec.front = !(tri.rec.det >> 31);
  return tri;
}

// Every triangle a non-opaque candidate, closer than all before it on its ray
void make_parking(Bench& bench, Ray& ray) {
  ray.tmin = 0;
  ray.tmax = kPosInf;
  ray.flags = 0;
  ray.cull = ray.tmax;
  int total = 0;
  for (const auto& leaf : ray.leaves) total += int(leaf.size());
  for (auto& leaf : ray.leaves) {
    for (Triangle& tri : leaf) {
      tri.candidate = true;
      tri.opaque = false;
      tri.rec.det = bench.rng.below(2) ? kOne : 0x40000000u;
      tri.rec.t = bits_of(value_of(tri.rec.det) * float(total--));
      tri.rec.front = true;
    }
  }
}

// With short_rays every other ray has one leaf of one triangle, so finishes come in bursts
void build_rays(Bench& bench, int count, bool short_rays = false) {
  bench.rays.clear();
  std::fill(bench.hit_empty.begin(), bench.hit_empty.end(), true);
  for (int r = 0; r < count; r++) {
    Ray ray;
    ray.slot = r;
    static const uint32_t kDistances[] = {0x00000000u, 0x3F000000u, 0x3F800000u, 0x40000000u,
                                          0x40400000u, 0x3E800000u};
    ray.tmin = kDistances[bench.rng.below(4)];
    ray.tmax = bench.rng.below(4) == 0 ? kPosInf : kDistances[1 + bench.rng.below(5)];
    if (fp_less(ray.tmax, ray.tmin)) std::swap(ray.tmin, ray.tmax);
    ray.flags = bench.rng.below(6) == 0 ? kTerminate : 0;
    ray.cull = ray.tmax;
    bool short_ray = short_rays && (r % 2 == 1);
    int leaves = short_ray ? 1 : 1 + int(bench.rng.below(4));
    for (int l = 0; l < leaves; l++) {
      std::vector<Triangle> leaf;
      int size = short_ray ? 1 : 1 + int(bench.rng.below(8));
      for (int k = 0; k < size; k++) leaf.push_back(crafted_triangle(bench.rng));
      ray.leaves.push_back(leaf);
    }
    if (bench.all_park) make_parking(bench, ray);
    bench.rays.push_back(ray);
  }
}

// Expected decision for a triangle or a resume; sets the ray's expectations
void expect_decision(Bench& bench, Ray& ray, bool win, bool opaque, bool terminate,
                     const Record& rec, bool last) {
  bool opaque_win = win && opaque;
  bool park = win && !opaque;
  bool finish = opaque_win && terminate;
  bool improved = ray.improved || opaque_win;
  bool refresh = last && improved;
  ray.expect_hit = opaque_win;
  ray.expect_cand = park;
  ray.expect_rec = rec;
  ray.expect_improved = improved;
  ray.expect_job = park ? 2 : finish ? 1 : refresh ? 0 : -1;
  ray.expect_step = ray.expect_job >= 0 ? kWait : last ? kPop : kNext;
  Record best = opaque_win ? rec : ray.best;
  ray.job_rec = (park || finish) ? rec : best;
  if (ray.expect_job == 0) {
    ray.expect_cull = refresh_rule(ray.cull, best.t, best.det);
    bench.refreshes++;
  }
  if (park) {
    ray.parked = rec;
    ray.parked_last = last;
    bench.parks++;
  }
  if (opaque_win) {
    ray.best = rec;
    ray.empty = false;
  }
  ray.improved = improved;
}

// Exact verdict of the compare for one triangle
bool exact_wins(Bench& bench, const Ray& ray, const Triangle& tri) {
  if (!tri.candidate) return false;
  const Record& c = tri.rec;
  if (c.t >> 31 != c.det >> 31 && (c.t & 0x7FFFFFFFu)) bench.negative++;
  int vs_tmin = compare_with_value(c.t, c.det, ray.tmin);
  if (vs_tmin == 0) bench.at_tmin++;
  if (vs_tmin < 0) return false;
  if (ray.empty) {
    int vs_tmax = compare_with_value(c.t, c.det, ray.tmax);
    if (vs_tmax == 0) bench.at_tmax++;
    return vs_tmax <= 0;
  }
  int order = compare_ratio_exact(c.t, c.det, ray.best.t, ray.best.det);
#ifdef JRT_HAVE_MODEL
  int model = jrt::compare_ratio(c.t, c.det, ray.best.t, ray.best.det);
  if (model != order) {
    bench.failed++;
    std::printf("commit: FAIL seed %ld model compare_ratio(%08x, %08x, %08x, %08x) = %d, "
                "exact %d\n",
                bench.seed, c.t, c.det, ray.best.t, ray.best.det, model, order);
  }
#endif
  if (order != 0) return order < 0;
  bench.ties++;
  if (c.prim != ray.best.prim) return c.prim < ray.best.prim;
  return c.inst < ray.best.inst;
}

void issue_triangle(Bench& bench, int r) {
  Ray& ray = bench.rays[r];
  const Triangle& tri = ray.leaves[ray.leaf][ray.index];
  bool last = ray.index + 1 == ray.leaves[ray.leaf].size();
  bool win = exact_wins(bench, ray, tri);
  if (win) bench.wins++;
  Record before = ray.best;
  bool empty_before = ray.empty;
  uint32_t cull_before = ray.cull;
  bool improved_before = ray.improved;
  expect_decision(bench, ray, win, tri.opaque, (ray.flags & kTerminate) != 0, tri.rec, last);
  ray.await_step = true;

  // The input carries the ray state from before the decision
  Vjrt_hit_commit* d = bench.dut.get();
  d->s_tri_slot = ray.slot;
  d->s_tri_candidate = tri.candidate;
  d->s_tri_t = tri.rec.t;
  d->s_tri_det = tri.rec.det;
  d->s_tri_u = tri.rec.u;
  d->s_tri_v = tri.rec.v;
  d->s_tri_prim = tri.rec.prim;
  d->s_tri_inst = tri.rec.inst;
  d->s_tri_front = tri.rec.front;
  d->s_tri_opaque = tri.opaque;
  d->s_tri_best_empty = empty_before;
  d->s_tri_best_t = empty_before ? ray.tmax : before.t;
  d->s_tri_best_det = empty_before ? kOne : before.det;
  d->s_tri_best_prim = before.prim;
  d->s_tri_best_inst = before.inst;
  d->s_tri_tmin = ray.tmin;
  d->s_tri_tmax = ray.tmax;
  d->s_tri_cull = cull_before;
  d->s_tri_flags = ray.flags;
  d->s_tri_last = last;
  d->s_tri_improved = improved_before;
  d->s_tri_resume = 0;
}

// A resume reaches commit where its triangle would, with the ray state read at issue
void issue_resume(Bench& bench, int r) {
  Ray& ray = bench.rays[r];
  Record before = ray.best;
  bool empty_before = ray.empty;
  uint32_t cull_before = ray.cull;
  bool improved_before = ray.improved;
  int decision = ray.resume_decision;
  bool terminate = decision == kAcceptTerminate || (ray.flags & kTerminate);
  expect_decision(bench, ray, decision != kIgnore, true, terminate, ray.parked, ray.parked_last);
  ray.await_step = true;

  Vjrt_hit_commit* d = bench.dut.get();
  d->s_tri_slot = ray.slot;
  d->s_tri_candidate = 0;
  d->s_tri_t = bench.rng.next32();
  d->s_tri_det = bench.rng.next32();
  d->s_tri_u = 0;
  d->s_tri_v = 0;
  d->s_tri_prim = 0;
  d->s_tri_inst = 0;
  d->s_tri_front = 0;
  d->s_tri_opaque = bench.rng.below(2);
  d->s_tri_best_empty = empty_before;
  d->s_tri_best_t = empty_before ? ray.tmax : before.t;
  d->s_tri_best_det = empty_before ? kOne : before.det;
  d->s_tri_best_prim = before.prim;
  d->s_tri_best_inst = before.inst;
  d->s_tri_tmin = ray.tmin;
  d->s_tri_tmax = ray.tmax;
  d->s_tri_cull = cull_before;
  d->s_tri_flags = ray.flags;
  d->s_tri_last = ray.parked_last;
  d->s_tri_improved = improved_before;
  d->s_tri_resume = 1;
  d->s_tri_decision = decision;
}

void next_leaf_or_finish(Bench& bench, Ray& ray) {
  ray.leaf++;
  ray.index = 0;
  ray.improved = false;
  if (ray.leaf >= ray.leaves.size()) {
    bench.finish_queue.push_back(ray.slot);
  } else {
    ray.busy = false;
  }
}

void finish_expectation(Ray& ray) {
  ray.expect_job = ray.empty ? 3 : 1;
  ray.job_rec = ray.best;
}

// Resumes become ready rays once their delay has passed
void release_resumes(Bench& bench) {
  while (!bench.resume_queue.empty() && bench.resume_queue.front().first <= bench.cycle) {
    Ray& ray = bench.rays[bench.resume_queue.front().second];
    bench.resume_queue.pop_front();
    ray.resume_ready = true;
    ray.resume_decision = int(bench.rng.below(bench.all_park ? 2 : 3));
    ray.resume_since = bench.cycle;
    ray.busy = false;
  }
}

// A finishing ray joins the divide list at once, so bursts reach commit unthrottled
void drive_finish(Bench& bench) {
  Vjrt_hit_commit* d = bench.dut.get();
  d->s_fin_valid = 0;
  if (bench.finish_queue.empty()) return;
  if (bench.burst_finish && (bench.cycle % 256) >= 48) return;
  d->s_fin_valid = 1;
  d->s_fin_slot = bench.rays[bench.finish_queue.front()].slot;
}

void pack_record(const Record& r, bool empty, VlWide<8>& data) {
  for (int i = 0; i < 8; i++) data[i] = 0;
  data[0] = r.t;
  data[1] = r.det;
  data[2] = r.u;
  data[3] = r.v;
  data[4] = r.prim;
  data[5] = r.inst;
  data[6] = (r.front ? 1u : 0u) | (empty ? 2u : 0u);
}

// HIT and CAND reads of the cycle that just ended return now
void drive_reads(Bench& bench) {
  Vjrt_hit_commit* d = bench.dut.get();
  d->s_hit_rd_valid = bench.hit_read;
  pack_record(bench.hit_read_rec, bench.hit_read_empty, d->s_hit_rd_data);
  pack_record(bench.cand_read_rec, false, d->s_cand_rdata);
  pack_record(bench.cand_job_read_rec, false, d->s_cand_job_rdata);
  bench.hit_read = false;
}

// Reads see the arrays before this cycle's writes
void take_reads(Bench& bench) {
  Vjrt_hit_commit* d = bench.dut.get();
  if (d->m_hit_rd_valid && d->m_hit_rd_ready) {
    int slot = d->m_hit_rd_slot;
    bench.hit_read = true;
    bench.hit_read_rec = bench.hit_mem[slot];
    bench.hit_read_empty = bench.hit_empty[slot];
    if (bench.saturate) {
      bench.fin_wait_max = std::max(bench.fin_wait_max, long(bench.cycle - bench.joined[slot]));
    }
  }
  if (d->m_cand_rd_valid) bench.cand_read_rec = bench.cand_mem[d->m_cand_rd_slot];
  if (d->m_cand_job_rd_valid) bench.cand_job_read_rec = bench.cand_mem[d->m_cand_job_rd_slot];
}

// Outputs of the cycle that just ended
void observe(Bench& bench) {
  Vjrt_hit_commit* d = bench.dut.get();

  // An output for a slot that holds no ray of this round
  size_t count = bench.rays.size();
  if ((d->m_step_valid && d->m_step_slot >= count) || (d->m_done_valid && d->m_done_slot >= count) ||
      (d->m_res_valid && d->m_res_slot >= count)) {
    bench.failed++;
    std::printf("commit: FAIL seed %ld cycle %lu step, leaf end or result for slot beyond the %zu rays\n",
                bench.seed, (unsigned long)bench.cycle, count);
    return;
  }

  if (d->m_step_valid && !bench.rays[d->m_step_slot].await_step) {
    bench.fail(bench.rays[d->m_step_slot], "step without a triangle or resume in flight");
  } else if (d->m_step_valid) {
    Ray& ray = bench.rays[d->m_step_slot];
    ray.await_step = false;
    ray.await_job = ray.expect_step == kWait;
    bench.joined[ray.slot] = bench.cycle;
    Record got{d->m_rec_t, d->m_rec_det, d->m_rec_u, d->m_rec_v,
               d->m_rec_prim, d->m_rec_inst, bool(d->m_rec_front)};
    bench.check(bool(d->m_hit_valid) == ray.expect_hit, ray, "HIT write expected " +
                std::to_string(ray.expect_hit) + " got " + std::to_string(d->m_hit_valid));
    bench.check(bool(d->m_park_valid) == ray.expect_cand, ray, "park expected " +
                std::to_string(ray.expect_cand) + " got " + std::to_string(d->m_park_valid));
    if (d->m_hit_valid || d->m_park_valid) {
      bench.check(same_record(got, ray.expect_rec), ray,
                  "record expected " + record_text(ray.expect_rec) + " got " + record_text(got));
    }
    bench.check(int(d->m_step_kind) == ray.expect_step &&
                    (ray.expect_step != kNext || bool(d->m_step_improved) == ray.expect_improved),
                ray, "step expected " + std::to_string(ray.expect_step) + "/" +
                         std::to_string(ray.expect_improved) + " got " +
                         std::to_string(d->m_step_kind) + "/" +
                         std::to_string(d->m_step_improved));
    if (ray.expect_step == kNext) {
      ray.index++;
      ray.busy = false;
    } else if (ray.expect_step == kPop) {
      next_leaf_or_finish(bench, ray);
    }
  } else if (d->m_hit_valid || d->m_park_valid) {
    bench.failed++;
    std::printf("commit: FAIL seed %ld record write without a step\n", bench.seed);
  }
  Record written{d->m_rec_t, d->m_rec_det, d->m_rec_u, d->m_rec_v,
                 d->m_rec_prim, d->m_rec_inst, bool(d->m_rec_front)};
  if (d->m_hit_valid) {
    bench.hit_mem[d->m_rec_slot] = written;
    bench.hit_empty[d->m_rec_slot] = false;
  }
  if (d->m_cand_valid) {
    const VlWide<7>& c = d->m_cand_record;
    bench.cand_mem[d->m_cand_slot] = Record{c[0], c[1], c[2], c[3], c[4], c[5], bool(c[6] & 1)};
  }

  if (d->m_done_valid && d->m_done_ready && !bench.rays[d->m_done_slot].await_job) {
    bench.fail(bench.rays[d->m_done_slot], "leaf end without a refresh in flight");
  } else if (d->m_done_valid && d->m_done_ready) {
    Ray& ray = bench.rays[d->m_done_slot];
    ray.await_job = false;
    bench.check(ray.expect_job == 0 && d->m_done_cull == ray.expect_cull, ray,
                "culling refresh expected job " + std::to_string(ray.expect_job) + " cull " +
                    std::to_string(ray.expect_cull) + " got " + std::to_string(d->m_done_cull));
    ray.cull = ray.expect_cull;
    ray.expect_job = -1;
    next_leaf_or_finish(bench, ray);
  }

  if (d->m_res_valid && d->m_res_ready && !bench.rays[d->m_res_slot].await_job) {
    bench.fail(bench.rays[d->m_res_slot], "result without a job in flight");
  } else if (d->m_res_valid && d->m_res_ready) {
    Ray& ray = bench.rays[d->m_res_slot];
    ray.await_job = false;
    const Record& r = ray.job_rec;
    int status = ray.expect_job == 2 ? kAnyHit : ray.expect_job == 3 ? kMiss : kHit;
    bool ok = ray.expect_job >= 1 && int(d->m_res_status) == status;
    if (ok && status != kMiss) {
      ok = d->m_res_t == divide(r.t, r.det) && d->m_res_u == divide(r.u, r.det) &&
           d->m_res_v == divide(r.v, r.det) && d->m_res_prim == r.prim &&
           d->m_res_inst == r.inst && bool(d->m_res_front) == r.front;
    }
    if (ok && status == kMiss) {
      ok = d->m_res_t == 0 && d->m_res_u == 0 && d->m_res_v == 0 && d->m_res_prim == 0 &&
           d->m_res_inst == 0 && !d->m_res_front;
    }
    char text[200];
    std::snprintf(text, sizeof text, "result expected job %d got status %u t %08x u %08x v %08x "
                  "prim %u inst %u front %u for ", ray.expect_job, d->m_res_status, d->m_res_t,
                  d->m_res_u, d->m_res_v, d->m_res_prim, d->m_res_inst, d->m_res_front);
    bench.check(ok, ray, text + record_text(r));
    if (status != kMiss) bench.divides_expected += 3;
    if (status == kAnyHit) {
      bench.resume_queue.push_back({bench.cycle + 1 + bench.rng.below(30), ray.slot});
    } else {
      ray.finished = true;
    }
    ray.expect_job = -1;
  }
}

// Runs until every ray has its final result or the cycle limit passes
bool run_rays(Bench& bench, uint64_t limit, bool stop_early) {
  Vjrt_hit_commit* d = bench.dut.get();
  uint64_t start = bench.cycle;
  bench.pipe.assign(kPipeDelay, TriInput());
  size_t next_ray = 0;
  while (bench.cycle - start < limit && bench.failed < 200) {
    if (stop_early && bench.cycle - start == limit / 2) return false;

    // Triangle inputs reach commit a fixed delay after issue
    TriInput arriving = bench.pipe.front();
    bench.pipe.pop_front();
    d->s_tri_valid = 0;
    if (arriving.valid && arriving.resume) {
      issue_resume(bench, arriving.ray);
      d->s_tri_valid = 1;
    } else if (arriving.valid) {
      issue_triangle(bench, arriving.ray);
      d->s_tri_valid = 1;
      if (bench.all_park) {
        bench.park_triangles++;
        bench.park_wins += bench.rays[arriving.ray].expect_cand;
      }
    }
    drive_reads(bench);

    // Leaf issue, one ready ray per cycle in rotation, resumed rays among them
    release_resumes(bench);
    drive_finish(bench);
    d->eval();
    TriInput issued;
    if (bench.saturate || bench.rng.below(4) != 0) {
      for (size_t k = 0; k < bench.rays.size(); k++) {
        size_t r = (next_ray + k) % bench.rays.size();
        Ray& ray = bench.rays[r];
        if (!ray.busy && !ray.finished && ray.leaf < ray.leaves.size()) {
          ray.busy = true;
          issued.valid = true;
          issued.resume = ray.resume_ready;
          issued.ray = int(r);
          if (ray.resume_ready && bench.saturate) {
            bench.rsm_wait_max = std::max(bench.rsm_wait_max, long(bench.cycle - ray.resume_since));
          }
          ray.resume_ready = false;
          next_ray = r + 1;
          break;
        }
      }
    }
    bench.pipe.push_back(issued);

    // Divider pool: random acceptance, random latency, one quotient per cycle
    d->m_div_ready = bench.slow_drain ? bench.rng.below(8) == 0 : bench.rng.below(3) != 0;
    d->s_div_valid = 0;
    for (size_t k = 0; k < bench.divides.size(); k++) {
      if (bench.divides[k].due <= bench.cycle) {
        d->s_div_valid = 1;
        d->s_div_q = bench.divides[k].q;
        d->s_div_tag = bench.divides[k].tag;
        bench.divides.erase(bench.divides.begin() + long(k));
        break;
      }
    }
    // The leaf side takes every leaf end at once, and the finish lane has its own copy
    // of HIT, so it never waits
    d->m_done_ready = 1;
    d->m_hit_rd_ready = 1;
    d->s_hit_rd_empty = bench.hit_empty[d->m_hit_rd_slot];
    d->m_res_ready = bench.slow_drain ? bench.rng.below(8) == 0 : bench.rng.below(3) != 0;
    d->eval();

    bool finish_joined = d->s_fin_valid;
    if (bench.saturate) {
      bench.cycles_saturated++;
      bench.triangles_saturated += d->s_tri_valid;
    }
    if (bench.all_park) bench.park_cycles++;
    if (d->m_div_valid && d->m_div_ready) {
      bench.divides_sent++;
      bench.divides.push_back({bench.cycle + 9 + bench.rng.below(12),
                               divide(d->m_div_a, d->m_div_b), d->m_div_tag});
    }
    if (finish_joined) {
      Ray& ray = bench.rays[bench.finish_queue.front()];
      finish_expectation(ray);
      ray.await_job = true;
      bench.joined[ray.slot] = bench.cycle;
      bench.finish_queue.pop_front();
    }

    // Outputs are sampled before the edge and acted on with the ready values driven
    take_reads(bench);
    observe(bench);
    bench.tick();

    bool all_done = true;
    for (const Ray& ray : bench.rays) all_done = all_done && ray.finished;
    if (all_done) return true;
  }
  return false;
}

void reset(Bench& bench, int cycles) {
  Vjrt_hit_commit* d = bench.dut.get();
  d->rst_n = 0;
  d->s_tri_valid = 0;
  d->s_fin_valid = 0;
  d->s_hit_rd_valid = 0;
  d->m_hit_rd_ready = 0;
  d->s_hit_rd_empty = 0;
  d->s_div_valid = 0;
  d->m_div_ready = 0;
  d->m_done_ready = 0;
  d->m_res_ready = 0;
  for (int i = 0; i < cycles; i++) bench.tick();
  d->rst_n = 1;
  bench.divides.clear();
  bench.divides_sent = 0;
  bench.divides_expected = 0;
  bench.finish_queue.clear();
  bench.resume_queue.clear();
  bench.hit_read = false;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.dut = std::make_unique<Vjrt_hit_commit>(bench.context.get());
  const char* seed_arg = bench.context->commandArgsPlusMatch("seed+");
  if (seed_arg && std::strlen(seed_arg) > 6) bench.seed = std::atol(seed_arg + 6);
  long rounds = 1500;
  const char* rounds_arg = bench.context->commandArgsPlusMatch("rounds+");
  if (rounds_arg && std::strlen(rounds_arg) > 8) rounds = std::atol(rounds_arg + 8);
  // Neighbouring seeds would give the same stream one draw apart, so the seed is mixed first
  bench.rng = Rng(Rng(uint64_t(bench.seed) + 11).next64());

  reset(bench, 4);

  // Reset in mid-traffic, then every port must be quiet and leaf issue open again
  build_rays(bench, 32);
  run_rays(bench, 400, true);
  reset(bench, 3);
  Vjrt_hit_commit* d = bench.dut.get();
  bool quiet = true;
  for (int i = 0; i < 30; i++) {
    d->eval();
    quiet = quiet && !d->m_step_valid && !d->m_hit_valid && !d->m_park_valid && !d->m_cand_valid &&
            !d->m_div_valid && !d->m_done_valid && !d->m_res_valid && !d->m_hit_rd_valid &&
            !d->m_cand_rd_valid && !d->m_cand_job_rd_valid;
    bench.tick();
  }
  if (quiet) {
    bench.passed++;
  } else {
    bench.failed++;
    std::printf("commit: FAIL seed %ld outputs after a mid-traffic reset\n", bench.seed);
  }

  for (long round = 0; round < rounds; round++) {
    build_rays(bench, 8 + int(bench.rng.below(40)));
    if (!run_rays(bench, 200000, false)) {
      bench.failed++;
      std::printf("commit: FAIL seed %ld round %ld did not finish every ray\n", bench.seed,
                  round);
      break;
    }
  }

  // Saturated leaf issue with finishes and resumes arriving
  bench.saturate = true;
  for (long round = 0; round < rounds / 50 + 4 && bench.failed == 0; round++) {
    build_rays(bench, 160 + int(bench.rng.below(90)), round % 2 == 1);
    bench.slow_drain = round % 4 == 3;
    bench.burst_finish = round % 4 >= 2;
    if (!run_rays(bench, 400000, false)) {
      bench.failed++;
      std::printf("commit: FAIL seed %ld saturated round %ld did not finish every ray\n",
                  bench.seed, round);
      break;
    }
  }
  std::printf("commit: saturated issue, triangles and resumes in %ld of %ld cycles, longest "
              "wait %ld cycles for a finish that reads HIT and %ld for a resume's issue\n",
              bench.triangles_saturated, bench.cycles_saturated, bench.fin_wait_max,
              bench.rsm_wait_max);

  // Every triangle wins and parks, leaf issue in every cycle with a free ray
  bench.all_park = true;
  bench.slow_drain = false;
  bench.burst_finish = false;
  for (long round = 0; round < 4 && bench.failed == 0; round++) {
    build_rays(bench, 200 + int(bench.rng.below(50)));
    if (!run_rays(bench, 400000, false)) {
      bench.failed++;
      std::printf("commit: FAIL seed %ld parking round %ld did not finish every ray\n",
                  bench.seed, round);
      break;
    }
  }
  bench.all_park = false;
  std::printf("commit: parking, %ld of %ld triangles won and parked in %ld cycles\n",
              bench.park_wins, bench.park_triangles, bench.park_cycles);
  if (bench.park_wins == bench.park_triangles && bench.park_triangles > 0) {
    bench.passed++;
  } else {
    bench.failed++;
    std::printf("commit: FAIL seed %ld a parking triangle did not win\n", bench.seed);
  }

  std::printf("commit: %ld wins, %ld distance ties, %ld at tmin, %ld at tmax, %ld negative t, "
              "%ld parks, %ld refreshes\n",
              bench.wins, bench.ties, bench.at_tmin, bench.at_tmax, bench.negative, bench.parks,
              bench.refreshes);
  // Only finishes with a hit and any-hit records divide, three quotients each
  std::printf("commit: %ld divides for %ld expected\n", bench.divides_sent,
              bench.divides_expected);
  if (bench.divides_sent == bench.divides_expected) {
    bench.passed++;
  } else {
    bench.failed++;
    std::printf("commit: FAIL seed %ld divide count\n", bench.seed);
  }
  bench.dut->final();
  std::printf("commit: %ld passed, %ld failed\n", bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
