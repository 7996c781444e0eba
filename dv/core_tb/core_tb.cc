// Decoder core testbench

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "core_harness.h"
#include "core_profiles.h"
#include "czf_default_code.h"
#include "czf_model.h"
#include "verilated.h"

using namespace core_tb;

namespace {

// Cases that fail against the current core, each with its reason
const std::map<std::string, std::string> kKnownIssues = {};

constexpr long kWatchdog = 3000;

std::string join(const std::vector<long>& values) {
  std::ostringstream out;
  for (size_t i = 0; i < values.size(); i++) out << (i ? " " : "") << values[i];
  return out.str();
}

// Write a codeword in one burst, then commit and release it without delay
void without_delays(Job& job) {
  job.write = WritePattern::kBurst;
  job.commit_delay = 0;
  job.release_delay = 0;
}

// Sum of the layer widths, the largest lane share of each layer
int width_total(const czf::Profile& profile) {
  int total = 0;
  for (int position = 0; position < profile.mb; position++) {
    int row = profile.order[position];
    std::vector<int> count(kLanes, 0);
    for (int e = 0; e < profile.weight[row]; e++) count[profile.entry[row][e].column % kLanes]++;
    total += *std::max_element(count.begin(), count.end());
  }
  return total;
}

// Base profile of the suite, the default code or, on the reduced core, a fixed code of the smallest size
czf::Profile base_profile() {
  if (!kReducedSize) return czf::default_profile();
  czf::Rng rng(seed_of("seed_reduced_base_profile"));
  return profile_smallest(rng, 8, 1);
}

// Second profile for switches, with another Z where the core allows one
czf::Profile other_profile(czf::Rng& rng) { return kReducedSize ? profile_smallest(rng, 8, 1) : profile_z17_shift16(rng); }

// Z of the codes with one column word, where the unload is a single read
constexpr int kShortZ = kReducedSize ? 16 : 64;

class Suite {
 public:
  Suite(VerilatedContext* context, bool long_run)
      : harness_(context, seed_of("seed_core_harness")), base_(base_profile()), long_run_(long_run) {}

  int run();
  int run_full();
  int run_reduced();
  int finish();

 private:
  struct Outcome {
    std::vector<std::string> failures;
    std::string detail;
    void fail(const std::string& text) { failures.push_back(text); }
  };

  using Body = std::function<void(Outcome&)>;
  void run_case(const std::string& name, const Body& body);

  // Jobs against the reference model
  Job make_job(const std::string& name, const czf::Profile& profile, const czf::Llrs& llr, czf::Rng& rng);
  std::vector<Job> run_jobs(Outcome& outcome, std::vector<Job> jobs, long watchdog = kWatchdog);
  bool load(Outcome& outcome, const czf::Profile& profile, const std::string& what);
  std::string summary(const std::vector<Job>& jobs);
  void check_timing(Outcome& outcome, const czf::Profile& profile, czf::Rng& rng);
  std::vector<long> pulses_between(long from, long to);

  // Cases
  void case_awgn(const std::string& name, double ebn0_db);
  void case_profile(const std::string& name, const czf::Profile& profile, int codewords, bool timing);
  void case_all_zero();
  void case_random_profiles();
  void case_early_stop();
  void case_early_stop_16_layers();
  void case_limit_corrected_late();
  void case_limit_uncorrectable();
  void case_idle_short_unload();
  void case_check_beside_next_decode();
  void case_check_short_unload_back_to_back();
  void case_switch_after_limit();
  void case_output_held();
  void case_switch_during_unload();
  void case_reset();
  void case_targets();
  void case_reference_cross_check();
  void case_smallest_profiles();

