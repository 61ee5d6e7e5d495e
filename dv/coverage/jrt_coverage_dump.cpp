// Coverage data of one model, one file per final() call
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void jrt_coverage_write() {
  static int count = 0;
  const char *dir = std::getenv("JRT_COVERAGE_DIR");
  if (!dir) return;

  std::string name = std::string(dir) + "/data/" + std::to_string(getpid()) + "-" +
                     std::to_string(count++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(name);

  // Forget this model's points once written. The context keeps pointers to
  // the counters of every model built in the process, and a testbench that
  // builds a model per case would otherwise write the freed counters of the
  // earlier ones into every later file.
  Verilated::threadContextp()->coveragep()->clear();
}
