// Setup unit test: records against the reference model's setup kernel
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vtb_setup.h"
#include "jrt_kernels.h"
#include "verilated.h"

namespace {

struct Ray {
  uint32_t org[3];
  uint32_t dir[3];
};

uint32_t field(const VlWide<3> &w, int i) { return w[i]; }

void put(VlWide<3> &w, const uint32_t v[3]) {
  for (int i = 0; i < 3; ++i) w[i] = v[i];
}

uint32_t random_component(std::mt19937 &rng) {
  static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x00000001u, 0x807fffffu,
                                      0x00800000u, 0x3f800000u, 0xbf800000u, 0x7f7fffffu,
                                      0xff7fffffu, 0x1e800000u, 0x9e800000u, 0x3f800001u};
  switch (rng() % 6) {
    case 0:
      return specials[rng() % (sizeof(specials) / sizeof(specials[0]))];
    case 1: {
      // Finite value of any exponent
      uint32_t exponent = 1 + rng() % 254;
      return (rng() & 0x80000000u) | (exponent << 23) | (rng() & 0x7fffffu);
    }
    default: {
      // Unit-scale direction
      uint32_t exponent = 120 + rng() % 8;
      return (rng() & 0x80000000u) | (exponent << 23) | (rng() & 0x7fffffu);
    }
  }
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
  Vtb_setup *dut = new Vtb_setup;

  std::vector<Ray> rays;
  // Directed: axis-parallel, ties, negative dominant axis, subnormal components
  const uint32_t one = 0x3f800000u, mone = 0xbf800000u, two = 0x40000000u;
  const uint32_t directed[][3] = {
      {one, 0, 0},          {0, one, 0},          {0, 0, one},         {mone, 0, 0},
      {0, mone, 0},         {0, 0, mone},         {one, one, one},     {mone, one, mone},
      {one, mone, one},     {0x80000000u, 0, one}, {one, 0x00000001u, 0}, {0x807fffffu, two, 0},
      {two, 0x3fffffffu, two}, {0x00400000u, 0x00400000u, one}, {mone, mone, 0x80000000u}};
  for (auto &d : directed) {
    Ray r;
    for (int i = 0; i < 3; ++i) {
      r.org[i] = 0x3f000000u;
      r.dir[i] = d[i];
    }
    rays.push_back(r);
  }
  while ((int)rays.size() < count) {
    Ray r;
    for (int i = 0; i < 3; ++i) {
      r.org[i] = random_component(rng);
      r.dir[i] = random_component(rng);
    }
    rays.push_back(r);
  }

  // Every request vector of the entry pick: the lowest free entry
  int pick_errors = 0;
  for (uint32_t request = 0; request < 256; ++request) {
    dut->s_pick_request = request;
    dut->eval();
    bool found = request != 0;
    uint32_t lowest = found ? uint32_t(__builtin_ctz(request)) : 0;
    bool ok = dut->m_pick_found == found && (!found || dut->m_pick_index == lowest);
    if (!ok && ++pick_errors < 5) {
      printf("setup: pick of request %02x gave entry %u found %u, expected entry %u found %d\n",
             request, dut->m_pick_index, dut->m_pick_found, lowest, int(found));
    }
  }
  dut->s_pick_request = 0;

  dut->clk = 0;
  dut->rst_n = 0;
  dut->s_valid = 0;
  dut->m_ready = 0;
  for (int i = 0; i < 6; ++i) {
    dut->clk = !dut->clk;
    dut->eval();
  }

  std::map<uint32_t, size_t> in_flight;  // tag -> ray index
  size_t next = 0;
  int passed = pick_errors ? 0 : 1, failed = pick_errors ? 1 : 0;
  printf("setup: %s entry pick, 256 request vectors, %d wrong\n", pick_errors ? "FAIL" : "pass",
         pick_errors);
  uint64_t cycle = 0, watchdog = 0;
  uint32_t next_tag = 0;

  while ((next < rays.size() || !in_flight.empty()) && watchdog < 5000) {
    // Drive inputs before the rising edge
    bool offer = next < rays.size() && in_flight.size() < 512 && (rng() % 4 != 0) &&
                 in_flight.find(next_tag) == in_flight.end();
    dut->rst_n = 1;
    dut->s_valid = offer;
    if (offer) {
      dut->s_tag = next_tag;
      put(dut->s_org, rays[next].org);
      put(dut->s_dir, rays[next].dir);
    }
    dut->m_ready = (rng() % 3) != 0;
    dut->eval();
    bool accepted = offer && dut->s_ready;
    bool taken = dut->m_valid && dut->m_ready;
    if (taken) {
      uint32_t tag = dut->m_tag;
      auto it = in_flight.find(tag);
      if (it == in_flight.end()) {
        printf("setup: seed %u unexpected tag %u\n", seed, tag);
        ++failed;
      } else {
        const Ray &r = rays[it->second];
        jrt::SetupRecord e = jrt::setup(r.org, r.dir);
        uint32_t axes = dut->m_axes;
        bool ok = true;
        for (int i = 0; i < 3; ++i) {
          ok &= field(dut->m_org, i) == e.org[i];
          ok &= field(dut->m_dir, i) == e.dir[i];
          ok &= field(dut->m_inv, i) == e.inv[i];
        }
        ok &= (int)(axes & 3) == e.kx && (int)((axes >> 2) & 3) == e.ky &&
              (int)((axes >> 4) & 3) == e.kz;
        ok &= field(dut->m_shear, 0) == e.sx && field(dut->m_shear, 1) == e.sy &&
              field(dut->m_shear, 2) == e.sz;
        if (ok) {
          ++passed;
        } else {
          ++failed;
          if (failed < 10) {
            printf("setup: seed %u ray %zu dir %08x %08x %08x\n", seed, it->second, r.dir[0],
                   r.dir[1], r.dir[2]);
            printf("  expected inv %08x %08x %08x axes %d%d%d shear %08x %08x %08x\n", e.inv[0],
                   e.inv[1], e.inv[2], e.kx, e.ky, e.kz, e.sx, e.sy, e.sz);
            printf("  got      inv %08x %08x %08x axes %u%u%u shear %08x %08x %08x\n",
                   field(dut->m_inv, 0), field(dut->m_inv, 1), field(dut->m_inv, 2), axes & 3,
                   (axes >> 2) & 3, (axes >> 4) & 3, field(dut->m_shear, 0),
                   field(dut->m_shear, 1), field(dut->m_shear, 2));
          }
        }
        in_flight.erase(it);
      }
      watchdog = 0;
    }
    if (accepted) {
      in_flight[next_tag] = next;
      ++next;
      next_tag = (next_tag + 1) & 0x1ff;
      watchdog = 0;
    }
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    ++cycle;
    ++watchdog;
  }
  if (watchdog >= 5000) {
    printf("setup: WATCHDOG seed %u, %zu rays outstanding after cycle %lu\n", seed,
           in_flight.size(), (unsigned long)cycle);
    ++failed;
  }
  printf("setup: %zu rays in %lu cycles (%.3f rays per cycle)\n", rays.size(),
         (unsigned long)cycle, (double)rays.size() / cycle);
  printf("setup: %d passed, %d failed\n", passed, failed);
  dut->final();
  delete dut;
  return failed ? 1 : 0;
}