  CoreHarness harness_;
  czf::Profile base_;
  bool long_run_;
  int passed_ = 0;
  int failed_ = 0;
  int expected_ = 0;
  int cross_checks_ = 0;
  long late_core_time_ = -1;
  long late_check_time_ = -1;
  std::vector<std::string> cross_failures_;
};

void Suite::run_case(const std::string& name, const Body& body) {
  Outcome outcome;
  harness_.take_errors();
  harness_.hold_release(false);
  harness_.reset(3);
  try {
    body(outcome);
  } catch (const std::exception& caught) {
    outcome.fail(std::string("exception: ") + caught.what());
  }
  for (const auto& text : harness_.take_errors()) outcome.fail(text);
  harness_.hold_release(false);

  bool ok = outcome.failures.empty();
  auto known = kKnownIssues.find(name);
  const char* verdict = ok ? "PASS" : "FAIL";
  if (!ok && known != kKnownIssues.end()) {
    verdict = "XFAIL";
    expected_++;
  } else if (ok) {
    passed_++;
  } else {
    failed_++;
  }
  std::printf("%s %s: %s\n", verdict, name.c_str(), outcome.detail.c_str());
  if (ok && known != kKnownIssues.end()) std::printf("  note: listed as a known issue but passed\n");
  if (!ok && known != kKnownIssues.end()) std::printf("  known issue: %s\n", known->second.c_str());
  for (size_t i = 0; i < outcome.failures.size() && i < 12; i++) std::printf("  %s\n", outcome.failures[i].c_str());
  if (outcome.failures.size() > 12) std::printf("  ... %zu more\n", outcome.failures.size() - 12);
  std::fflush(stdout);
}

Job Suite::make_job(const std::string& name, const czf::Profile& profile, const czf::Llrs& llr, czf::Rng& rng) {
  Job job;
  job.name = name;
  job.llr = llr;
  job.expect = czf::decode(profile, llr);
  job.tag = harness_.next_tag();
  job.cw_index = below(rng, 8);
  job.align_len = job.cw_index == 0 ? 32 + below(rng, 97) : 0;
  job.write = static_cast<WritePattern>(below(rng, 3));
  job.read = static_cast<ReadPattern>(below(rng, 2));
  job.commit_delay = below(rng, 4) == 0 ? 1 + below(rng, 12) : 0;
  job.release_delay = below(rng, 6) == 0 ? 1 + below(rng, 40) : 0;

  // Second decoder implementation as a guard on the expected values
  StopTrace trace = trace_decode(profile, llr);
  cross_checks_++;
  const czf::DecodeResult& other = trace.result;
  if (other.iterations != job.expect.iterations || other.uncorrectable != job.expect.uncorrectable ||
      other.corrected != job.expect.corrected || other.hard != job.expect.hard ||
      trace.position != job.expect.stop_position) {
    cross_failures_.push_back(name + ": model iterations " + std::to_string(job.expect.iterations) + " uncorrectable " +
                              std::to_string(job.expect.uncorrectable) + " corrected " +
                              std::to_string(job.expect.corrected) + " stop position " +
                              std::to_string(job.expect.stop_position) + ", second decoder " +
                              std::to_string(other.iterations) + " " + std::to_string(other.uncorrectable) + " " +
                              std::to_string(other.corrected) + " " + std::to_string(trace.position));
  }
  return job;
}

bool Suite::load(Outcome& outcome, const czf::Profile& profile, const std::string& what) {
  int status = czf::validate(profile);
  if (status != czf::kValid) {
    outcome.fail(what + " profile fails validation with status " + std::to_string(status));
    return false;
  }
  harness_.load_profile(profile);
  return true;
}

std::vector<Job> Suite::run_jobs(Outcome& outcome, std::vector<Job> jobs, long watchdog) {
  size_t first = harness_.finished().size();
  size_t count = jobs.size();
  for (auto& job : jobs) harness_.queue(std::move(job));
  if (!harness_.run_until_done(watchdog)) {
    outcome.fail("hang: core stopped making progress");
    harness_.reset(3);
  }
  std::vector<Job> done(harness_.finished().begin() + first, harness_.finished().end());
  harness_.finished().clear();

  // Every codeword must come back, in order, and match
  size_t returned = 0;
  for (const auto& job : done) {
    if (job.lost) continue;
    returned++;
    for (const auto& text : job.errors) outcome.fail(job.name + " (tag " + std::to_string(job.tag) + "): " + text);
  }
  if (returned != count) outcome.fail(std::to_string(count - returned) + " of " + std::to_string(count) + " codewords never returned");
  return done;
}

std::string Suite::summary(const std::vector<Job>& jobs) {
  int low = 99;
  int high = 0;
  int uncorrectable = 0;
  int count = 0;
  for (const auto& job : jobs) {
    if (job.lost) continue;
    count++;
    low = std::min(low, job.expect.iterations);
    high = std::max(high, job.expect.iterations);
    uncorrectable += job.expect.uncorrectable ? 1 : 0;
  }
  if (count == 0) return "no codewords";
  return std::to_string(count) + " codewords, iterations " + std::to_string(low) + " to " + std::to_string(high) + ", " +
         std::to_string(uncorrectable) + " uncorrectable";
}

std::vector<long> Suite::pulses_between(long from, long to) {
  std::vector<long> found;
  for (long pulse : harness_.pulses()) {
    if (pulse > from && pulse < to) found.push_back(pulse);
  }
  return found;
}

// One isolated codeword that runs to the limit, iteration starts against the schedule rules
void Suite::check_timing(Outcome& outcome, const czf::Profile& profile, czf::Rng& rng) {
  if (profile.iter_limit < 2) return;
  czf::Llrs llr;
  for (int attempt = 0; attempt < 50 && llr.empty(); attempt++) {
    czf::Llrs candidate = noise_llrs(profile, rng);
    if (czf::decode(profile, candidate).stop_position < 0) llr = candidate;
  }
  if (llr.empty()) {
    outcome.fail("timing: no input found that runs to the iteration limit");
    return;
  }
  Job job = make_job("timing", profile, llr, rng);
  job.release_delay = 0;
  std::vector<Job> done = run_jobs(outcome, {job});
  if (done.empty() || done[0].lost) return;

  std::vector<long> pulses = pulses_between(done[0].commit_cycle, done[0].result_cycle);
  std::vector<long> seen;
  for (size_t i = 1; i < pulses.size(); i++) seen.push_back(pulses[i] - pulses[i - 1]);
  std::vector<long> wanted = schedule_iteration_gaps(profile, profile.iter_limit);
  if (static_cast<int>(pulses.size()) != profile.iter_limit) {
    outcome.fail("timing: " + std::to_string(pulses.size()) + " iteration_start pulses for " +
                 std::to_string(profile.iter_limit) + " iterations");
  }
  seen.resize(std::min(seen.size(), wanted.size()));
  if (seen != wanted) outcome.fail("timing: iteration gaps expected " + join(wanted) + ", seen " + join(seen));
  outcome.detail += ", iteration gaps " + join(seen);
}

void Suite::case_awgn(const std::string& name, double ebn0_db) {
  run_case("awgn_" + name, [&](Outcome& outcome) {
    czf::Profile profile = czf::default_profile();
    if (!load(outcome, profile, "default")) return;
    czf::Rng rng(seed_of("seed_awgn_options_" + name));
    int count = long_run_ ? 120 : 10;
    std::vector<czf::Llrs> channel = czf::accuracy_channel_codewords(count, ebn0_db, seed_of("seed_awgn_" + name), nullptr);
    std::vector<Job> jobs;
    for (int i = 0; i < count; i++) {
      jobs.push_back(make_job("awgn " + name + " #" + std::to_string(i), profile, clamp_llrs(channel[i]), rng));
    }
    outcome.detail = summary(run_jobs(outcome, jobs));
  });
}

void Suite::case_profile(const std::string& name, const czf::Profile& profile, int codewords, bool timing) {
  run_case(name, [&](Outcome& outcome) {
    if (!load(outcome, profile, name)) return;
    czf::Rng rng(seed_of("seed_" + name));
    std::vector<Job> jobs;
    int count = long_run_ ? codewords * 6 : codewords;
    for (int i = 0; i < count; i++) {
      czf::Llrs llr;
      switch (i % 4) {
        case 0:
          llr = awgn_codeword(profile, 2.0 + 0.5 * below(rng, 6), rng);
          break;
        case 1:
          llr = noiseless_codeword(profile, 1 + below(rng, 15), rng);
          czf::inject_sign_errors(llr, 0.01 * below(rng, 5), rng);
          break;
        case 2:
          llr = noise_llrs(profile, rng);
          break;
        default:
          llr = awgn_codeword(profile, 4.0, rng);
          break;
      }
      jobs.push_back(make_job(name + " #" + std::to_string(i), profile, llr, rng));
    }
    outcome.detail = summary(run_jobs(outcome, jobs));
    if (timing) check_timing(outcome, profile, rng);
  });
}

void Suite::case_all_zero() {
  run_case("all_zero_llr", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_all_zero_llr"));
    czf::Profile profiles[] = {base_, other_profile(rng)};
    std::vector<Job> all;
    for (const auto& profile : profiles) {
      if (!load(outcome, profile, "all-zero")) return;
      std::vector<Job> jobs;
      for (int i = 0; i < 2; i++) jobs.push_back(make_job("zero z" + std::to_string(profile.z), profile, czf::Llrs(profile.n(), 0), rng));
      for (auto& job : run_jobs(outcome, jobs)) all.push_back(job);
    }
    outcome.detail = summary(all);
  });
}

