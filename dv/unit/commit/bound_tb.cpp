// Culling bound testbench: random and special (T, det) pairs through jrt_hit_bound, each bound
// checked bit for bit against cull::bound and against the exact quotient with GMP.
#include <gmpxx.h>

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjrt_hit_bound.h"
#include "cull_bound.h"
#include "verilated.h"

namespace {

constexpr uint32_t kPosInf = 0x7F800000u;
constexpr int kMaxReports = 12;

// Stated bound: B <= q * (1 + 3 * 2^-9) + 2^-149, with +inf counting as 2^128
constexpr int kErrorNumerator = 515;
constexpr int kErrorShift = 9;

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

uint32_t make_fp(uint32_t sign, uint32_t field, uint32_t fraction) {
  return (sign << 31) | ((field & 0xFF) << 23) | (fraction & 0x7FFFFF);
}

// Finite magnitude as mantissa * 2^exponent
void split(uint32_t bits, mpz_class& mantissa, long& exponent) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  mantissa = field ? (fraction | 0x800000u) : fraction;
  exponent = field ? long(field) - 150 : -149;
}

// a * 2^p compared with b * 2^q, both nonnegative
int compare_scaled(const mpz_class& a, long p, const mpz_class& b, long q) {
  long low = p < q ? p : q;
  mpz_class left = a, right = b;
  mpz_mul_2exp(left.get_mpz_t(), left.get_mpz_t(), p - low);
  mpz_mul_2exp(right.get_mpz_t(), right.get_mpz_t(), q - low);
  return cmp(left, right);
}

struct Stats {
  long pairs = 0;
  long positive = 0;
  long normal = 0;
  long subnormal = 0;
  long infinite = 0;
  long special = 0;
  double worst = 0.0;  // largest B / q - 1 over normal bounds
};

class Bench {
 public:
  // Neighbouring seeds would give the same stream one draw apart, so the seed is mixed first
  Bench(uint64_t seed) : rng(Rng(seed).next64()), seed_(seed) {}

  Rng rng;
  Stats stats;
  long failed = 0;

  void fail(uint32_t t, uint32_t det, uint32_t got, const std::string& why) {
    failed++;
    if (failed <= kMaxReports) {
      std::printf("bound: FAIL seed %" PRIu64 " T %08x det %08x bound %08x expected %08x: %s\n",
                  seed_, t, det, got, cull::bound(t, det), why.c_str());
    }
  }

  // Every bound is checked three ways: the rule bit for bit, B >= T / det and B within the
  // stated error of a positive quotient
  void check(uint32_t t, uint32_t det, uint32_t got) {
    stats.pairs++;
    if (got != cull::bound(t, det)) fail(t, det, got, "differs from the rule");

    uint32_t t_mag = t & 0x7FFFFFFFu;
    uint32_t det_mag = det & 0x7FFFFFFFu;
    bool finite = t_mag < kPosInf && det_mag < kPosInf && det_mag != 0;
    bool positive = finite && t_mag != 0 && ((t ^ det) >> 31) == 0;
    if (!positive) {
      stats.special++;
      bool legal = finite ? got == 0 : (got == 0 || got == kPosInf);
      if (!legal) fail(t, det, got, "special operands");
      return;
    }
    stats.positive++;
    if (got >> 31 || (got & 0x7FFFFFFFu) > kPosInf) {
      fail(t, det, got, "negative or NaN bound");
      return;
    }

    mpz_class mt, md, mb;
    long et, ed, eb;
    split(t_mag, mt, et);
    split(det_mag, md, ed);
    if (got == kPosInf) {
      mb = 1;
      eb = 128;
      stats.infinite++;
    } else {
      split(got, mb, eb);
      if ((got >> 23) == 0) stats.subnormal++;
    }

    // B * det >= T
    mpz_class bd = mb * md;
    if (got != kPosInf && compare_scaled(bd, eb + ed, mt, et) < 0) {
      fail(t, det, got, "below the exact quotient");
    }

    // 512 * B * det <= 515 * T + 512 * det * 2^-149
    mpz_class left = bd;
    mpz_mul_2exp(left.get_mpz_t(), left.get_mpz_t(), kErrorShift);
    long left_exp = eb + ed;
    mpz_class term_t = mt * kErrorNumerator;
    mpz_class term_d = md;
    mpz_mul_2exp(term_d.get_mpz_t(), term_d.get_mpz_t(), kErrorShift);
    long low = et < ed - 149 ? et : ed - 149;
    if (left_exp < low) low = left_exp;
    mpz_mul_2exp(left.get_mpz_t(), left.get_mpz_t(), left_exp - low);
    mpz_mul_2exp(term_t.get_mpz_t(), term_t.get_mpz_t(), et - low);
    mpz_mul_2exp(term_d.get_mpz_t(), term_d.get_mpz_t(), ed - 149 - low);
    if (cmp(left, term_t + term_d) > 0) fail(t, det, got, "above the stated error bound");

    if (got != kPosInf && (got >> 23) != 0) {
      stats.normal++;
      mpq_class ratio(bd, mt);
      mpq_class scale = 1;
      long shift = eb + ed - et;
      if (shift >= 0) {
        mpz_mul_2exp(ratio.get_num_mpz_t(), ratio.get_num_mpz_t(), shift);
      } else {
        mpz_mul_2exp(ratio.get_den_mpz_t(), ratio.get_den_mpz_t(), -shift);
      }
      ratio.canonicalize();
      double excess = mpq_class(ratio - scale).get_d();
      if (excess > stats.worst) stats.worst = excess;
    }
  }

