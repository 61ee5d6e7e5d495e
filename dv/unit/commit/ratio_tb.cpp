// Exact ratio compare alone: signed quotients of every class through jrt_hit_ratio, each
// order checked against GMP rationals
#include <gmpxx.h>

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <vector>

#include "Vjrt_hit_ratio.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 3;
constexpr int kMaxReports = 12;
constexpr uint32_t kPosInf = 0x7F800000u;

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

// Finite FP32 as an exact rational
mpq_class exact(uint32_t bits) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  mpq_class value(field ? (fraction | 0x800000u) : fraction);
  int exponent = field ? int(field) - 150 : -149;
  if (exponent >= 0) {
    mpz_mul_2exp(value.get_num_mpz_t(), value.get_num_mpz_t(), exponent);
  } else {
    mpz_mul_2exp(value.get_den_mpz_t(), value.get_den_mpz_t(), -exponent);
  }
  value.canonicalize();
  return (bits >> 31) ? mpq_class(-value) : value;
}

// A quotient as a class (-1 for -inf, 0 finite, 1 for +inf) and a finite value
struct Quotient {
  int infinite;
  mpq_class value;
};

Quotient quotient(uint32_t num, uint32_t den) {
  Quotient q{0, mpq_class(0)};
  uint32_t magnitude = num & 0x7FFFFFFFu;
  if (magnitude == 0) return q;
  bool negative = ((num ^ den) >> 31) != 0;
  if (magnitude == kPosInf) {
    q.infinite = negative ? -1 : 1;
    return q;
  }
  q.value = exact(num) / exact(den);
  return q;
}

int order(const Quotient& a, const Quotient& b) {
  if (a.infinite != b.infinite) return a.infinite < b.infinite ? -1 : 1;
  if (a.infinite != 0) return 0;
  return cmp(a.value, b.value) < 0 ? -1 : (cmp(a.value, b.value) > 0 ? 1 : 0);
}

struct Item {
  uint32_t a_num, a_den, b_num, b_den;
};

// Numerators of every class, denominators finite and nonzero
uint32_t numerator(Rng& rng) {
  uint32_t sign = rng.below(2);
  switch (rng.below(8)) {
    case 0: return make_fp(sign, 0, 0);
    case 1: return make_fp(sign, 0xFF, 0);
    case 2: return make_fp(sign, 0, rng.next32() >> rng.below(23));
    default: return make_fp(sign, 1 + rng.below(254), rng.next32());
  }
}

uint32_t denominator(Rng& rng) {
  uint32_t sign = rng.below(2);
  uint32_t value = rng.below(4) == 0 ? make_fp(sign, 0, rng.next32() >> rng.below(23))
                                     : make_fp(sign, 1 + rng.below(254), rng.next32());
  return (value & 0x7FFFFFFFu) ? value : (value | 1);
}

// b shares a's quotient, or lies an ulp or an exponent step away, so the near path is taken
Item near_pair(Rng& rng) {
  Item item;
  item.a_num = numerator(rng);
  item.a_den = denominator(rng);
  uint32_t scale = rng.below(3);
  uint32_t num_field = (item.a_num >> 23) & 0xFF;
  uint32_t den_field = (item.a_den >> 23) & 0xFF;
  item.b_num = item.a_num;
  item.b_den = item.a_den;
  if (num_field > 2 && num_field < 253 && den_field > 2 && den_field < 253) {
    item.b_num = item.a_num + (scale << 23);
    item.b_den = item.a_den + (scale << 23);
  }
  if (rng.below(2)) item.b_num += rng.below(3) - 1;
  if (rng.below(2)) item.b_den += rng.below(3) - 1;
  if (rng.below(2)) {
    item.b_num ^= 0x80000000u;
    item.b_den ^= 0x80000000u;
  }
  if ((item.b_den & 0x7FFFFFFFu) == 0 || (item.b_den & 0x7F800000u) == kPosInf) item.b_den = item.a_den;
  if ((item.b_num & 0x7FFFFFFFu) > kPosInf) item.b_num = item.a_num;
  return item;
}