void Suite::case_random_profiles() {
  run_case("random_profiles", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_random_profiles"));
    int count = long_run_ ? 24 : 4;
    int codewords = 0;
    for (int p = 0; p < count; p++) {
      czf::Profile profile = profile_random(rng);
      std::string label = "random z" + std::to_string(profile.z) + " mb" + std::to_string(profile.mb) + " nb" +
                          std::to_string(profile.nb);
      if (!load(outcome, profile, label)) return;
      std::vector<Job> jobs;
      for (int i = 0; i < 3; i++) {
        czf::Llrs llr = i == 2 ? noise_llrs(profile, rng) : awgn_codeword(profile, 2.5 + i, rng);
        jobs.push_back(make_job(label + " #" + std::to_string(i), profile, llr, rng));
      }
      codewords += static_cast<int>(run_jobs(outcome, jobs).size());
    }
    outcome.detail = std::to_string(count) + " profiles, " + std::to_string(codewords) + " codewords";
  });
}

// Stops at positions 8 to 15, which the default code does not have
void Suite::case_early_stop_16_layers() {
  run_case("early_stop_16_layers", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_early_stop_16_layers"));
    czf::Profile profile = profile_random(rng);
    while (profile.mb != 16) profile = profile_random(rng);
    if (!load(outcome, profile, "16 layers")) return;

    // Search inputs with errors in a few columns until every position has one
    std::vector<czf::Llrs> found(profile.mb);
    int attempts = 0;
    int positions = 0;
    for (; attempts < 20000 && positions < profile.mb; attempts++) {
      czf::Llrs llr = column_error_codeword(profile, 5, rng);
      czf::DecodeResult result = czf::decode(profile, llr);
      if (result.stop_position < 0 || !found[result.stop_position].empty()) continue;
      found[result.stop_position] = llr;
      positions++;
    }

    // Decode one codeword per position back to back
    std::vector<Job> jobs;
    for (int position = 0; position < profile.mb; position++) {
      if (found[position].empty()) {
        outcome.fail("no input found that stops at position " + std::to_string(position));
        continue;
      }
      Job job = make_job("stop at position " + std::to_string(position), profile, found[position], rng);
      job.write = WritePattern::kBurst;
      jobs.push_back(job);
    }
    std::vector<Job> done = run_jobs(outcome, jobs);
    outcome.detail = "z " + std::to_string(profile.z) + ", " + std::to_string(done.size()) + " codewords over " +
                     std::to_string(positions) + " of 16 positions (" + std::to_string(attempts) +
                     " inputs searched)";
  });
}

// Inputs that stop at each layer position, decoded back to back
void Suite::case_early_stop() {
  run_case("early_stop_positions", [&](Outcome& outcome) {
    czf::Profile profile = base_;
    if (!load(outcome, profile, "base")) return;
    czf::Rng rng(seed_of("seed_early_stop_search"));
    const int per_position = long_run_ ? 6 : 2;
    std::vector<std::vector<czf::Llrs>> found(profile.mb);
    std::vector<std::vector<int>> found_iteration(profile.mb);
    int attempts = 0;
    auto missing = [&]() {
      return std::any_of(found.begin(), found.end(), [&](const std::vector<czf::Llrs>& list) {
        return static_cast<int>(list.size()) < per_position;
      });
    };

    // Errors in a few columns move the stop point
    for (; attempts < 6000 && missing(); attempts++) {
      czf::Llrs llr = column_error_codeword(profile, 4, rng);
      czf::DecodeResult result = czf::decode(profile, llr);
      if (result.stop_position < 0) continue;
      auto& list = found[result.stop_position];
      if (static_cast<int>(list.size()) < per_position) {
        list.push_back(llr);
        found_iteration[result.stop_position].push_back(result.iterations);
      }
    }
    std::vector<Job> jobs;
    for (int round = 0; round < per_position; round++) {
      for (int position = 0; position < profile.mb; position++) {
        int pick = round % 2 ? profile.mb - 1 - position : position;
        if (round >= static_cast<int>(found[pick].size())) {
          if (round == 0) outcome.fail("no input found that stops at position " + std::to_string(pick));
          continue;
        }
        Job job = make_job("stop at position " + std::to_string(pick) + " iteration " +
                               std::to_string(found_iteration[pick][round]),
                           profile, found[pick][round], rng);
        without_delays(job);
        jobs.push_back(job);
      }
    }
    std::vector<Job> done = run_jobs(outcome, jobs);

    // The next codeword must be queued before the current one stops
    int queued = 0;
    for (size_t i = 1; i < done.size(); i++) {
      if (done[i].commit_cycle < done[i - 1].result_cycle) queued++;
    }
    if (queued + 1 < static_cast<int>(done.size())) {
      outcome.fail("only " + std::to_string(queued) + " of " + std::to_string(done.size() - 1) +
                   " codewords were queued behind the one decoding");
    }
    outcome.detail = std::to_string(jobs.size()) + " codewords over " + std::to_string(profile.mb) + " positions (" +
                     std::to_string(attempts) + " inputs searched), " + std::to_string(queued) + " queued back to back";
  });
}