 private:
  uint64_t seed_;
};

// Operand classes
uint32_t random_bits(Rng& rng) { return rng.next32(); }

uint32_t random_finite(Rng& rng) {
  return make_fp(rng.below(2), rng.below(255), rng.next32());
}

uint32_t random_positive(Rng& rng) {
  uint32_t field = rng.below(255);
  uint32_t fraction = rng.next32() & 0x7FFFFF;
  if (field == 0 && fraction == 0) fraction = 1;
  return make_fp(0, field, fraction);
}

uint32_t near_smallest_normal(Rng& rng) {
  static const uint32_t kFixed[] = {0x00800000u, 0x007FFFFFu, 0x00800001u, 0x00000001u,
                                    0x00400000u, 0x00FFFFFFu, 0x01000000u, 0x00000002u};
  if (rng.below(2)) return kFixed[rng.below(8)];
  return make_fp(0, rng.below(3), rng.next32());
}

uint32_t subnormal(Rng& rng) {
  uint32_t fraction = rng.next32() >> (9 + rng.below(23));
  return make_fp(0, 0, fraction ? fraction : 1);
}

// A significand at an edge of the table or of the rounding of T
uint32_t edge_fraction(Rng& rng) {
  switch (rng.below(6)) {
    case 0: return (rng.below(256) << 15);
    case 1: return (rng.below(256) << 15) | 0x7FFF;
    case 2: return (rng.below(2048) << 12);
    case 3: return (rng.below(2048) << 12) | 1;
    case 4: return 0x7FFFFF - rng.below(4096);
    default: return rng.below(4096);
  }
}

// Pairs whose quotient lands near a chosen exponent of the result
void pair_near(Rng& rng, int result_exp, uint32_t& t, uint32_t& det) {
  int det_field = 1 + int(rng.below(254));
  int t_field = det_field + result_exp + int(rng.below(3)) - 1;
  if (t_field < 1 || t_field > 254) {
    det_field = t_field < 1 ? det_field + (1 - t_field) : det_field - (t_field - 254);
    t_field = t_field < 1 ? 1 : 254;
  }
  if (det_field < 1 || det_field > 254) {
    det_field = 127;
    t_field = 127;
  }
  t = make_fp(0, uint32_t(t_field), rng.next32());
  det = make_fp(0, uint32_t(det_field), rng.next32());
}

void make_pair(Rng& rng, long n, uint32_t& t, uint32_t& det) {
  switch (n % 12) {
    case 0: t = random_bits(rng); det = random_bits(rng); break;
    case 1: t = random_finite(rng); det = random_finite(rng); break;
    case 2:
    case 3: t = random_positive(rng); det = random_positive(rng); break;
    case 4: t = random_positive(rng); det = near_smallest_normal(rng); break;
    case 5: t = subnormal(rng); det = rng.below(2) ? subnormal(rng) : random_positive(rng); break;
    case 6: t = rng.below(2) ? 0u : 0x80000000u; det = random_bits(rng); break;
    case 7: pair_near(rng, 127 + int(rng.below(3)), t, det); break;
    case 8: pair_near(rng, -126 - int(rng.below(26)), t, det); break;
    case 9: {
      // Ties: equal significands, or a power of two apart
      uint32_t fraction = edge_fraction(rng);
      det = make_fp(0, 1 + rng.below(254), fraction);
      t = make_fp(0, 1 + rng.below(254), rng.below(2) ? fraction : 0);
      break;
    }
    case 10: t = make_fp(0, 1 + rng.below(254), edge_fraction(rng));
             det = make_fp(0, 1 + rng.below(254), edge_fraction(rng)); break;
    default: {
      // Very large and very small ratios
      bool large = rng.below(2);
      t = make_fp(0, large ? 200 + rng.below(55) : rng.below(40), rng.next32());
      det = make_fp(0, large ? rng.below(40) : 200 + rng.below(55), rng.next32());
      if ((t & 0x7FFFFFFFu) == 0) t = 1;
      if ((det & 0x7FFFFFFFu) == 0) det = 1;
      break;
    }
  }
  if (rng.below(16) == 0) {
    uint32_t sign = rng.below(2) << 31;
    t ^= sign;
    det ^= sign;
  }
}

