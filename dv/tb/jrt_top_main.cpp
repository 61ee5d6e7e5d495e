// Entry point of the top-level model: one build runs the tests and the measurements
#include <cstring>
#include <string>

int jrt_top_tests_main(int argc, char **argv);
int jrt_measure_main(int argc, char **argv);

int main(int argc, char **argv) {
  static const char *const kMeasurements[] = {"fairness", "share",      "saturated", "isolation", "isolation-smoke",
                                              "wait",     "throughput", "parked",    "instances"};
  std::string which;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) which = argv[i] + 6;
  }
  for (const char *name : kMeasurements) {
    if (which == name) return jrt_measure_main(argc, argv);
  }
  return jrt_top_tests_main(argc, argv);
}
