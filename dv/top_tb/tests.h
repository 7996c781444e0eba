// Top-level test list

#ifndef CZF_TOP_TESTS_H
#define CZF_TOP_TESTS_H

#include <string>
#include <vector>

#include "bench.h"

namespace top_tb {

struct Options {
  bool long_run = false;
};

// Build a case runs on; an unmarked case is placed by its name in the runner
enum class Build { kUnmarked, kFull, kLayout };

struct TestCase {
  std::string name;
  void (*body)(Bench&, const Options&);
  bool in_ci;
  long watchdog;
  Build build = Build::kUnmarked;
};

const std::vector<TestCase>& register_tests();
const std::vector<TestCase>& traffic_tests();

// Transmit runs from the line bit of each enable, checked against the model
struct StoppedSuperframe {
  int run;
  int profile;
  long start;
};
std::vector<StoppedSuperframe> check_stopped_runs(Bench& b, const std::vector<const czf::Profile*>& candidates,
                                                  const czf::FramerSettings& framer, const std::vector<long>& starts,
                                                  const std::string& label);
czf::Profile read_profile_file(Bench& b, const std::string& path);

}  // namespace top_tb

#endif
