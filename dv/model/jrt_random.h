// Seeded generator shared by the model tools and the scene generator
#ifndef JRT_RANDOM_H
#define JRT_RANDOM_H

#include <cstdint>

namespace jrt {

// splitmix64, so a seed gives the same stream on every host
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}

  uint64_t next64() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  uint32_t next32() { return uint32_t(next64() >> 32); }

  uint32_t below(uint32_t bound) { return uint32_t((next64() >> 32) % bound); }

  // Uniform in [0, 1), built from integer bits
  double unit() { return double(next64() >> 11) * (1.0 / 9007199254740992.0); }

  double range(double low, double high) { return low + (high - low) * unit(); }

 private:
  uint64_t state_;
};

}  // namespace jrt

#endif