void Suite::case_limit_corrected_late() {
  run_case("limit_corrected_late", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_corrected_late_search"));
    std::vector<std::string> found_text;
    for (int limit : {1, 2, 8}) {
      czf::Profile profile = base_;
      profile.iter_limit = limit;
      std::vector<czf::Llrs> found;
      for (int attempt = 0; attempt < 1500 && static_cast<int>(found.size()) < (long_run_ ? 6 : 2); attempt++) {
        czf::Llrs llr = noiseless_codeword(profile, 3 + below(rng, 12), rng);
        czf::inject_sign_errors(llr, 0.002 * limit * (1 + below(rng, 12)), rng);
        czf::DecodeResult quick = czf::decode(profile, llr);
        if (!quick.uncorrectable && quick.stop_position < 0) found.push_back(llr);
      }
      if (found.empty()) {
        if (limit != 8) outcome.fail("no corrected-late input found at limit " + std::to_string(limit));
        found_text.push_back("none at limit " + std::to_string(limit));
        continue;
      }
      if (!load(outcome, profile, "limit " + std::to_string(limit))) return;
      std::vector<Job> jobs;
      for (const auto& llr : found) jobs.push_back(make_job("corrected late at limit " + std::to_string(limit), profile, llr, rng));
      for (const auto& job : run_jobs(outcome, jobs)) {
        if (job.expect.uncorrectable || job.expect.iterations != limit) outcome.fail("search picked a wrong input");
      }

      // Core time of each one alone in the core, for the target at eight iterations
      if (limit == 8) {
        for (auto job : jobs) {
          without_delays(job);
          std::vector<Job> done = run_jobs(outcome, {job});
          if (done.empty() || done[0].lost || !done[0].errors.empty()) continue;
          if (!done[0].idle_at_commit) outcome.fail("core was not idle at the commit of a timed codeword");
          late_core_time_ = std::max(late_core_time_, done[0].result_cycle - (done[0].commit_cycle + 1));

          // The final check ends a fixed time after the result
          long check_time = done[0].checked_cycle - done[0].result_cycle;
          if (check_time != width_total(profile) + 4) {
            outcome.fail("final check ended " + std::to_string(check_time) + " cycles after the result, expected " +
                         std::to_string(width_total(profile) + 4));
          }
          late_check_time_ = std::max(late_check_time_, check_time);
        }
      }
      found_text.push_back(std::to_string(found.size()) + " at limit " + std::to_string(limit));
      if (limit == 8) {
        found_text.push_back("core time " + std::to_string(late_core_time_) + " and final check " +
                             std::to_string(late_check_time_) + " cycles after the result at limit 8");
      }
    }
    outcome.detail = "codewords with a zero final syndrome and no stop: ";
    for (size_t i = 0; i < found_text.size(); i++) outcome.detail += (i ? ", " : "") + found_text[i];
  });
}

void Suite::case_limit_uncorrectable() {
  run_case("limit_uncorrectable", [&](Outcome& outcome) {
    czf::Profile profile = base_;
    if (!load(outcome, profile, "base")) return;
    czf::Rng rng(seed_of("seed_uncorrectable"));
    std::vector<Job> jobs;
    for (int i = 0; i < 4; i++) {
      czf::Llrs llr = i % 2 ? noise_llrs(profile, rng) : awgn_codeword(profile, 0.5, rng);
      jobs.push_back(make_job("uncorrectable #" + std::to_string(i), profile, llr, rng));
    }
    std::vector<Job> done = run_jobs(outcome, jobs);
    int uncorrectable = 0;
    for (const auto& job : done) uncorrectable += job.expect.uncorrectable ? 1 : 0;
    if (uncorrectable == 0) outcome.fail("no input was uncorrectable under the model");
    outcome.detail = summary(done);
  });
}

// Codewords of one column word, so the unload is a single read, each alone in the core
void Suite::case_idle_short_unload() {
  run_case("idle_short_unload", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_idle_short_unload"));
    czf::Profile profile = profile_shared_all(rng, kShortZ, 8);
    if (!load(outcome, profile, "nb 8")) return;
    std::vector<Job> done;
    int idle_after = 0;
    for (int i = 0; i < 6; i++) {
      czf::Llrs llr = i % 2 ? noiseless_codeword(profile, 2 + i, rng) : noise_llrs(profile, rng);
      Job job = make_job("short unload #" + std::to_string(i), profile, llr, rng);
      job.release_delay = 0;
      for (const auto& one : run_jobs(outcome, {job})) done.push_back(one);

      // Idle again once the result has been taken
      harness_.run(8);
      if (harness_.idle()) idle_after++;
      else outcome.fail("core not idle 8 cycles after the release of codeword " + std::to_string(i));
    }
    outcome.detail = summary(done) + ", idle low from commit to result, idle again after " +
                     std::to_string(idle_after) + " of 6";
  });
}

