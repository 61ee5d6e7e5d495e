// Entry point of the top-level model: one build runs the tests and the measurements
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <string>

int jrt_top_tests_main(int argc, char **argv);
int jrt_measure_main(int argc, char **argv);
int jrt_setup_test(const char *which, uint64_t seed, int argc, char **argv);
extern const char *const kSetupTests[];
int jrt_held_test(const char *which, uint64_t seed, int argc, char **argv);
extern const char *const kHeldTests[];
int jrt_stage_test(const std::string &which, uint64_t seed, int argc, char **argv);
int jrt_deep_room_test(const std::string &which, uint64_t seed, int argc, char **argv);

int main(int argc, char **argv) {
  static const char *const kMeasurements[] = {
      "fairness",        "share",        "saturated",          "isolation",
      "isolation-smoke", "wait",         "throughput",         "parked",
      "instances",       "fair-sixteen", "fair-sixteen-small", "fairness-sixteen"};
  static const struct {
    const char *name;
    uint64_t seed;
  } kStageTests[] = {{"stage-weights", 61}, {"stage-cold", 62},   {"stage-landing", 63}, {"stage-reissue", 64},
                     {"stage-change", 65},  {"stage-lower", 67}, {"stage-capone", 66}};
  static const struct {
    const char *name;
    uint64_t seed;
  } kDeepRoomTests[] = {{"deep-room-one", 3}, {"deep-room-wait", 3}};
  std::string which;
  uint64_t seed = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) which = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  for (const auto &test : kStageTests) {
    if (which == test.name) return jrt_stage_test(which, seed ? seed : test.seed, argc, argv);
  }
  for (const auto &test : kDeepRoomTests) {
    if (which == test.name) return jrt_deep_room_test(which, seed ? seed : test.seed, argc, argv);
  }
  for (const char *name : kMeasurements) {
    if (which == name) return jrt_measure_main(argc, argv);
  }
  for (const char *const *name = kSetupTests; *name; name++) {
    if (which == *name) return jrt_setup_test(*name, seed, argc, argv) == 0 ? 0 : 1;
  }
  for (const char *const *name = kHeldTests; *name; name++) {
    if (which == *name) return jrt_held_test(*name, seed, argc, argv) == 0 ? 0 : 1;
  }
  return jrt_top_tests_main(argc, argv);
}