std::vector<std::pair<uint32_t, uint32_t>> directed_pairs() {
  const uint32_t kValues[] = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x007FFFFFu, 0x00800000u,
      0x00800001u, 0x3F800000u, 0xBF800000u, 0x40400000u, 0x3F7FFFFFu, 0x3F800001u,
      0x7F7FFFFFu, 0xFF7FFFFFu, 0x7F800000u, 0xFF800000u, 0x7FC00000u, 0x7F800001u,
      0xFFC00000u, 0x34000000u, 0x4B000000u, 0x3FFFFFFFu, 0x3FFFF000u, 0x3FFFF001u};
  std::vector<std::pair<uint32_t, uint32_t>> pairs;
  for (uint32_t t : kValues) {
    for (uint32_t det : kValues) pairs.push_back({t, det});
  }
  // The worked example of the specification and the overflow boundary
  pairs.push_back({0x3F800000u, 0x40400000u});
  for (uint32_t fraction = 0x7FFFF0u; fraction <= 0x7FFFFFu; fraction++) {
    pairs.push_back({make_fp(0, 254, fraction), 0x3F800000u});
    pairs.push_back({make_fp(0, 254, fraction), 0x3F7FFFFFu});
    pairs.push_back({make_fp(0, 254, fraction), 0x3F800001u});
  }
  for (int index = 0; index < 256; index++) {
    pairs.push_back({0x3F800000u, make_fp(0, 127, uint32_t(index) << 15)});
    pairs.push_back({0x3FFFFFFFu, make_fp(0, 127, (uint32_t(index) << 15) | 0x7FFF)});
    pairs.push_back({0x00000001u, make_fp(0, 127 + uint32_t(index % 3), uint32_t(index) << 15)});
  }
  return pairs;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  long count = 1000000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed+", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+pairs+", 7) == 0) count = std::strtol(argv[i] + 7, nullptr, 10);
  }

  Bench bench(seed);
  auto dut = std::make_unique<Vjrt_hit_bound>();
  std::vector<std::pair<uint32_t, uint32_t>> directed = directed_pairs();
  long total = long(directed.size()) + count;

  // Reset
  dut->clk = 0;
  dut->rst_n = 0;
  dut->s_valid = 0;
  for (int i = 0; i < 4; i++) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;

  // One pair per cycle with random gaps, checked when it leaves
  std::deque<std::pair<uint32_t, uint32_t>> in_flight;
  long sent = 0;
  long received = 0;
  long cycles = 0;
  while (received < total && bench.failed < 200) {
    bool send = sent < total && bench.rng.below(8) != 0;
    uint32_t t = 0;
    uint32_t det = 0;
    if (send) {
      if (sent < long(directed.size())) {
        t = directed[size_t(sent)].first;
        det = directed[size_t(sent)].second;
      } else {
        make_pair(bench.rng, sent, t, det);
      }
      in_flight.push_back({t, det});
    }
    dut->s_valid = send;
    dut->s_t = t;
    dut->s_det = det;
    dut->s_pass = uint32_t(sent);
    if (send) sent++;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycles++;

    if (dut->m_valid) {
      if (in_flight.empty() || dut->m_pass != uint32_t(received)) {
        bench.failed++;
        std::printf("bound: FAIL seed %" PRIu64 " output %ld out of order\n", seed, received);
        break;
      }
      bench.check(in_flight.front().first, in_flight.front().second, dut->m_bound);
      in_flight.pop_front();
      received++;
    }
    if (cycles > 4 * total + 100) {
      bench.failed++;
      std::printf("bound: FAIL seed %" PRIu64 " watchdog after %ld cycles\n", seed, cycles);
      break;
    }
  }
  dut->final();

  const Stats& s = bench.stats;
  std::printf("bound: seed %" PRIu64 ", %ld pairs (%zu directed), %ld positive quotients, "
              "%ld normal, %ld subnormal, %ld +inf, %ld special\n",
              seed, s.pairs, directed.size(), s.positive, s.normal, s.subnormal, s.infinite,
              s.special);
  std::printf("bound: largest B / q - 1 of a normal bound %.4f * 2^-10 (stated 6 * 2^-10)\n",
              s.worst * 1024.0);
  if (bench.failed != 0 || received != total) {
    std::printf("bound: FAIL seed %" PRIu64 ", %ld failures\n", seed, bench.failed);
    return 1;
  }
  std::printf("bound: PASS\n");
  return 0;
}