// Codewords at the limit, each followed by one that stops early, all queued at once, so
// every final check runs while the next codeword decodes and unloads
void Suite::case_check_beside_next_decode() {
  run_case("check_beside_next_decode", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_check_beside_next_decode"));
    std::vector<std::string> notes;
    std::vector<czf::Profile> profiles = {base_, other_profile(rng)};
    profiles.push_back(kReducedSize ? profile_shared_all(rng, kShortZ, 8) : profile_row_weight_32(rng));
    for (const czf::Profile& profile : profiles) {
      if (!load(outcome, profile, "Z " + std::to_string(profile.z))) return;
      std::vector<Job> jobs;
      for (int i = 0; i < 8; i++) {
        czf::Llrs llr = i % 2 ? noiseless_codeword(profile, 8, rng) : noise_llrs(profile, rng);
        Job job = make_job("beside #" + std::to_string(i), profile, llr, rng);
        without_delays(job);
        jobs.push_back(job);
      }
      std::vector<Job> done = run_jobs(outcome, jobs);
      int overlapped = 0;
      for (size_t i = 1; i < done.size(); i++) {
        if (done[i - 1].expect.stop_position < 0 && done[i].commit_cycle < done[i - 1].checked_cycle) overlapped++;
      }
      if (overlapped == 0) outcome.fail("no final check ran beside the next codeword at Z " + std::to_string(profile.z));
      notes.push_back("Z " + std::to_string(profile.z) + ": " + summary(done) + ", " + std::to_string(overlapped) +
                      " checks beside the next codeword");
    }
    for (size_t i = 0; i < notes.size(); i++) outcome.detail += (i ? "; " : "") + notes[i];
  });
}

// One column word, so the last check store write is the only one, with uncorrectable and
// late-corrected codewords at the limit alternating back to back
void Suite::case_check_short_unload_back_to_back() {
  run_case("check_short_unload_back_to_back", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_check_short_unload_back_to_back"));
    std::vector<std::string> notes;
    for (int limit : {1, 2}) {
      czf::Profile profile = profile_shared_all(rng, kShortZ, 8);
      profile.iter_limit = limit;

      // Find inputs that the model corrects at the limit without a stop
      std::vector<czf::Llrs> late;
      for (int attempt = 0; attempt < 4000 && late.size() < 4; attempt++) {
        czf::Llrs llr = noiseless_codeword(profile, 2 + below(rng, 14), rng);
        czf::inject_sign_errors(llr, 0.01 * (1 + below(rng, 10)), rng);
        czf::DecodeResult quick = czf::decode(profile, llr);
        if (!quick.uncorrectable && quick.stop_position < 0) late.push_back(llr);
      }
      if (late.empty()) {
        outcome.fail("no late-corrected input found at nb 8, limit " + std::to_string(limit));
        continue;
      }

      // Queue them all at once so each check runs beside the next decode
      if (!load(outcome, profile, "nb 8 limit " + std::to_string(limit))) return;
      std::vector<Job> jobs;
      for (size_t i = 0; i < 2 * late.size(); i++) {
        czf::Llrs llr = i % 2 ? late[i / 2] : noise_llrs(profile, rng);
        Job job = make_job("short back to back #" + std::to_string(i), profile, llr, rng);
        without_delays(job);
        jobs.push_back(job);
      }
      std::vector<Job> done = run_jobs(outcome, jobs);
      int uncorrectable = 0;
      int corrected = 0;
      for (const auto& job : done) {
        if (job.expect.stop_position >= 0) continue;
        if (job.expect.uncorrectable) uncorrectable++;
        else corrected++;
      }
      if (uncorrectable == 0 || corrected == 0) {
        outcome.fail("limit " + std::to_string(limit) + " lacks an uncorrectable or a late-corrected codeword");
      }
      notes.push_back("limit " + std::to_string(limit) + ": " + std::to_string(uncorrectable) + " uncorrectable, " +
                      std::to_string(corrected) + " corrected late, " + summary(done));
    }
    for (size_t i = 0; i < notes.size(); i++) outcome.detail += (i ? "; " : "") + notes[i];
  });
}

// Broadcast of a profile with another Z and mb in the first cycle idle rises after a
// codeword at the limit
void Suite::case_switch_after_limit() {
  run_case("switch_after_limit", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_switch_after_limit"));
    std::vector<std::string> notes;
    for (int round = 0; round < 4; round++) {
      czf::Profile first = profile_shared_all(rng, kShortZ, 8);
      czf::Profile second = round % 2 ? other_profile(rng) : base_;
      if (round >= 2) std::swap(first, second);
      if (!load(outcome, first, "round " + std::to_string(round))) return;

      // Watch idle from the commit on and switch in the cycle it rises
      Job job = make_job("limit before switch", first, noise_llrs(first, rng), rng);
      job.release_delay = 0;
      harness_.queue(job);
      bool was_idle = true;
      bool committed = false;
      long switched = -1;
      long limit = harness_.cycle() + 3000;
      while (harness_.cycle() < limit) {
        harness_.step();
        bool idle = harness_.idle();
        if (!idle) committed = true;
        if (committed && idle && !was_idle) {
          if (harness_.writer_busy() || !harness_.ibuf_free()) {
            outcome.fail("idle rose with the input buffer busy");
            break;
          }
          switched = harness_.cycle();
          harness_.switch_profile(second);
          break;
        }
        was_idle = idle;
      }
      if (!harness_.run_until_done(kWatchdog)) outcome.fail("hang after the switch");
      std::vector<Job> done = harness_.finished();
      harness_.finished().clear();
      for (const auto& one : done) {
        for (const auto& text : one.errors) outcome.fail(one.name + ": " + text);
      }
      if (done.size() != 1) {
        outcome.fail(std::to_string(done.size()) + " codewords returned in round " + std::to_string(round));
        continue;
      }
      if (done[0].expect.stop_position >= 0) outcome.fail("noise input stopped early in round " + std::to_string(round));
      if (switched < 0) {
        outcome.fail("idle never rose in round " + std::to_string(round));
        continue;
      }
      if (done[0].checked_cycle < 0 || done[0].checked_cycle > switched) {
        outcome.fail("idle rose before the final check ended in round " + std::to_string(round));
      }
      notes.push_back("Z " + std::to_string(first.z) + " to " + std::to_string(second.z) + ", broadcast " +
                      std::to_string(switched - done[0].checked_cycle) + " cycles after checked was seen");

      // The new profile must decode normally afterwards
      run_jobs(outcome, {make_job("after the switch", second, awgn_codeword(second, 3.0, rng), rng)});
    }
    for (size_t i = 0; i < notes.size(); i++) outcome.detail += (i ? ", " : "") + notes[i];
  });
}

