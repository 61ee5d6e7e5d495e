// Writes soft-float, ratio-compare and culling-bound vectors for the outside checkers
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "jrt_kernels.h"
#include "jrt_random.h"
#include "jrt_softfloat.h"

namespace {

const uint32_t kSpecials[] = {
    0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
    0xFFC00001u, 0x7F800001u, 0x00000001u, 0x80000001u, 0x007FFFFFu,
    0x807FFFFFu, 0x00800000u, 0x80800000u, 0x7F7FFFFFu, 0xFF7FFFFFu,
    0x3F800000u, 0xBF800000u, 0x3F800001u, 0x3F7FFFFFu, 0x00400000u,
};

uint32_t random_operand(jrt::Random &rng) {
  switch (rng.below(8)) {
    case 0:
      return kSpecials[rng.below(sizeof kSpecials / sizeof kSpecials[0])];
    case 1:
      return (rng.next32() & 0x807FFFFFu);
    case 2: {
      uint32_t field = 1 + rng.below(12);
      return (rng.next32() & 0x807FFFFFu) | (field << 23);
    }
    case 3: {
      uint32_t field = 243 + rng.below(12);
      return (rng.next32() & 0x807FFFFFu) | (field << 23);
    }
    case 4: {
      uint32_t field = 100 + rng.below(56);
      return (rng.next32() & 0x807FFFFFu) | (field << 23);
    }
    default:
      return rng.next32();
  }
}

// Second operand related to the first, to reach cancellation and ties
uint32_t related_operand(jrt::Random &rng, uint32_t a) {
  switch (rng.below(6)) {
    case 0:
      return a ^ 0x80000000u;
    case 1:
      return (a ^ 0x80000000u) + (rng.next32() & 0xFF) - 0x80;
    case 2:
      return a + (rng.next32() & 0x3) - 1;
    case 3: {
      int32_t field = int32_t((a >> 23) & 0xFF) - int32_t(rng.below(30));
      if (field < 0) field = 0;
      return (a & 0x80000000u) | (uint32_t(field) << 23) | (rng.next32() & 0x7FFFFFu);
    }
    case 4:
      return ((a & 0xFF800000u) ^ (rng.next32() & 0x80000000u)) | (rng.next32() & 0x7u);
    default:
      return random_operand(rng);
  }
}

void put(FILE *out, uint32_t value) {
  unsigned char bytes[4] = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16),
                            uint8_t(value >> 24)};
  fwrite(bytes, 1, 4, out);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 6) {
    fprintf(stderr, "usage: %s seed count fp_out ratio_out cull_out\n", argv[0]);
    return 2;
  }
  uint64_t seed = strtoull(argv[1], nullptr, 0);
  long count = strtol(argv[2], nullptr, 0);
  FILE *fp_out = fopen(argv[3], "wb");
  FILE *ratio_out = fopen(argv[4], "wb");
  FILE *cull_out = fopen(argv[5], "wb");
  if (!fp_out || !ratio_out || !cull_out) {
    fprintf(stderr, "cannot open outputs\n");
    return 2;
  }

  // Records of op, mode, a, b, result; ops 0 add, 1 sub, 2 mul, 3 div
  jrt::Random rng(seed);
  for (uint32_t op = 0; op < 4; op++) {
    for (uint32_t mode = 0; mode < 3; mode++) {
      jrt::RoundingMode rm = jrt::RoundingMode(mode);
      for (long i = 0; i < count; i++) {
        uint32_t a = random_operand(rng);
        uint32_t b = rng.below(3) == 0 ? related_operand(rng, a) : random_operand(rng);
        uint32_t result = 0;
        switch (op) {
          case 0: result = jrt::fp_add(a, b, rm); break;
          case 1: result = jrt::fp_sub(a, b, rm); break;
          case 2: result = jrt::fp_mul(a, b, rm); break;
          default: result = jrt::fp_div(a, b, rm); break;
        }
        put(fp_out, op);
        put(fp_out, mode);
        put(fp_out, a);
        put(fp_out, b);
        put(fp_out, result);
      }
    }
  }

  // Ratio compares on finite operands with nonzero det, plus infinite T
  for (long i = 0; i < count; i++) {
    uint32_t operands[4];
    for (int k = 0; k < 4; k++) {
      do {
        operands[k] = random_operand(rng);
      } while (jrt::fp_is_nan(operands[k]) || jrt::fp_is_inf(operands[k]) ||
               ((k & 1) && jrt::fp_is_zero(operands[k])));
    }
    if (rng.below(4) == 0) {
      // Scaled copies give equal ratios
      uint32_t factor = 0x3F800000u + (rng.below(64) << 23);
      uint32_t scaled_t = jrt::mul_rne(operands[0], factor);
      uint32_t scaled_det = jrt::mul_rne(operands[1], factor);
      if (jrt::fp_is_finite(scaled_t) && jrt::fp_is_finite(scaled_det)) {
        operands[2] = scaled_t;
        operands[3] = scaled_det;
        if (rng.below(2) && !jrt::fp_is_zero(scaled_t)) operands[2] += rng.below(3) - 1;
      }
    }
    if (rng.below(64) == 0) operands[2] = rng.below(2) ? jrt::kPosInf : jrt::kNegInf;
    int order = jrt::compare_ratio(operands[0], operands[1], operands[2], operands[3]);
    for (uint32_t value : operands) put(ratio_out, value);
    put(ratio_out, uint32_t(int32_t(order)));
  }

  // Culling bounds, mostly positive quotients, with det near the table's steps
  for (long i = 0; i < count; i++) {
    uint32_t t_num = random_operand(rng);
    uint32_t det = rng.below(3) == 0 ? related_operand(rng, t_num) : random_operand(rng);
    switch (rng.below(4)) {
      case 0: {
        uint32_t step = (rng.below(256) << 15) + (rng.below(2) ? 0 : 0x7FFFu);
        det = (det & 0xFF800000u) | (step & 0x7FFFFFu);
        break;
      }
      case 1:
        det = (det & 0x7FFFFFFFu) | (t_num & 0x80000000u);
        break;
      default:
        break;
    }
    put(cull_out, t_num);
    put(cull_out, det);
    put(cull_out, jrt::cull_bound(t_num, det));
  }

  fclose(fp_out);
  fclose(ratio_out);
  fclose(cull_out);
  return 0;
}
