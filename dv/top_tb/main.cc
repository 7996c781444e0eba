// Top-level test runner

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <string>

#include "tests.h"
#include "verilated.h"

using namespace top_tb;
namespace top_tb { const std::vector<TestCase>& mode_tests(); }
namespace top_tb { const std::vector<TestCase>& cover_tests(); }
namespace top_tb { const std::vector<TestCase>& corner_tests(); }
namespace top_tb { const std::vector<TestCase>& long_tests(); }
namespace top_tb { const std::vector<TestCase>& stress_tests(); }
namespace top_tb { const std::vector<TestCase>& tx_stop_tests(); }
namespace top_tb { const std::vector<TestCase>& tx_boundary_tests(); }
namespace top_tb { const std::vector<TestCase>& tx_start_tests(); }
namespace top_tb { const std::vector<TestCase>& tx_resume_tests(); }
namespace top_tb { const std::vector<TestCase>& probe_tests(); }
namespace top_tb { const std::vector<TestCase>& control_tests(); }
namespace top_tb { const std::vector<TestCase>& datapath_tests(); }
namespace top_tb { const std::vector<TestCase>& rx_hold_tests(); }

// Cases listed as known issues in the README
static const std::set<std::string> kExpectedFailures = {"rate_tx_z17"};

// Place a case that its file leaves unmarked. Register cases stay on the full-size build until
// they are marked, because the layout build starts with no profile on either side.
static Build placement(const TestCase& test) {
  if (test.build != Build::kUnmarked) return test.build;
  return test.name.rfind("reset_", 0) == 0 ? Build::kLayout : Build::kFull;
}

// Match a case name exactly, or every name that starts with the text before a final '*'
static bool selected(const std::string& name, const std::string& pattern) {
  if (!pattern.empty() && pattern.back() == '*') return name.compare(0, pattern.size() - 1, pattern, 0, pattern.size() - 1) == 0;
  return name == pattern;
}

int main(int argc, char** argv) {
  // Keep progress lines in order when the output goes to a file
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  Options options;
  std::string only;
  bool every_build = false;
  bool list_only = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--long")) options.long_run = true;
    if (!std::strcmp(argv[i], "--list")) list_only = true;
    if (!std::strcmp(argv[i], "--every-build")) every_build = true;
    if (!std::strncmp(argv[i], "--only=", 7)) only = argv[i] + 7;
  }

  std::vector<TestCase> cases = register_tests();
  for (const TestCase& test : traffic_tests()) cases.push_back(test);
  for (const TestCase& test : mode_tests()) cases.push_back(test);
  for (const TestCase& test : cover_tests()) cases.push_back(test);
  for (const TestCase& test : corner_tests()) cases.push_back(test);
  for (const TestCase& test : long_tests()) cases.push_back(test);
  for (const TestCase& test : stress_tests()) cases.push_back(test);
  for (const TestCase& test : tx_stop_tests()) cases.push_back(test);
  for (const TestCase& test : tx_boundary_tests()) cases.push_back(test);
  for (const TestCase& test : tx_start_tests()) cases.push_back(test);
  for (const TestCase& test : tx_resume_tests()) cases.push_back(test);
  for (const TestCase& test : probe_tests()) cases.push_back(test);
  for (const TestCase& test : control_tests()) cases.push_back(test);
  for (const TestCase& test : datapath_tests()) cases.push_back(test);
  for (const TestCase& test : rx_hold_tests()) cases.push_back(test);

  const Build here = kLayoutBuild ? Build::kLayout : Build::kFull;
  std::printf("top: %s build, %d cores, Z_MAX %d\n", kLayoutBuild ? "layout" : "full-size", kCores, kZMax);
  auto suite_start = std::chrono::steady_clock::now();
  int passed = 0;
  int failed = 0;
  int expected_failures = 0;
  int elsewhere = 0;
  int not_run = 0;
  int listed = 0;
  std::vector<std::string> failures;

  // Mutant runs end at the first unexpected failure to save time
  const bool stop_first = std::getenv("TOP_TB_STOP_FIRST") != nullptr;
  for (const TestCase& test : cases) {
    if (!only.empty() && !selected(test.name, only)) continue;
    if (placement(test) != here && !every_build) {
      ++elsewhere;
      continue;
    }
    if (!options.long_run && !test.in_ci && only.empty()) {
      std::printf("top: %s: not run in CI, it is part of the long runs\n", test.name.c_str());
      continue;
    }
    if (list_only) {
      std::printf("top: %s: would run\n", test.name.c_str());
      ++listed;
      continue;
    }
    if (stop_first && failed) {
      ++not_run;
      continue;
    }

    // Run one case on a fresh instance
    auto start = std::chrono::steady_clock::now();
    std::printf("top: %s: running\n", test.name.c_str());
    std::fflush(stdout);
    bool ok = false;
    std::string reason;
    long cycles = 0;
    try {
      Bench bench(test.name, "seed_" + test.name, argc, argv);
      bench.watchdog(options.long_run ? 10 * test.watchdog : test.watchdog);
      test.body(bench, options);
      cycles = bench.cycle;
      ok = bench.errors == 0;
      if (!ok) reason = std::to_string(bench.errors) + " check(s) failed";
    } catch (const Failure& failure) {
      reason = failure.what();
    } catch (const std::exception& error) {
      reason = std::string("exception: ") + error.what();
    }
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    bool known = kExpectedFailures.count(test.name) != 0;
    if (ok) {
      ++passed;
      std::printf("top: %s: PASS (%ld cycles, %.1f s)%s\n", test.name.c_str(), cycles, seconds,
                  known ? ", listed as an expected failure that no longer fails" : "");
    } else if (known) {
      ++expected_failures;
      std::printf("top: %s: FAIL, expected failure (known issue): %s (%.1f s)\n", test.name.c_str(), reason.c_str(),
                  seconds);
    } else {
      ++failed;
      failures.push_back(test.name);
      std::printf("top: %s: FAIL: %s (%.1f s)\n", test.name.c_str(), reason.c_str(), seconds);
    }
    std::fflush(stdout);
  }

  // Name the cases a pattern picks without running them
  if (list_only) {
    std::printf("top: %d case(s) listed%s\n", listed, elsewhere ? ", more on the other build" : "");
    return listed ? 0 : 1;
  }

  double suite_seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - suite_start).count();
  if (elsewhere)
    std::printf("top: %d case(s) belong to the %s build (make %s)\n", elsewhere, kLayoutBuild ? "full-size" : "layout",
                kLayoutBuild ? "test-top" : "test-top-layout");
  std::printf("top: cases took %.0f s\n", suite_seconds);
  for (const std::string& name : failures) std::printf("top: failed: %s\n", name.c_str());
  std::string tail;
  if (expected_failures) tail += ", " + std::to_string(expected_failures) + " expected failures";
  if (not_run) tail += ", " + std::to_string(not_run) + " not run after the first failure";
  std::printf("top: %d passed, %d failed%s\n", passed, failed, tail.c_str());
  if (passed + failed + expected_failures == 0) {
    std::printf("top: no case ran on this build\n");
    return 1;
  }
  return failed ? 1 : 0;
}