// Output buffer held so a finished codeword must wait to unload
void Suite::case_output_held() {
  run_case("output_held_full", [&](Outcome& outcome) {
    czf::Profile profile = base_;
    if (!load(outcome, profile, "base")) return;
    czf::Rng rng(seed_of("seed_output_held"));
    std::vector<Job> jobs;
    for (int i = 0; i < 4; i++) {
      czf::Llrs llr = i % 2 ? noiseless_codeword(profile, 6, rng) : awgn_codeword(profile, 3.0, rng);
      Job job = make_job("held #" + std::to_string(i), profile, llr, rng);
      job.release_delay = i < 3 ? 700 : 0;
      jobs.push_back(job);
    }
    std::vector<Job> done = run_jobs(outcome, jobs, kWatchdog + 800);
    for (size_t i = 1; i < done.size(); i++) {
      if (done[i].commit_cycle > done[i - 1].release_cycle) {
        outcome.fail(done[i].name + " was not committed while the output was held");
      }
    }
    outcome.detail = summary(done) + ", release held 700 cycles";
  });
}

// Profile switch as soon as the core reports idle with a codeword not yet unloaded
void Suite::case_switch_during_unload() {
  run_case("switch_during_unload", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_switch_during_unload"));
    czf::Profile first = base_;
    czf::Profile second = other_profile(rng);
    if (czf::validate(second) != czf::kValid) {
      outcome.fail("second profile fails validation");
      return;
    }
    std::vector<std::string> notes;
    for (int round = 0; round < 3; round++) {
      if (!load(outcome, first, "base")) return;

      // Round 0 has one codeword, round 1 a second one waiting behind a held result, round 2 only a held result
      std::vector<Job> jobs;
      jobs.push_back(make_job("unloading", first, noise_llrs(first, rng), rng));
      jobs.back().release_delay = round == 0 ? 0 : 900;
      if (round == 1) jobs.push_back(make_job("waiting to unload", first, noise_llrs(first, rng), rng));
      for (auto& job : jobs) harness_.queue(job);

      // Switch in the first cycle the profile unit could, one cycle after it sees the status
      long limit = harness_.cycle() + 1500;
      long switched = -1;
      size_t waiting = round == 2 ? 0 : 1;
      while (harness_.cycle() < limit && !harness_.drained()) {
        harness_.step();
        size_t in_core = harness_.outstanding() + (harness_.result_held() ? 1 : 0);
        bool ready = round == 2 ? harness_.res_valid() : in_core > 0;
        if (!harness_.writer_busy() && in_core >= waiting && ready && harness_.idle() &&
            harness_.ibuf_free()) {
          harness_.step();
          switched = harness_.cycle();
          harness_.switch_profile(second);
          break;
        }
      }
      if (!harness_.run_until_done(kWatchdog + 900)) outcome.fail("hang after the switch");
      std::vector<Job> done = harness_.finished();
      harness_.finished().clear();
      for (const auto& job : done) {
        for (const auto& text : job.errors) outcome.fail(job.name + ": " + text);
      }
      if (done.size() != jobs.size()) outcome.fail(std::to_string(done.size()) + " codewords returned");
      if (switched < 0) {
        notes.push_back("no switch point");
        continue;
      }
      notes.push_back("switched " + std::to_string(switched - done.back().commit_cycle) + " cycles after commit");

      // The new profile must decode normally afterwards
      run_jobs(outcome, {make_job("after the switch", second, awgn_codeword(second, 3.0, rng), rng)});
    }
    outcome.detail = "Z=" + std::to_string(first.z) + " codeword unloading or held across a switch to Z=" +
                     std::to_string(second.z) + ": ";
    for (size_t i = 0; i < notes.size(); i++) outcome.detail += (i ? ", " : "") + notes[i];
  });
}