std::vector<Item> directed_items() {
  const uint32_t kNums[] = {0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x007FFFFFu,
                            0x00800000u, 0x3F800000u, 0xBF800000u, 0x40400000u, 0xC0400000u,
                            0x7F7FFFFFu, 0xFF7FFFFFu, 0x7F800000u, 0xFF800000u};
  const uint32_t kDens[] = {0x3F800000u, 0xBF800000u, 0x00000001u, 0x80000001u,
                            0x40400000u, 0xC0400000u, 0x7F7FFFFFu};
  std::vector<Item> items;
  for (uint32_t a_num : kNums) {
    for (uint32_t a_den : kDens) {
      for (uint32_t b_num : kNums) {
        items.push_back({a_num, a_den, b_num, 0x3F800000u});
        items.push_back({a_num, a_den, b_num, 0xBF800000u});
      }
    }
  }
  // Both quotients negative and one ulp apart, both orders
  items.push_back({0xBF800001u, 0x3F800000u, 0xBF800000u, 0x3F800000u});
  items.push_back({0xBF800000u, 0x3F800000u, 0x3F800001u, 0xBF800000u});
  items.push_back({0x40400000u, 0xC0400000u, 0x3F800000u, 0xBF800000u});
  return items;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  long count = 200000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed+", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+pairs+", 7) == 0) count = std::strtol(argv[i] + 7, nullptr, 10);
  }
  Rng rng(Rng(seed).next64());
  std::vector<Item> items = directed_items();
  size_t directed = items.size();
  for (long n = 0; n < count; n++) {
    if (n % 2) {
      items.push_back(near_pair(rng));
    } else {
      items.push_back({numerator(rng), denominator(rng), numerator(rng), denominator(rng)});
    }
  }

  auto dut = std::make_unique<Vjrt_hit_ratio>();
  std::deque<Item> in_flight;
  long failed = 0;
  long counts[3][3] = {};
  long both_negative = 0;

  // One pair per cycle, the order read three edges later
  for (size_t cycle = 0; cycle + 1 < items.size() + kLatency; cycle++) {
    if (cycle < items.size()) {
      const Item& item = items[cycle];
      dut->s_a_num = item.a_num;
      dut->s_a_den = item.a_den;
      dut->s_b_num = item.b_num;
      dut->s_b_den = item.b_den;
      in_flight.push_back(item);
    }
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    if (cycle + 1 < size_t(kLatency)) continue;

    Item item = in_flight.front();
    in_flight.pop_front();
    dut->clk = 0;
    dut->eval();
    Quotient a = quotient(item.a_num, item.a_den);
    Quotient b = quotient(item.b_num, item.b_den);
    int expected = order(a, b);
    bool a_negative = a.infinite < 0 || (a.infinite == 0 && sgn(a.value) < 0);
    bool b_negative = b.infinite < 0 || (b.infinite == 0 && sgn(b.value) < 0);
    if (a_negative && b_negative) both_negative++;
    counts[expected + 1][a_negative ? 0 : 1]++;
    bool lt = dut->m_lt;
    bool eq = dut->m_eq;
    if (lt != (expected < 0) || eq != (expected == 0)) {
      failed++;
      if (failed <= kMaxReports) {
        std::printf("ratio: FAIL seed %" PRIu64 " %08x/%08x vs %08x/%08x lt %d eq %d, expected %s\n",
                    seed, item.a_num, item.a_den, item.b_num, item.b_den, lt, eq,
                    expected < 0 ? "less" : (expected == 0 ? "equal" : "greater"));
      }
    }
  }
  dut->final();

  std::printf("ratio: seed %" PRIu64 ", %zu pairs (%zu directed), %ld less, %ld equal, "
              "%ld greater, %ld with both quotients negative\n",
              seed, items.size(), directed, counts[0][0] + counts[0][1], counts[1][0] + counts[1][1],
              counts[2][0] + counts[2][1], both_negative);
  if (failed != 0) {
    std::printf("ratio: FAIL seed %" PRIu64 ", %ld failures\n", seed, failed);
    return 1;
  }
  std::printf("ratio: PASS\n");
  return 0;
}
