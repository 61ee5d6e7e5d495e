// Instance transform unit test against the reference model's transform
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>

#include "Vjrt_inst_xform.h"
#include "jrt_kernels.h"
#include "verilated.h"

namespace {

struct Case {
  uint8_t inst[64];
  uint32_t org[3];
  uint32_t dir[3];
  uint8_t ray_mask;
  uint32_t tag;
};

uint32_t random_value(std::mt19937 &rng) {
  static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u,
                                      0x7f800000u, 0x7fc00000u, 0x00000001u, 0x7f7fffffu,
                                      0x0d800000u, 0x8d800000u};
  if (rng() % 8 == 0) return specials[rng() % 10];
  uint32_t exponent = 100 + rng() % 56;
  return (rng() & 0x80000000u) | (exponent << 23) | (rng() & 0x7fffffu);
}

void put32(uint8_t *bytes, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[i] = (uint8_t)(value >> (8 * i));
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int count = 20000;
  for (int i = 1; i < argc; ++i) {
    if (sscanf(argv[i], "+seed=%u", &seed) == 1) continue;
    if (sscanf(argv[i], "+count=%d", &count) == 1) continue;
  }
  std::mt19937 rng(seed);
  Vjrt_inst_xform *dut = new Vjrt_inst_xform;

  std::deque<Case> cases;
  for (int n = 0; n < count; ++n) {
    Case c;
    memset(c.inst, 0, sizeof(c.inst));
    for (int w = 0; w < 12; ++w) put32(c.inst + 4 * w, random_value(rng));
    if (n % 5 == 0) {
      // Tiny scale, so the object direction can fall below 2^-100
      for (int w = 0; w < 12; ++w) put32(c.inst + 4 * w, (rng() & 0x80000000u) | ((1 + rng() % 40) << 23));
    }
    uint64_t base = ((uint64_t)(rng() % 65536) << 32 | rng()) & ~0x3full;
    if (n % 7 == 0) base |= 1ull << (rng() % 6);
    if (n % 11 == 0) base |= 1ull << (48 + rng() % 16);
    for (int i = 0; i < 8; ++i) c.inst[48 + i] = (uint8_t)(base >> (8 * i));
    put32(c.inst + 56, rng());
    c.inst[60] = (uint8_t)rng();
    c.inst[61] = (uint8_t)(rng() & 0xf);
    for (int i = 0; i < 3; ++i) {
      c.org[i] = random_value(rng);
      c.dir[i] = random_value(rng);
    }
    c.ray_mask = (n % 3 == 0) ? 0xff : (uint8_t)rng();
    c.tag = n & 0x1ff;
    cases.push_back(c);
  }

  dut->clk = 0;
  dut->rst_n = 0;
  dut->s_valid = 0;
  for (int i = 0; i < 6; ++i) {
    dut->clk = !dut->clk;
    dut->eval();
  }
  dut->rst_n = 1;

  std::deque<Case> pending;
  size_t next = 0;
  int passed = 0, failed = 0;
  uint64_t cycle = 0;
  while ((next < cases.size() || !pending.empty()) && cycle < 20ull * count + 1000) {
    bool offer = next < cases.size() && (rng() % 4 != 0);
    dut->s_valid = offer;
    if (offer) {
      const Case &c = cases[next];
      dut->s_tag = c.tag;
      for (int w = 0; w < 16; ++w) {
        uint32_t word = 0;
        for (int b = 0; b < 4; ++b) word |= (uint32_t)c.inst[4 * w + b] << (8 * b);
        dut->s_inst[w] = word;
      }
      for (int i = 0; i < 3; ++i) {
        dut->s_org[i] = c.org[i];
        dut->s_dir[i] = c.dir[i];
      }
      dut->s_ray_mask = c.ray_mask;
    }
    dut->eval();
    if (offer && dut->s_ready) {
      pending.push_back(cases[next]);
      ++next;
    }
    if (dut->m_valid) {
      if (pending.empty()) {
        printf("inst: seed %u result with nothing pending\n", seed);
        ++failed;
      } else {
        Case c = pending.front();
        pending.pop_front();
        uint32_t org_out[3], dir_out[3];
        bool ok_transform = jrt::instance_transform(c.inst, c.org, c.dir, org_out, dir_out);
        bool mask_miss = (c.ray_mask & c.inst[60]) == 0;
        bool skip = !ok_transform || mask_miss;
        uint64_t base = 0;
        for (int i = 0; i < 8; ++i) base |= (uint64_t)c.inst[48 + i] << (8 * i);
        bool malformed = (base & 0x3f) != 0 || (base >> 48) != 0;
        uint32_t id = c.inst[56] | c.inst[57] << 8 | c.inst[58] << 16 | (uint32_t)c.inst[59] << 24;
        bool ok = dut->m_tag == c.tag && (bool)dut->m_skip == skip &&
                  (bool)dut->m_malformed == malformed && dut->m_inst_id == id &&
                  dut->m_inst_flags == c.inst[61] &&
                  dut->m_blas_base == (base & 0xffffffffffffull);
        if (!skip) {
          for (int i = 0; i < 3; ++i) {
            ok &= dut->m_org[i] == org_out[i];
            ok &= dut->m_dir[i] == dir_out[i];
          }
        }
        if (ok) {
          ++passed;
        } else {
          ++failed;
          if (failed < 10) {
            printf("inst: seed %u tag %u skip exp %d got %d malformed exp %d got %d\n", seed,
                   c.tag, skip, dut->m_skip, malformed, dut->m_malformed);
            printf("  expected org %08x %08x %08x dir %08x %08x %08x\n", org_out[0], org_out[1],
                   org_out[2], dir_out[0], dir_out[1], dir_out[2]);
            printf("  got      org %08x %08x %08x dir %08x %08x %08x\n", dut->m_org[0],
                   dut->m_org[1], dut->m_org[2], dut->m_dir[0], dut->m_dir[1], dut->m_dir[2]);
          }
        }
      }
    }
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    ++cycle;
  }
  if (!pending.empty() || next < cases.size()) {
    printf("inst: WATCHDOG seed %u, %zu results missing\n", seed, pending.size());
    ++failed;
  }
  printf("inst: %d passed, %d failed\n", passed, failed);
  dut->final();
  delete dut;
  return failed ? 1 : 0;
}