// Reset in mid-codeword, then a codeword in the first cycle the core takes one
void Suite::case_reset() {
  run_case("reset_mid_codeword", [&](Outcome& outcome) {
    czf::Profile profile = base_;
    czf::Rng rng(seed_of("seed_reset_mid_codeword"));
    int recovered = 0;
    const int rounds = 5;
    for (int round = 0; round < rounds; round++) {
      // Round 4 resets in the middle of the schedule broadcast
      if (round == 4) {
        harness_.load_profile(profile, false);
        harness_.run(profile.weight[profile.order[0]] + 7);
      } else if (!load(outcome, profile, "base")) {
        return;
      }

      // Two codewords in flight, reset at a different point each round
      harness_.hold_release(round == 3);
      for (int i = 0; i < (round == 4 ? 0 : 2); i++) {
        Job job = make_job("lost #" + std::to_string(i), profile, noise_llrs(profile, rng), rng);
        job.write = round == 0 ? WritePattern::kTrickle : WritePattern::kBurst;
        harness_.queue(job);
      }
      const long delays[] = {20, 120, 330, 600, 0};
      long reset_at = harness_.cycle() + delays[round];
      while (harness_.cycle() < reset_at) harness_.step();
      bool result_held = harness_.res_valid();
      harness_.set_reset(true);
      harness_.run(2 + round);
      harness_.set_reset(false);
      harness_.hold_release(false);
      harness_.finished().clear();
      if (round == 3 && !result_held) outcome.fail("round 3 expected a held result at reset");

      // The core must come out of reset empty
      harness_.step();
      if (harness_.res_valid()) outcome.fail("res_valid high after reset");
      if (!harness_.idle()) outcome.fail("idle low after reset");
      if (!load(outcome, profile, "base")) return;
      if (!harness_.ibuf_free()) outcome.fail("ibuf_free low after reset and broadcast");

      Job job = make_job("after reset", profile, awgn_codeword(profile, 3.0, rng), rng);
      job.write = WritePattern::kBurst;
      job.commit_delay = 0;
      long earliest = harness_.earliest_write();
      std::vector<Job> done = run_jobs(outcome, {job});
      if (!done.empty() && done[0].first_write_cycle != earliest) {
        outcome.fail("first write after reset at cycle " + std::to_string(done[0].first_write_cycle) +
                     ", earliest was " + std::to_string(earliest));
      }
      if (!done.empty() && !done[0].lost && done[0].errors.empty()) recovered++;
    }
    outcome.detail = std::to_string(recovered) + " of " + std::to_string(rounds) +
                     " resets followed by a correct codeword started at the first chance";
  });
}

// Cycles per iteration and core time on the default code
void Suite::case_targets() {
  long cycles_per_iteration = -1;
  long core_time = -1;
  run_case("default_code_timing", [&](Outcome& outcome) {
    czf::Profile profile = czf::default_profile();
    if (!load(outcome, profile, "default")) return;
    czf::Rng rng(seed_of("seed_default_timing"));
    std::vector<long> wanted = schedule_iteration_gaps(profile, profile.iter_limit);

    // Isolated codewords that run all eight iterations
    std::vector<long> gaps;
    for (int i = 0; i < 4; i++) {
      czf::Llrs llr = i % 2 ? noise_llrs(profile, rng) : awgn_codeword(profile, 0.5, rng);
      Job job = make_job("full iterations #" + std::to_string(i), profile, llr, rng);
      without_delays(job);
      if (job.expect.iterations != profile.iter_limit) {
        outcome.fail("input did not run to the limit under the model");
        continue;
      }
      std::vector<Job> done = run_jobs(outcome, {job});
      if (done.empty() || done[0].lost) continue;
      const Job& result = done[0];
      if (!result.idle_at_commit) outcome.fail("core was not idle at commit");
      if (result.errors.empty()) core_time = std::max(core_time, result.result_cycle - (result.commit_cycle + 1));
      if (result.checked_cycle - result.result_cycle != width_total(profile) + 4) {
        outcome.fail("final check ended " + std::to_string(result.checked_cycle - result.result_cycle) +
                     " cycles after the result, expected " + std::to_string(width_total(profile) + 4));
      }

      std::vector<long> pulses = pulses_between(result.commit_cycle, result.result_cycle);
      if (static_cast<int>(pulses.size()) != profile.iter_limit) {
        outcome.fail(std::to_string(pulses.size()) + " iteration_start pulses for " + std::to_string(profile.iter_limit) +
                     " iterations");
      }
      std::vector<long> seen;
      for (size_t p = 1; p < pulses.size(); p++) seen.push_back(pulses[p] - pulses[p - 1]);
      if (seen != wanted) outcome.fail("iteration gaps expected " + join(wanted) + ", seen " + join(seen));
      for (long gap : seen) cycles_per_iteration = std::max(cycles_per_iteration, gap);
      gaps = seen;
    }

    outcome.detail = "iteration gaps " + join(gaps) + ", schedule rules " + join(wanted) + ", core time " +
                     std::to_string(core_time);
  });

  // The measured figure must match the one the code generator wrote beside the table
  run_case("default_code_cycle_figure", [&](Outcome& outcome) {
    czf::Profile profile = czf::default_profile();
    std::vector<long> wanted = schedule_iteration_gaps(profile, profile.iter_limit);
    long modelled = *std::max_element(wanted.begin(), wanted.end());
    long figure = czf::default_code::CYCLES_PER_ITER;
    if (harness_.code_cycles_per_iter() != figure) {
      outcome.fail("DEFAULT_CYCLES_PER_ITER " + std::to_string(harness_.code_cycles_per_iter()) +
                   " differs from the model header's " + std::to_string(figure));
    }
    if (cycles_per_iteration != figure) {
      outcome.fail("measured " + std::to_string(cycles_per_iteration) + " cycles per iteration, generator figure " +
                   std::to_string(figure));
    }
    if (modelled != figure) {
      outcome.fail("schedule rules give " + std::to_string(modelled) + " cycles per iteration, generator figure " +
                   std::to_string(figure));
    }
    outcome.detail = "measured " + std::to_string(cycles_per_iteration) + ", schedule rules " +
                     std::to_string(modelled) + ", generator " + std::to_string(figure);
  });

  auto target = [](const char* name, long value, long limit) {
    bool met = value >= 0 && value <= limit;
    std::printf("TARGET %s: measured %ld cycles (requirement %ld) %s\n", name, value, limit, met ? "PASS" : "MISS");
  };
  target("core_cycles_per_iteration", cycles_per_iteration, 30);
  target("core_time_8_iterations", core_time, 261);
  target("core_time_corrected_in_iteration_8", late_core_time_, 261);
  std::printf("  core time aim 240 cycles: %s\n", core_time >= 0 && core_time <= 240 ? "met" : "not met");
}

