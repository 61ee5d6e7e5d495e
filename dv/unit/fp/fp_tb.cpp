// Drives one vector per clock into fp_tb and checks every output against the file.
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vfp_tb.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 2;
constexpr int kMaxReports = 20;
const char* const kModeNames[] = {"RNE", "RDN", "RUP", "RM3"};

struct Vector {
  long seed;
  std::string mix;
  uint32_t a;
  uint32_t b;
  unsigned sub;
  unsigned rm;
  uint32_t first;
  uint32_t second;
  uint32_t product;
  unsigned flags;
  uint32_t min_value;
  uint32_t max_value;
  uint32_t bound_product;
};

bool read_vectors(const char* path, std::vector<Vector>& vectors) {
  FILE* file = std::fopen(path, "r");
  if (!file) {
    std::fprintf(stderr, "fp: cannot open %s\n", path);
    return false;
  }
  char mix[32];
  Vector v;
  while (std::fscanf(file, "%ld %31s %" SCNx32 " %" SCNx32 " %u %u %" SCNx32 " %" SCNx32
                     " %" SCNx32 " %x %" SCNx32 " %" SCNx32 " %" SCNx32,
                     &v.seed, mix, &v.a, &v.b, &v.sub, &v.rm, &v.first, &v.second,
                     &v.product, &v.flags, &v.min_value, &v.max_value, &v.bound_product) == 13) {
    v.mix = mix;
    vectors.push_back(v);
  }
  std::fclose(file);
  return true;
}

long passed = 0;
long failed = 0;

void check(const Vector& v, size_t index, const char* op, uint32_t expected, uint32_t got) {
  if (expected == got) {
    ++passed;
    return;
  }
  if (++failed <= kMaxReports) {
    std::printf("fp: FAIL seed=%ld case=%zu mix=%s op=%s rm=%s a=%08x b=%08x expected=%08x got=%08x\n",
                v.seed, index, v.mix.c_str(), op, kModeNames[v.rm & 3], v.a, v.b, expected, got);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Keep running after an assertion fires so that the summary line is still printed
  context->fatalOnError(false);
  const char* path = nullptr;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] != '+') path = argv[i];
  }
  std::vector<Vector> vectors;
  if (!path || !read_vectors(path, vectors) || vectors.empty()) {
    std::printf("fp: 0 passed, 1 failed (no vectors)\n");
    return 1;
  }

  auto tb = std::make_unique<Vfp_tb>(context.get());
  tb->clk = 0;
  tb->eval();

  for (size_t cycle = 0; cycle < vectors.size() + kLatency; ++cycle) {
    if (cycle < vectors.size()) {
      const Vector& v = vectors[cycle];
      tb->a = v.a;
      tb->b = v.b;
      tb->sub = v.sub;
      tb->rm = v.rm;
      tb->eval();

      // Compare and min/max are combinational
      unsigned flags = tb->lt | tb->eq << 1 | tb->le << 2 | tb->unordered << 3;
      check(v, cycle, "cmp", v.flags, flags);
      check(v, cycle, "min", v.min_value, tb->min_value);
      check(v, cycle, "max", v.max_value, tb->max_value);
    }

    tb->clk = 1;
    tb->eval();
    tb->clk = 0;
    tb->eval();

    // Results of the vector presented kLatency - 1 cycles before this edge
    if (cycle + 1 >= kLatency && cycle + 1 - kLatency < vectors.size()) {
      size_t index = cycle + 1 - kLatency;
      const Vector& v = vectors[index];
      check(v, index, v.sub ? "sub" : "add", v.first, tb->y_first);
      check(v, index, v.sub ? "add" : "sub", v.second, tb->y_second);
      check(v, index, "mul", v.product, tb->y_product);
      check(v, index, "boundmul", v.bound_product, tb->y_bound_product);
    }
  }

  tb->final();
  if (context->gotError()) {
    std::printf("fp: FAIL assertion failures reported above\n");
    ++failed;
  }
  std::printf("fp: %ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