void Suite::case_reference_cross_check() {
  run_case("reference_cross_check", [&](Outcome& outcome) {
    for (const auto& text : cross_failures_) outcome.fail(text);
    outcome.detail = std::to_string(cross_checks_) + " codewords decoded by the model and a second implementation";
  });
}

// Random codes of the smallest size, each with its own order, shifts, limit and offset
void Suite::case_smallest_profiles() {
  run_case("smallest_random_profiles", [&](Outcome& outcome) {
    czf::Rng rng(seed_of("seed_smallest_random_profiles"));
    int count = long_run_ ? 2000 : 300;
    int codewords = 0;
    for (int p = 0; p < count; p++) {
      czf::Profile profile = profile_smallest(rng, 1 + below(rng, 16), below(rng, 16));
      std::string label = "smallest #" + std::to_string(p) + " limit " + std::to_string(profile.iter_limit) + " offset " +
                          std::to_string(profile.offset);
      if (!load(outcome, profile, label)) return;
      std::vector<Job> jobs;
      for (int i = 0; i < 6; i++) {
        czf::Llrs llr;
        if (i % 3 == 0) llr = noise_llrs(profile, rng);
        else if (i % 3 == 1) llr = awgn_codeword(profile, 1.5 + 0.5 * below(rng, 8), rng);
        else llr = column_error_codeword(profile, 4, rng);
        jobs.push_back(make_job(label + " #" + std::to_string(i), profile, llr, rng));
      }
      codewords += static_cast<int>(run_jobs(outcome, jobs).size());
    }
    outcome.detail = std::to_string(count) + " profiles, " + std::to_string(codewords) + " codewords";
  });
}

int Suite::run() { return kReducedSize ? run_reduced() : run_full(); }

// The reduced core takes only Z 16, mb 4 and nb 8, so the default code and the corner
// profiles of other sizes do not run on it
int Suite::run_reduced() {
  std::printf("core: reduced core, %d lanes, Z_MAX %d, nb up to %d, mb up to %d\n", kLanes, kZMax, kNbMax, kMbMax);
  czf::Rng rng(seed_of("seed_reduced_profiles"));
  case_profile("smallest_base", base_, 16, true);
  case_profile("shared_all_columns_nb8", profile_shared_all(rng, kShortZ, 8), 12, true);
  for (int limit : {1, 16}) {
    czf::Profile profile = base_;
    profile.iter_limit = limit;
    case_profile("iter_limit_" + std::to_string(limit), profile, 8, limit > 1);
  }
  for (int offset : {0, 15}) {
    czf::Profile profile = base_;
    profile.offset = offset;
    case_profile("offset_" + std::to_string(offset), profile, 8, false);
  }
  case_smallest_profiles();
  case_all_zero();

  case_early_stop();
  case_limit_corrected_late();
  case_limit_uncorrectable();
  case_idle_short_unload();
  case_check_beside_next_decode();
  case_check_short_unload_back_to_back();
  case_switch_after_limit();
  case_output_held();
  case_switch_during_unload();
  case_reset();
  case_reference_cross_check();
  return finish();
}

int Suite::run_full() {
  czf::Rng rng(seed_of("seed_core_profiles"));
  czf::Profile base = czf::default_profile();

  case_awgn("2p5db", 2.5);
  case_awgn("2p75db", 2.75);
  case_awgn("3p0db", 3.0);
  case_awgn("3p25db", 3.25);
  case_awgn("4p0db", 4.0);

  case_profile("z17_shift16", profile_z17_shift16(rng), 8, true);
  case_profile("shared_all_columns_nb8", profile_shared_all(rng, 64, 8), 6, true);
  case_profile("shared_all_columns_nb24", profile_shared_all(rng, 32, 24), 6, true);
  case_all_zero();
  case_profile("row_weight_32", profile_row_weight_32(rng), 6, true);
  case_profile("col_weight_8", profile_col_weight_8(rng), 6, true);
  for (int limit : {1, 16}) {
    czf::Profile profile = base;
    profile.iter_limit = limit;
    case_profile("iter_limit_" + std::to_string(limit), profile, 6, limit > 1);
  }
  for (int offset : {0, 15}) {
    czf::Profile profile = base;
    profile.offset = offset;
    case_profile("offset_" + std::to_string(offset), profile, 6, false);
  }
  case_profile("shared_one_per_lane_first", profile_shared_one(rng, true), 6, true);
  case_profile("shared_one_per_lane_last", profile_shared_one(rng, false), 6, true);
  case_random_profiles();

  case_early_stop();
  case_early_stop_16_layers();
  case_limit_corrected_late();
  case_limit_uncorrectable();
  case_idle_short_unload();
  case_check_beside_next_decode();
  case_check_short_unload_back_to_back();
  case_switch_after_limit();
  case_output_held();
  case_switch_during_unload();
  case_reset();
  case_targets();
  case_reference_cross_check();
  return finish();
}

int Suite::finish() {
  std::printf("core: %d passed, %d failed", passed_, failed_);
  if (expected_ > 0) std::printf(", %d expected failures", expected_);
  std::printf("\n");
  return failed_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  // Random initial state from a named seed unless one is given
  bool seed_given = false;
  bool long_run = false;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+verilator+seed+", 16) == 0) seed_given = true;
    if (std::strcmp(argv[i], "--long") == 0) long_run = true;
  }
  if (!seed_given) context->randSeed(static_cast<int>(seed_of("seed_core_initial_state") & 0x3FFFFFFF));
  if (context->randReset() != 2) {
    std::printf("core: run with +verilator+rand+reset+2 so state starts random\n");
    return 1;
  }
  std::printf("core: initial state seed %d%s, %s run\n", context->randSeed(),
              seed_given ? "" : " (seed_core_initial_state)", long_run ? "long" : "short");

  Suite suite(context.get(), long_run);
  return suite.run();
}
