// Transmit unit test cases

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "tx_bench.h"
#include "window_sweep.h"

using txtb::Bench;
using txtb::ProfileShape;

namespace {

constexpr long kWatchdog = 400000;
constexpr long kRateWindow = 4000;

VerilatedContext* g_context = nullptr;
std::string g_suite = "tx";

struct Result {
  bool pass = true;
  std::string detail;
};

// Common start: reset, load the profile with the side stopped, set the framer
std::unique_ptr<Bench> start_bench(const std::string& seed, const czf::Profile& profile,
                                   const czf::FramerSettings& framer) {
  auto bench = std::make_unique<Bench>(g_context, seed);
  bench->reset(4);
  bench->set_framer(framer);
  bench->load_profile(profile);
  return bench;
}

bool valid_or_fail(const czf::Profile& profile, Result* result) {
  int status = czf::validate(profile);
  if (status != czf::kValid) {
    result->pass = false;
    result->detail = "test profile rejected by the model validator, status " + std::to_string(status);
    return false;
  }
  return true;
}

Result finish(Bench& bench, Result result) {
  if (result.pass && bench.failed()) {
    result.pass = false;
    result.detail = bench.error();
  }
  if (result.pass) {
    std::string why;
    if (!bench.check(&why)) {
      result.pass = false;
      result.detail = why;
    }
  }
  return result;
}

// Prefix a failure with the step that produced it
Result finish_step(Bench& bench, const std::string& step) {
  Result outcome = finish(bench, Result());
  if (!outcome.pass) outcome.detail = step + ": " + outcome.detail;
  return outcome;
}

// Stop or switch to a second profile a given number of cycles after the last
// whole line beat of a source that runs dry
struct DryStep {
  const czf::Profile& profile;
  const czf::Profile& second;
  const czf::FramerSettings& framer;
  int superframes;
  int delay;
  bool switching;
};

Result run_dry_step(const std::string& seed, const DryStep& dry, const std::string& step) {
  const long superframe_payload = 8L * dry.profile.k() - dry.framer.aw_len;
  const long beats = (dry.superframes * superframe_payload + txtb::kLineW - 1) / txtb::kLineW;
  const long whole_bits = dry.superframes * 8L * dry.profile.n() / txtb::kLineW * txtb::kLineW;
  auto bench = start_bench(seed, dry.profile, dry.framer);
  bench->offer_limit = beats;
  bench->enable();
  while (bench->line_bits() < whole_bits && bench->cycle() < kWatchdog && !bench->failed()) bench->step();
  for (int i = 0; i < dry.delay; i++) bench->step();

  // Switch, or stop and enable again
  if (dry.switching) {
    bench->load_profile(dry.second);
  } else {
    bench->stop(2000);
  }
  bench->offer_limit = -1;
  if (!dry.switching) bench->enable();
  bench->run_superframes(2, kWatchdog);
  bench->stop(kWatchdog);
  return finish_step(*bench, step);
}

// Plain run of a few superframes, then a stop
Result run_profile(const std::string& seed, const czf::Profile& profile, const czf::FramerSettings& framer,
                   long superframes, double offer, double ready) {
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_bench(seed, profile, framer);
  bench->offer_rate = offer;
  bench->ready_rate = ready;
  bench->enable();
  bench->run_superframes(superframes, kWatchdog);
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// Fraction of cycles with the line busy, after two superframes of warm-up
double measure_line_rate(Bench& bench) {
  bench.enable();
  bench.run_superframes(2, kWatchdog);
  double rate = bench.measure_rate(kRateWindow);
  bench.run_superframes(1, kWatchdog);
  bench.stop(kWatchdog);
  return rate;
}

void print_target(const std::string& name, double rate) {
  std::printf("TARGET %s: measured %.2f %% (requirement 100 %%) %s\n", name.c_str(), 100.0 * rate,
              rate >= 1.0 ? "PASS" : "MISS");
}

// A line that pauses while payload is offered fails the case
Result rate_result(Bench& bench, Result result, double rate) {
  result = finish(bench, result);
  if (result.pass && rate < 1.0) {
    result.pass = false;
    result.detail = "line busy " + std::to_string(100.0 * rate) + " % of the cycles";
  }
  return result;
}

// Line busy every cycle while payload is offered and the line is ready
Result rate_case(const std::string& name, const std::string& seed, const czf::Profile& profile) {
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  czf::Rng rng(txtb::named_seed(seed + "_framer"));
  auto bench = start_bench(seed, profile, txtb::framer_settings(std::min(64, profile.k() / 2), rng));
  double rate = measure_line_rate(*bench);
  print_target(name, rate);
  return rate_result(*bench, result, rate);
}

Result case_default_code() {
  Result result;
  czf::Profile profile;
  try {
    profile = czf::default_profile();
  } catch (const std::exception& error) {
    result.pass = false;
    result.detail = std::string("default code unavailable: ") + error.what();
    return result;
  }
  auto bench = start_bench("seed_tx_default_code", profile, czf::default_framer_settings());
  double rate = measure_line_rate(*bench);
  print_target(g_suite + "_line_rate_default_code", rate);
  return rate_result(*bench, result, rate);
}

Result case_z17_shift16() {
  czf::Rng rng(txtb::named_seed("seed_tx_z17_profile"));
  ProfileShape shape;
  shape.z = 17;
  shape.mb = 16;
  shape.nb = 64;
  shape.max_col_weight = 8;
  shape.max_shift = true;
  return rate_case(g_suite + "_line_rate_z17", "seed_tx_z17", txtb::make_profile(shape, rng));
}

Result case_rate(int z, int mb, int nb, const std::string& suffix = "") {
  std::string tag = "z" + std::to_string(z) + suffix;
  czf::Rng rng(txtb::named_seed("seed_tx_rate_profile_" + tag));
  ProfileShape shape;
  shape.z = z;
  shape.mb = mb;
  shape.nb = nb;
  shape.max_col_weight = 8;
  return rate_case(g_suite + "_line_rate_" + tag, "seed_tx_rate_" + tag, txtb::make_profile(shape, rng));
}

// Line busy every cycle from the first line beat after an enable, and again
// after a stop, while payload is offered every cycle and the line is ready
Result case_start_rate(const std::vector<ProfileShape>& shapes) {
  Result result;
  double lowest = 1.0;
  std::string worst;
  for (const auto& shape : shapes) {
    std::string tag = "z" + std::to_string(shape.z) + "_mb" + std::to_string(shape.mb) + "_nb" +
                      std::to_string(shape.nb);
    czf::Rng rng(txtb::named_seed("seed_tx_start_rate_profile_" + tag));
    czf::Profile profile = txtb::make_profile(shape, rng);
    if (!valid_or_fail(profile, &result)) return result;
    auto bench = start_bench("seed_tx_start_rate_" + tag, profile,
                             txtb::framer_settings(std::min(64, profile.k() / 2), rng));

    // Measure from the first line beat, once after the enable and once after a stop
    for (int start = 0; start < 2 && !bench->failed(); start++) {
      bench->enable();
      long wait = 0;
      while (!bench->dut()->m_axis_txc_tvalid && wait < 2000 && !bench->failed()) {
        bench->step();
        wait++;
      }
      if (!bench->dut()->m_axis_txc_tvalid) {
        bench->fail(tag + ": no line beat within 2000 cycles of the enable");
        break;
      }
      double rate = bench->measure_rate(kRateWindow);
      if (rate < lowest) {
        lowest = rate;
        worst = tag + (start == 0 ? " after the enable" : " after a stop");
      }
      bench->run_superframes(1, kWatchdog);
      bench->stop(kWatchdog);
    }
    result = finish(*bench, result);
    if (!result.pass) {
      result.detail = tag + ": " + result.detail;
      return result;
    }
  }
  print_target(g_suite + "_line_rate_from_start", lowest);
  if (lowest < 1.0) result = {false, worst + ": line busy " + std::to_string(100.0 * lowest) + " %"};
  return result;
}

Result case_aw_len(int aw_len) {
  std::string tag = "aw" + std::to_string(aw_len);
  czf::Rng rng(txtb::named_seed("seed_tx_profile_" + tag));
  ProfileShape shape;
  shape.z = 48;
  shape.mb = 5;
  shape.nb = 21;
  czf::Profile profile = txtb::make_profile(shape, rng);
  return run_profile("seed_tx_" + tag, profile, txtb::framer_settings(aw_len, rng), 4, 0.8, 0.7);
}

Result case_row_weight_32() {
  czf::Rng rng(txtb::named_seed("seed_tx_profile_row32"));
  ProfileShape shape;
  shape.z = 40;
  shape.mb = 4;
  shape.nb = 40;
  shape.full_row = true;
  czf::Profile profile = txtb::make_profile(shape, rng);
  Result result;
  if (profile.weight[0] != 32) {
    result.pass = false;
    result.detail = "test profile has no row of weight 32";
    return result;
  }
  return run_profile("seed_tx_row32", profile, txtb::framer_settings(96, rng), 3, 1.0, 0.8);
}

struct Size {
  int z, mb, nb;
};

// Every Z class: smallest, split limits, full-width limits
const std::vector<Size> kSizesFull = {{16, 4, 8},   {16, 16, 64}, {31, 6, 14},  {32, 4, 9},  {33, 5, 12},
                                      {127, 4, 10}, {128, 7, 15}, {129, 4, 9},  {200, 6, 13}, {255, 4, 8}};
const std::vector<Size> kSizesLayout = {{16, 4, 8},  {16, 16, 64}, {31, 6, 14}, {32, 4, 9}, {33, 5, 12},
                                        {34, 8, 20}, {36, 4, 9},   {47, 5, 11}, {63, 4, 8}, {64, 7, 15}};

const std::vector<ProfileShape> kEventShapesLayout = {
    {64, 6, 30, 4, false, false}, {48, 5, 21, 8, false, false}, {17, 16, 64, 4, false, true}, {40, 4, 40, 3, true, false}};
const std::vector<ProfileShape> kEventShapesFull = {
    {64, 6, 30, 4, false, false},  {48, 5, 21, 8, false, false}, {17, 16, 64, 4, false, true},
    {100, 5, 24, 6, false, false}, {256, 4, 12, 4, false, false}};
const std::vector<ProfileShape> kStartShapesLayout = {
    {17, 16, 64, 8, false, true}, {64, 6, 30, 8, false, false}, {36, 8, 24, 8, false, false},
    {16, 4, 8, 8, false, false},  {17, 4, 8, 8, false, false},  {24, 4, 8, 8, false, false},
    {17, 4, 15, 8, false, false}};
const std::vector<ProfileShape> kStartShapesFull = {
    {17, 16, 64, 8, false, true},  {64, 6, 30, 8, false, false}, {100, 5, 24, 8, false, false},
    {256, 4, 12, 8, false, false}, {32, 8, 20, 8, false, false}, {17, 8, 32, 8, false, false},
    {16, 4, 8, 8, false, false},   {24, 4, 8, 8, false, false},  {17, 4, 15, 8, false, false}};

Result case_sizes(const std::vector<Size>& sizes) {
  Result result;
  for (const Size& size : sizes) {
    std::string tag = "z" + std::to_string(size.z) + "_mb" + std::to_string(size.mb);
    czf::Rng rng(txtb::named_seed("seed_tx_sizes_profile_" + tag));
    ProfileShape shape;
    shape.z = size.z;
    shape.mb = size.mb;
    shape.nb = size.nb;
    shape.max_col_weight = 8;
    czf::Profile profile = txtb::make_profile(shape, rng);
    Result one = run_profile("seed_tx_sizes_" + tag, profile, txtb::framer_settings(32 + size.z % 97, rng), 3,
                             0.9, 0.75);
    std::printf("tx:   size %s: %s\n", tag.c_str(), one.pass ? "ok" : one.detail.c_str());
    if (!one.pass && result.pass) result = {false, tag + ": " + one.detail};
  }
  return result;
}

// Switch profiles twice under traffic, with backpressure
Result case_switch(int second_z) {
  czf::Rng rng(txtb::named_seed("seed_tx_switch_profiles"));
  ProfileShape first{64, 6, 30, 4, false, false};
  ProfileShape second{second_z, 5, 24, 4, false, false};
  ProfileShape third{17, 16, 64, 4, false, true};
  czf::Profile profiles[] = {txtb::make_profile(first, rng), txtb::make_profile(second, rng),
                             txtb::make_profile(third, rng)};
  Result result;
  for (const auto& profile : profiles) {
    if (!valid_or_fail(profile, &result)) return result;
  }
  auto bench = start_bench("seed_tx_switch", profiles[0], txtb::framer_settings(80, rng));
  bench->offer_rate = 0.95;
  bench->ready_rate = 0.85;
  bench->enable();
  bench->run_superframes(2, kWatchdog);
  bench->load_profile(profiles[1]);
  bench->run_superframes(2, kWatchdog);
  bench->load_profile(profiles[2]);
  bench->run_superframes(2, kWatchdog);
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// Cancel a stop, then stop in mid-superframe and start again
Result case_disable() {
  czf::Rng rng(txtb::named_seed("seed_tx_disable_profile"));
  ProfileShape shape{64, 6, 30, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_bench("seed_tx_disable", profile, txtb::framer_settings(64, rng));
  bench->offer_rate = 0.9;
  bench->ready_rate = 0.8;
  bench->enable();
  bench->run_superframes(1, kWatchdog);
  for (int i = 0; i < 3; i++) bench->step();
  bench->disable_pulse(4);
  bench->run_superframes(1, kWatchdog);
  for (int i = 0; i < 7; i++) bench->step();
  bench->stop(kWatchdog);
  for (int i = 0; i < 20; i++) bench->step();
  bench->enable();
  bench->run_superframes(2, kWatchdog);
  for (int i = 0; i < 11; i++) bench->step();
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// Stop or switch while the source has run dry. A superframe none of whose
// payload has arrived has not started, so the side must not wait for it.
Result case_dry_source() {
  czf::Rng rng(txtb::named_seed("seed_tx_dry_profile"));
  ProfileShape shape{24, 4, 13, 4, false, false};
  ProfileShape second_shape{48, 4, 9, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  czf::Profile second = txtb::make_profile(second_shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result) || !valid_or_fail(second, &result)) return result;
  czf::FramerSettings framer = txtb::framer_settings(64, rng);

  // Enable with no payload at all, stop, then run normally
  {
    auto bench = std::make_unique<Bench>(g_context, "seed_tx_dry_empty");
    bench->offer_limit = 0;
    bench->reset(4);
    bench->set_framer(framer);
    bench->load_profile(profile);
    bench->enable();
    for (int i = 0; i < 40; i++) bench->step();
    bench->stop(2000);
    bench->offer_limit = -1;
    bench->enable();
    bench->run_superframes(2, kWatchdog);
    bench->stop(kWatchdog);
    Result outcome = finish_step(*bench, "no payload");
    if (!outcome.pass) return outcome;
  }

  // Payload for two superframes only, then a stop or a switch at 0 to 15
  // cycles after the last whole line beat of the second superframe
  for (int switching = 0; switching < 2; switching++) {
    for (int delay = 0; delay < 16; delay++) {
      std::string step = std::string(switching ? "switch" : "stop") + " " + std::to_string(delay) +
                         " cycles after the last whole beat";
      DryStep dry{profile, second, framer, 2, delay, switching != 0};
      Result outcome = run_dry_step("seed_tx_dry_source", dry, step);
      if (!outcome.pass) return outcome;
    }
  }
  return result;
}

// Reset in mid-traffic, then load and start at the earliest cycles
Result case_reset(int z) {
  czf::Rng rng(txtb::named_seed("seed_tx_reset_profile"));
  ProfileShape shape{z, 5, 24, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_bench("seed_tx_reset", profile, txtb::framer_settings(64, rng));
  bench->enable();
  bench->run_superframes(1, kWatchdog);
  for (int i = 0; i < 13; i++) bench->step();
  bench->reset(3);
  bench->forget_traffic();
  if (bench->dut()->tx_held) bench->fail("tx_held high in the first cycle after reset");

  // The payload stays offered and the side is enabled as soon as the table is loaded
  bench->dut()->tx_enable = 1;
  bench->load_profile(profile);
  bench->dut()->tx_enable = 0;
  bench->enable();
  bench->run_superframes(2, kWatchdog);
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// Random mix of runs, switches, stops and cancelled stops under backpressure
Result case_random_events(const std::string& seed, const std::vector<ProfileShape>& shapes, int events) {
  czf::Rng rng(txtb::named_seed(seed));
  std::vector<czf::Profile> profiles;
  Result result;
  for (const auto& shape : shapes) {
    profiles.push_back(txtb::make_profile(shape, rng));
    if (!valid_or_fail(profiles.back(), &result)) return result;
  }
  auto pick = [&rng](int n) { return static_cast<int>(rng.next() % static_cast<uint64_t>(n)); };

  // Keep the alignment word shorter than every profile's k
  int aw_limit = 128;
  for (const auto& profile : profiles) aw_limit = std::min(aw_limit, profile.k() - 1);
  auto bench = start_bench(seed, profiles[0], txtb::framer_settings(std::min(64, aw_limit), rng));
  bench->enable();
  for (int event = 0; event < events && !bench->failed(); event++) {
    bench->offer_rate = 0.6 + 0.1 * pick(5);
    bench->ready_rate = 0.6 + 0.1 * pick(5);
    int action = pick(7);
    const czf::Profile& next = profiles[pick(static_cast<int>(profiles.size()))];
    if (!bench->running()) {
      if (action == 0) bench->load_profile(next);
      if (action == 1) bench->set_framer(txtb::framer_settings(std::min(32 + pick(97), aw_limit), rng));
      bench->enable();
      continue;
    }
    switch (action) {
      case 0:
        bench->run_superframes(1 + pick(2), kWatchdog);
        break;
      case 1:
        bench->load_profile(next);
        break;
      case 2:
        bench->load_profile(next, true);
        break;
      case 3:
        for (int i = pick(40); i > 0; i--) bench->step();
        bench->stop(kWatchdog);
        break;
      case 4:
        bench->run_superframes(1, kWatchdog);
        bench->disable_pulse(1 + pick(4));
        break;
      case 5:
        bench->dut()->tx_enable = 0;
        bench->load_profile(next);
        break;
      default:
        for (int i = pick(300); i > 0; i--) bench->step();
        break;
    }
  }
  if (bench->running()) bench->stop(kWatchdog);
  std::printf("%s:   %ld disable pulses reached a superframe boundary and stopped the side\n", g_suite.c_str(),
              bench->stops_in_pulse);
  return finish(*bench, result);
}

// Random valid profiles over the whole size range, a few superframes each
Result case_random_sizes(int z_max, int count) {
  czf::Rng rng(txtb::named_seed("seed_tx_random_sizes"));
  auto pick = [&rng](int lo, int hi) { return lo + static_cast<int>(rng.next() % static_cast<uint64_t>(hi - lo + 1)); };
  Result result;
  for (int n = 0; n < count && result.pass; n++) {
    ProfileShape shape;
    shape.z = pick(16, z_max);
    shape.mb = pick(4, 16);
    shape.nb = pick(2 * shape.mb, 64);
    shape.max_col_weight = pick(1, 8);
    shape.max_shift = pick(0, 1) == 1;
    czf::Profile profile;
    try {
      profile = txtb::make_profile(shape, rng);
    } catch (const std::runtime_error&) {
      // Narrow rows cannot hold heavy columns, so fall back to weight one
      shape.max_col_weight = 1;
      profile = txtb::make_profile(shape, rng);
    }
    int aw_len = std::min(pick(32, 128), profile.k() - 1);
    std::string tag = "z" + std::to_string(shape.z) + "_mb" + std::to_string(shape.mb) + "_nb" +
                      std::to_string(shape.nb);
    Result one = run_profile("seed_tx_random_sizes_" + tag, profile, txtb::framer_settings(aw_len, rng), 2,
                             0.5 + 0.1 * pick(0, 5), 0.5 + 0.1 * pick(0, 5));
    if (!one.pass) result = {false, tag + ": " + one.detail};
  }
  return result;
}

// Line rate of random profiles with Z of 32 and above, reported as the lowest
Result case_random_rates(int z_max, int count) {
  czf::Rng rng(txtb::named_seed("seed_tx_random_rates"));
  auto pick = [&rng](int lo, int hi) { return lo + static_cast<int>(rng.next() % static_cast<uint64_t>(hi - lo + 1)); };
  Result result;
  double lowest = 1.0;
  std::string worst;
  for (int n = 0; n < count && result.pass; n++) {
    ProfileShape shape;
    shape.z = pick(32, z_max);
    shape.mb = pick(4, 16);
    shape.nb = pick(2 * shape.mb, 64);
    shape.max_col_weight = 1;
    czf::Profile profile = txtb::make_profile(shape, rng);
    std::string tag = "z" + std::to_string(shape.z) + "_mb" + std::to_string(shape.mb) + "_nb" +
                      std::to_string(shape.nb);
    if (!valid_or_fail(profile, &result)) return result;
    auto bench = start_bench("seed_tx_random_rates_" + tag, profile,
                             txtb::framer_settings(std::min(pick(32, 128), profile.k() - 1), rng));
    double rate = measure_line_rate(*bench);
    if (rate < lowest) {
      lowest = rate;
      worst = tag;
    }
    Result one = finish(*bench, Result());
    if (!one.pass) result = {false, tag + ": " + one.detail};
  }
  print_target(g_suite + "_line_rate_random_z32_up", lowest);
  if (!worst.empty()) std::printf("%s:   lowest rate at %s\n", g_suite.c_str(), worst.c_str());
  if (result.pass && lowest < 1.0) result = {false, worst + ": line busy " + std::to_string(100.0 * lowest) + " %"};
  return result;
}

// Short codewords (n of at most 256) with backpressure, three superframes each
const std::vector<Size> kShortSizes = {{16, 4, 8},  {17, 4, 8},  {16, 4, 12}, {16, 6, 12}, {24, 4, 8},
                                       {17, 4, 15}, {17, 7, 15}, {20, 6, 12}, {32, 4, 8},  {16, 8, 16}};

Result case_short_sizes() {
  Result result;
  for (const Size& size : kShortSizes) {
    std::string tag = "z" + std::to_string(size.z) + "_mb" + std::to_string(size.mb) + "_nb" + std::to_string(size.nb);
    czf::Rng rng(txtb::named_seed("seed_tx_short_profile_" + tag));
    ProfileShape shape;
    shape.z = size.z;
    shape.mb = size.mb;
    shape.nb = size.nb;
    shape.max_col_weight = 8;
    czf::Profile profile = txtb::make_profile(shape, rng);
    int aw_len = std::min(32 + size.z % 97, profile.k() - 1);
    Result one = run_profile("seed_tx_short_" + tag, profile, txtb::framer_settings(aw_len, rng), 3, 0.9, 0.75);
    std::printf("%s:   short size %s: %s\n", g_suite.c_str(), tag.c_str(), one.pass ? "ok" : one.detail.c_str());
    if (!one.pass && result.pass) result = {false, tag + ": " + one.detail};
  }
  return result;
}

// Switch between short and long profiles, so superframes start in mid-beat
Result case_short_switch() {
  czf::Rng rng(txtb::named_seed("seed_tx_short_switch_profiles"));
  std::vector<ProfileShape> shapes = {{16, 4, 8, 4, false, false},  {17, 7, 15, 4, false, false},
                                      {48, 5, 21, 4, false, false}, {24, 4, 8, 4, false, true},
                                      {17, 4, 8, 4, false, false},  {32, 4, 8, 4, false, false},
                                      {16, 4, 8, 4, false, false}};
  std::vector<czf::Profile> profiles;
  Result result;
  for (const auto& shape : shapes) {
    profiles.push_back(txtb::make_profile(shape, rng));
    if (!valid_or_fail(profiles.back(), &result)) return result;
  }
  auto bench = start_bench("seed_tx_short_switch", profiles[0], txtb::framer_settings(40, rng));
  bench->offer_rate = 0.95;
  bench->ready_rate = 0.85;
  bench->enable();
  bench->run_superframes(2, kWatchdog);
  for (size_t i = 1; i < profiles.size(); i++) {
    bench->load_profile(profiles[i]);
    bench->run_superframes(2, kWatchdog);
  }
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// Random short profiles, two superframes each, random alignment word and backpressure
Result case_random_short(int count) {
  czf::Rng rng(txtb::named_seed("seed_tx_random_short"));
  auto pick = [&rng](int lo, int hi) { return lo + static_cast<int>(rng.next() % static_cast<uint64_t>(hi - lo + 1)); };
  Result result;
  for (int n = 0; n < count && result.pass; n++) {
    ProfileShape shape;
    shape.z = pick(16, 32);
    int nb_max = std::min(16, txtb::kLineW / shape.z);
    shape.nb = pick(8, nb_max);
    shape.mb = pick(4, shape.nb / 2);
    shape.max_col_weight = pick(1, 8);
    shape.max_shift = pick(0, 1) == 1;
    czf::Profile profile = txtb::make_profile(shape, rng);
    int aw_len = std::min(pick(32, 128), profile.k() - 1);
    std::string tag = "z" + std::to_string(shape.z) + "_mb" + std::to_string(shape.mb) + "_nb" +
                      std::to_string(shape.nb);
    Result one = run_profile("seed_tx_random_short_" + tag, profile, txtb::framer_settings(aw_len, rng), 2,
                             0.5 + 0.1 * pick(0, 5), 0.5 + 0.1 * pick(0, 5));
    if (!one.pass) result = {false, tag + ": " + one.detail};
  }
  return result;
}

// Stops and switches of a short profile while the source has run dry
Result case_short_dry_source() {
  czf::Rng rng(txtb::named_seed("seed_tx_short_dry_profile"));
  ProfileShape shape{17, 4, 8, 4, false, false};
  ProfileShape second_shape{16, 4, 12, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  czf::Profile second = txtb::make_profile(second_shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result) || !valid_or_fail(second, &result)) return result;
  // An alignment word of 32 bits gives 512 payload bits per superframe, so the
  // source runs dry exactly at a superframe end and no later superframe starts
  czf::FramerSettings framer = txtb::framer_settings(32, rng);
  for (int superframes = 1; superframes <= 3; superframes++) {
    for (int switching = 0; switching < 2; switching++) {
      for (int delay = 0; delay < 12; delay++) {
        std::string step = std::to_string(superframes) + " superframes, " + (switching ? "switch " : "stop ") +
                           std::to_string(delay) + " cycles after the last whole beat";
        DryStep dry{profile, second, framer, superframes, delay, switching != 0};
        Result outcome = run_dry_step("seed_tx_short_dry_source", dry, step);
        if (!outcome.pass) return outcome;
      }
    }
  }
  return result;
}

// Fixed n = 128 profile, the same one as in the top-level line rate case
czf::Profile n128_profile() {
  czf::Profile profile;
  profile.z = 16;
  profile.mb = 4;
  profile.nb = 8;
  profile.iter_limit = 8;
  profile.offset = 1;
  const std::vector<std::vector<czf::Entry>> rows = {{{0, 3}, {2, 11}, {4, 5}, {5, 0}},
                                                     {{1, 7}, {3, 14}, {4, 0}, {5, 0}, {6, 0}},
                                                     {{0, 9}, {3, 2}, {6, 0}, {7, 0}},
                                                     {{1, 12}, {2, 6}, {4, 5}, {7, 0}}};
  for (int r = 0; r < profile.mb; r++) {
    profile.order[r] = r;
    profile.weight[r] = static_cast<int>(rows[r].size());
    for (size_t e = 0; e < rows[r].size(); e++) profile.entry[r][e] = rows[r][e];
  }
  return profile;
}

Result case_fixed_n128() {
  czf::Rng rng(txtb::named_seed("seed_tx_fixed_n128_framer"));
  Result result;
  czf::Profile profile = n128_profile();
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_bench("seed_tx_fixed_n128", profile, txtb::framer_settings(48, rng));
  double rate = measure_line_rate(*bench);
  print_target(g_suite + "_line_rate_fixed_n128", rate);
  return rate_result(*bench, result, rate);
}

// Z = 17, n = 306 profile of the top-level short codeword stress run
czf::Profile n306_profile() {
  czf::Profile profile;
  profile.z = 17;
  profile.mb = 9;
  profile.nb = 18;
  profile.iter_limit = 9;
  profile.offset = 4;
  const std::vector<std::vector<czf::Entry>> rows = {
      {{10, 0}, {9, 13}, {7, 11}}, {{10, 0}, {11, 0}, {0, 2}},  {{12, 0}, {11, 0}, {2, 8}},
      {{13, 0}, {1, 0}, {12, 0}},  {{9, 0}, {13, 0}, {14, 0}},  {{4, 6}, {14, 0}, {15, 0}},
      {{15, 0}, {16, 0}, {6, 8}},  {{5, 8}, {8, 0}, {17, 0}, {16, 0}}, {{17, 0}, {3, 0}, {9, 13}}};
  const std::vector<int> order = {1, 5, 2, 7, 8, 6, 3, 4, 0};
  for (int r = 0; r < profile.mb; r++) {
    profile.order[r] = order[r];
    profile.weight[r] = static_cast<int>(rows[r].size());
    for (size_t e = 0; e < rows[r].size(); e++) profile.entry[r][e] = rows[r][e];
  }
  return profile;
}

// Beats that each hold a parity tail, a run and a parity head, with payload gaps and line stalls
Result case_n306_gaps() {
  czf::Rng rng(txtb::named_seed("seed_tx_n306_gaps_framer"));
  const int rounds = 4;
  const long superframes = 100;
  Result result;
  czf::Profile profile = n306_profile();
  if (!valid_or_fail(profile, &result)) return result;
  czf::FramerSettings framer = txtb::framer_settings(63, rng);
  for (int round = 0; round < rounds && result.pass; round++) {
    std::string seed = "seed_tx_n306_gaps_" + std::to_string(round);
    result = run_profile(seed, profile, framer, superframes, 0.5, 0.95);
    std::printf("  round %d of %d: %ld superframes %s\n", round + 1, rounds, superframes,
                result.pass ? "match the model" : "differ");
    if (!result.pass) result.detail = seed + ": " + result.detail;
  }
  return result;
}

// Stops after one to eight superframes and a short delay while the source offers payload in 30 % of the cycles
Result case_slow_source_stops() {
  czf::Rng rng(txtb::named_seed("seed_tx_slow_source_stops_profile"));
  ProfileShape shape{18, 10, 20, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_bench("seed_tx_slow_source_stops", profile, txtb::framer_settings(120, rng));
  bench->offer_rate = 0.3;
  bench->ready_rate = 0.9;
  for (int stop = 0; stop < 40 && !bench->failed(); stop++) {
    int superframes = 1 + stop % 8;
    int delay = 3 * (stop / 8);
    bench->enable();
    bench->run_superframes(superframes, kWatchdog);
    for (int i = 0; i < delay; i++) bench->step();
    bool stopped = bench->stop(20000);
    std::printf("  stop %d, %d superframes and %d cycles in: %s\n", stop + 1, superframes, delay,
                stopped ? "idle" : "not idle");
  }
  return finish(*bench, result);
}

// Superframe that waits for its last payload bits: the source sends whole
// beats that leave superframe number `superframes` short by `short_bits`
struct WaitPoint {
  ProfileShape shape;
  int aw_len;
  int superframes;
  int short_bits;
};

long sf_line_bits(const czf::Profile& profile) { return 8L * profile.n(); }

long wait_beats(const czf::Profile& profile, const WaitPoint& wait, Bench& bench) {
  long payload = wait.superframes * (8L * profile.k() - wait.aw_len) - wait.short_bits;
  if (payload % txtb::kLineW != 0) bench.fail("test setup: the waiting point is not a whole payload beat");
  return payload / txtb::kLineW;
}

// Run to the waiting point and let the line settle there
std::unique_ptr<Bench> start_waiting(const std::string& seed, const czf::Profile& profile, const WaitPoint& wait) {
  czf::Rng rng(txtb::named_seed(seed + "_framer"));
  auto bench = start_bench(seed, profile, txtb::framer_settings(wait.aw_len, rng));
  long beats = wait_beats(profile, wait, *bench);
  bench->offer_limit = beats;
  bench->enable();
  while (bench->payload_beats() < beats && bench->cycle() < kWatchdog && !bench->failed()) bench->step();
  for (int i = 0; i < 300; i++) bench->step();
  long line_limit = wait.superframes * sf_line_bits(profile) + (wait.short_bits == 0 ? txtb::kLineW : 0);
  if (bench->marks_seen() != wait.superframes || bench->line_bits() >= line_limit) {
    bench->fail("test setup: the line did not stop inside superframe " + std::to_string(wait.superframes));
  }
  return bench;
}

// A stop or a switch that comes while a superframe waits for its last payload
// acts at the end of that superframe
Result run_late_decision(const std::string& seed, const WaitPoint& wait, bool switching, int payload_delay) {
  czf::Rng rng(txtb::named_seed(seed + "_profiles"));
  czf::Profile profile = txtb::make_profile(wait.shape, rng);
  ProfileShape second_shape{48, 4, 9, 4, false, false};
  czf::Profile second = txtb::make_profile(second_shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result) || !valid_or_fail(second, &result)) return result;
  auto bench = start_waiting(seed, profile, wait);
  const long boundary = wait.superframes * sf_line_bits(profile);

  // Clear the enable or ask for a switch, then send payload again
  if (switching) {
    bench->dut()->tx_hold = 1;
  } else {
    bench->dut()->tx_enable = 0;
  }
  for (int i = 0; i < payload_delay; i++) bench->step();
  bench->offer_limit = -1;
  if (switching) {
    bench->wait_for([](Vczf_tx_harness* t) { return t->tx_held != 0; }, kWatchdog, "tx_held");
  } else {
    bench->stop(kWatchdog);
  }
  if (!bench->failed() && bench->marks_seen() != wait.superframes) {
    bench->fail(std::to_string(bench->marks_seen() - wait.superframes) + " further superframe(s) after the one that waited");
  } else if (!bench->failed() && !switching && bench->line_bits() != (boundary + txtb::kLineW - 1) / txtb::kLineW * txtb::kLineW) {
    bench->fail("line ends at bit " + std::to_string(bench->line_bits()) + ", not with the superframe that waited");
  }

  // Go on with the new profile, or start again
  if (switching) {
    bench->load_profile(second);
  } else {
    bench->enable();
  }
  bench->run_superframes(2, kWatchdog);
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

// A clear cancelled by a set while the superframe still waits for its payload
// must not stop the side, and no payload bit may be lost
Result run_cancelled_stop(const std::string& seed, const WaitPoint& wait, int low_cycles, int payload_delay) {
  czf::Rng rng(txtb::named_seed(seed + "_profiles"));
  czf::Profile profile = txtb::make_profile(wait.shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  auto bench = start_waiting(seed, profile, wait);
  bool stopped = false;
  bench->dut()->tx_enable = 0;
  for (int i = 0; i < low_cycles; i++) {
    bench->step();
    stopped = stopped || bench->dut()->framer_stopping;
  }
  bench->dut()->tx_enable = 1;
  for (int i = 0; i < payload_delay; i++) {
    bench->step();
    stopped = stopped || bench->dut()->framer_stopping;
  }
  bench->offer_limit = -1;
  long target = bench->marks_seen() + 2;
  while (bench->marks_seen() < target && bench->cycle() < kWatchdog && !bench->failed()) {
    bench->step();
    stopped = stopped || bench->dut()->framer_stopping;
  }
  if (stopped) bench->fail("the side stopped although the set came before the superframe had its payload");
  long boundary = wait.superframes * sf_line_bits(profile);
  const auto& marks = bench->marks();
  if (!bench->failed() && (static_cast<long>(marks.size()) <= wait.superframes ||
                           marks[wait.superframes].beat * txtb::kLineW + marks[wait.superframes].offset != boundary)) {
    bench->fail("the next superframe does not start at line bit " + std::to_string(boundary));
  }
  bench->stop(kWatchdog);
  return finish(*bench, result);
}

Result case_late_stop(const std::string& tag, const WaitPoint& wait) {
  return run_late_decision("seed_tx_late_stop_" + tag, wait, false, 200);
}

Result case_late_switch(const std::string& tag, const WaitPoint& wait, int payload_delay) {
  return run_late_decision("seed_tx_late_switch_" + tag, wait, true, payload_delay);
}

// Clear and set again 0 to 8 cycles apart, payload 28 cycles after the set
Result case_cancel_waiting(const std::string& tag, const WaitPoint& wait) {
  for (int gap = 0; gap <= 8; gap++) {
    Result one = run_cancelled_stop("seed_tx_cancel_waiting_" + tag, wait, gap + 1, 28);
    std::printf("%s:   set %d cycles after the clear: %s\n", g_suite.c_str(), gap, one.pass ? "ok" : one.detail.c_str());
    if (!one.pass) return {false, "gap " + std::to_string(gap) + ": " + one.detail};
  }
  return Result();
}

// Payload at the full rate stops 128 bits before the end of a superframe that
// ends on a beat boundary. A clear 0 to 10 cycles after the last transfer is
// set again 4 cycles later and the payload comes back 3 cycles after the set.
Result case_cancel_race() {
  czf::Rng rng(txtb::named_seed("seed_tx_cancel_race_profile"));
  ProfileShape shape{16, 4, 8, 4, false, false};
  czf::Profile profile = txtb::make_profile(shape, rng);
  Result result;
  if (!valid_or_fail(profile, &result)) return result;
  const WaitPoint wait{shape, 32, 4, 128};
  for (int lag = 0; lag <= 10 && result.pass; lag++) {
    auto bench = start_bench("seed_tx_cancel_race", profile, txtb::framer_settings(wait.aw_len, rng));
    long beats = wait_beats(profile, wait, *bench);
    bench->offer_limit = beats;
    bench->enable();
    while (bench->payload_beats() < beats && bench->cycle() < kWatchdog && !bench->failed()) bench->step();
    bool stopped = false;
    for (int i = 0; i < lag + 7; i++) {
      if (i == lag) bench->dut()->tx_enable = 0;
      if (i == lag + 4) bench->dut()->tx_enable = 1;
      bench->step();
      stopped = stopped || bench->dut()->framer_stopping;
    }
    bench->offer_limit = -1;
    long target = wait.superframes + 2;
    while (bench->marks_seen() < target && bench->cycle() < kWatchdog && !bench->failed()) {
      bench->step();
      stopped = stopped || bench->dut()->framer_stopping;
    }
    if (stopped) bench->fail("the side stopped although the set came before the superframe had its payload");
    bench->stop(kWatchdog);
    result = finish(*bench, Result());
    std::printf("%s:   clear %d cycles after the last transfer: %s\n", g_suite.c_str(), lag,
                result.pass ? "ok" : result.detail.c_str());
    if (!result.pass) result.detail = "clear " + std::to_string(lag) + " cycles after the last transfer: " + result.detail;
  }
  return result;
}

// Cycle of a clear, a switch request or a set after a clear against the
// transfer that ends the wait. A request that reaches the framer input by the
// cycle after the transfer acts at the boundary that the transfer completes.
constexpr int kLastActingLag = 1;

struct SweepPoint {
  std::string tag;
  WaitPoint wait;
};

enum class SweepKind { kStop, kSwitch, kCancel };

Result run_sweep_step(const SweepPoint& point, const czf::Profile& profile, const czf::Profile& second,
                      SweepKind kind, int lag, char* seen) {
  const char* names[] = {" stop ", " switch ", " cancel "};
  std::string step = point.tag + names[static_cast<int>(kind)] + std::to_string(lag);
  auto bench = start_waiting("seed_tx_boundary_sweep_" + point.tag, profile, point.wait);
  const long beats = bench->payload_beats();
  const long offer_at = bench->cycle() + 4;
  if (kind == SweepKind::kCancel) bench->dut()->tx_enable = 0;

  // Send the next beat and change the control input `lag` cycles from its transfer
  bench->expect_restart = (kind == SweepKind::kCancel);
  while (bench->cycle() <= std::max(offer_at, offer_at + lag) && !bench->failed()) {
    if (bench->cycle() == offer_at) bench->offer_limit = -1;
    if (bench->cycle() == offer_at + lag) {
      if (kind == SweepKind::kSwitch) bench->dut()->tx_hold = 1;
      if (kind == SweepKind::kStop) bench->dut()->tx_enable = 0;
      if (kind == SweepKind::kCancel) bench->dut()->tx_enable = 1;
    }
    bench->step();
  }
  if (!bench->failed() && (bench->payload_beats() <= beats || bench->transfer_cycle(beats) != offer_at)) {
    bench->fail("test setup: the beat was not taken in the cycle it was offered");
  }

  // See at which boundary the request acted
  long further = 0;
  bool want_here = lag <= kLastActingLag;
  if (kind == SweepKind::kSwitch) {
    bench->wait_for([](Vczf_tx_harness* t) { return t->tx_held != 0; }, kWatchdog, "tx_held");
    further = bench->marks_seen() - point.wait.superframes;
  } else if (kind == SweepKind::kStop) {
    bench->stop(kWatchdog);
    further = bench->marks_seen() - point.wait.superframes;
  } else {
    // A set in time leaves the line running, a late one stops it at the boundary
    long target = point.wait.superframes + 2;
    while (bench->marks_seen() < target && bench->cycle() < kWatchdog && !bench->failed()) bench->step();
    further = bench->restarts_seen;
    bench->expect_restart = false;
  }
  if (!bench->failed() && further != (want_here ? 0 : 1)) {
    bench->fail(kind == SweepKind::kCancel ? (want_here ? "the set did not cancel the stop" : "a late set cancelled the stop")
                                           : (want_here ? "acted one superframe late" : "acted one superframe early"));
  }
  *seen = further == 0 ? '.' : further == 1 ? '+' : '?';

  // Go on with the new profile, or start again, and check the whole line
  if (kind == SweepKind::kSwitch) {
    bench->load_profile(second);
  } else if (kind == SweepKind::kStop) {
    bench->enable();
  }
  bench->run_superframes(1, kWatchdog);
  bench->stop(kWatchdog);
  return finish_step(*bench, step);
}

Result case_boundary_sweep(const std::vector<SweepPoint>& points) {
  for (const auto& point : points) {
    czf::Rng rng(txtb::named_seed("seed_tx_boundary_sweep_" + point.tag));
    czf::Profile profile = txtb::make_profile(point.wait.shape, rng);
    ProfileShape second_shape{48, 4, 9, 4, false, false};
    czf::Profile second = txtb::make_profile(second_shape, rng);
    Result result;
    if (!valid_or_fail(profile, &result) || !valid_or_fail(second, &result)) return result;
    for (SweepKind kind : {SweepKind::kStop, SweepKind::kSwitch, SweepKind::kCancel}) {
      // A superframe that has all its payload stops at once on a clear, so no set can cancel it
      if (kind == SweepKind::kCancel && point.wait.short_bits == 0) continue;
      std::string seen;
      for (int lag = -1; lag <= kLastActingLag + 2; lag++) {
        char mark = '?';
        Result one = run_sweep_step(point, profile, second, kind, lag, &mark);
        seen += mark;
        if (!one.pass) return one;
      }
      const char* name = kind == SweepKind::kStop ? "stop" : kind == SweepKind::kSwitch ? "switch" : "set after a clear";
      std::printf("%s:   %s %s at lags -1 to %d: %s (. acted at this boundary, + did not)\n", g_suite.c_str(),
                  point.tag.c_str(), name, kLastActingLag + 2, seen.c_str());
    }
  }
  return Result();
}

const std::vector<SweepPoint> kSweepCommon = {
    {"z28_beat_end", {{28, 4, 16, 4, false, false}, 32, 3, 32}},
    {"z28_next_payload", {{28, 4, 16, 4, false, false}, 128, 1, 0}},
    {"z34_beat_end", {{34, 4, 16, 4, false, false}, 32, 2, 64}},
    {"z17_mid_beat", {{17, 4, 16, 4, false, false}, 80, 3, 48}},
    {"z17_aw_only", {{17, 4, 16, 4, false, false}, 128, 7, 32}},
    {"z64_parity_beats", {{64, 8, 24, 4, false, false}, 64, 1, 192}},
    {"short_z16_beat_end", {{16, 4, 8, 4, false, false}, 32, 5, 96}},
    {"short_z21_mid_beat", {{21, 4, 12, 4, false, false}, 32, 2, 64}},
};

const std::vector<ProfileShape> kShortEventShapes = {{16, 4, 8, 4, false, false},
                                                     {17, 7, 15, 8, false, true},
                                                     {24, 4, 8, 4, false, false},
                                                     {20, 5, 12, 4, false, false},
                                                     {48, 5, 21, 8, false, false}};

Result window_result(const txtb::SweepResult& sweep) { return {sweep.pass, sweep.detail}; }

using CaseList = std::vector<std::pair<std::string, std::function<Result()>>>;

// Sizes that differ between the full-size and the layout build
struct BuildSet {
  int z_max;
  int switch_z;
  int reset_z;
  const std::vector<Size>& sizes;
  const std::vector<ProfileShape>& event_shapes;
  const std::vector<ProfileShape>& start_shapes;
};

void add_cases(CaseList& cases, const CaseList& more) { cases.insert(cases.end(), more.begin(), more.end()); }

// Add the cases from the alignment lengths to the random events
void add_event_cases(CaseList& cases, const BuildSet& set) {
  add_cases(cases, {
                       {"aw_len_32", [] { return case_aw_len(32); }},
                       {"aw_len_128", [] { return case_aw_len(128); }},
                       {"row_weight_32", case_row_weight_32},
                       {"sizes", [set] { return case_sizes(set.sizes); }},
                       {"switch", [set] { return case_switch(set.switch_z); }},
                       {"disable", case_disable},
                       {"dry_source", case_dry_source},
                       {"reset", [set] { return case_reset(set.reset_z); }},
                       {"random_sizes", [set] { return case_random_sizes(set.z_max, 48); }},
                       {"random_rates", [set] { return case_random_rates(set.z_max, 24); }},
                       {"random_events_a",
                        [set] { return case_random_events("seed_tx_random_events_a", set.event_shapes, 100); }},
                       {"random_events_b",
                        [set] { return case_random_events("seed_tx_random_events_b", set.event_shapes, 100); }},
                       {"random_events_c",
                        [set] { return case_random_events("seed_tx_random_events_c", set.event_shapes, 100); }},
                   });
}

// Add the short codeword cases and the start rate
void add_short_cases(CaseList& cases, const BuildSet& set) {
  add_cases(cases, {
                       {"short_sizes", case_short_sizes},
                       {"short_switch", case_short_switch},
                       {"short_dry_source", case_short_dry_source},
                       {"random_short", [] { return case_random_short(32); }},
                       {"random_events_short",
                        [] { return case_random_events("seed_tx_random_events_short", kShortEventShapes, 100); }},
                       {"start_rate", [set] { return case_start_rate(set.start_shapes); }},
                       {"n306_gaps", case_n306_gaps},
                       {"slow_source_stops", case_slow_source_stops},
                   });
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  g_context = context.get();

  // The layout build carries Z up to 64 only, so it runs its own size set
#ifdef TX_TB_LAYOUT
  const bool layout = true;
  const int z_max = 64;
#else
  const bool layout = false;
  const int z_max = 256;
#endif
  g_suite = layout ? "tx_layout" : "tx";
  const std::string& suite = g_suite;
  std::printf("%s: Z_MAX %d\n", suite.c_str(), z_max);

  const BuildSet set = layout ? BuildSet{z_max, 48, 50, kSizesLayout, kEventShapesLayout, kStartShapesLayout}
                               : BuildSet{z_max, 100, 100, kSizesFull, kEventShapesFull, kStartShapesFull};

  // Collect the cases in run order
  CaseList cases;
  if (!layout) {
    cases = {
        {"default_code", case_default_code},
        {"z17_shift16_rate", case_z17_shift16},
        {"z64_rate", [] { return case_rate(64, 6, 30); }},
        {"z100_rate", [] { return case_rate(100, 5, 24); }},
        {"z256_rate", [] { return case_rate(256, 4, 12); }},
        {"z32_mb8_rate", [] { return case_rate(32, 8, 20, "_mb8"); }},
        {"z32_mb4_rate", [] { return case_rate(32, 4, 12, "_mb4"); }},
        {"z32_mb4_nb13_rate", [] { return case_rate(32, 4, 13, "_mb4_nb13"); }},
        {"z48_k240_rate", [] { return case_rate(48, 4, 9, "_k240"); }},
        {"z16_k240_rate", [] { return case_rate(16, 6, 21, "_k240"); }},
        {"z24_k240_rate", [] { return case_rate(24, 4, 14, "_k240"); }},
        {"z20_mb8_rate", [] { return case_rate(20, 8, 24, "_mb8"); }},
        {"z17_mb8_rate", [] { return case_rate(17, 8, 32, "_mb8"); }},
        {"z16_n128_rate", [] { return case_rate(16, 4, 8, "_n128"); }},
        {"z17_n136_rate", [] { return case_rate(17, 4, 8, "_n136"); }},
        {"z16_n192_rate", [] { return case_rate(16, 4, 12, "_n192"); }},
        {"z24_n192_rate", [] { return case_rate(24, 4, 8, "_n192"); }},
        {"z17_n255_rate", [] { return case_rate(17, 4, 15, "_n255"); }},
        {"z17_n255_mb7_rate", [] { return case_rate(17, 7, 15, "_n255_mb7"); }},
        {"z32_n256_rate", [] { return case_rate(32, 4, 8, "_n256"); }},
    };
  } else {
    cases = {
        {"z17_shift16_rate", case_z17_shift16},
        {"z64_rate", [] { return case_rate(64, 6, 30); }},
        {"z36_rate", [] { return case_rate(36, 8, 24); }},
    };
  }
  add_event_cases(cases, set);
  if (!layout) {
    cases.push_back({"fixed_n128_rate", case_fixed_n128});
  } else {
    add_cases(cases, {
                         {"z16_n128_rate", [] { return case_rate(16, 4, 8, "_n128"); }},
                         {"z17_n136_rate", [] { return case_rate(17, 4, 8, "_n136"); }},
                         {"z24_n192_rate", [] { return case_rate(24, 4, 8, "_n192"); }},
                         {"z17_n255_rate", [] { return case_rate(17, 4, 15, "_n255"); }},
                     });
  }
  add_short_cases(cases, set);

  // Stops, switches and cancelled stops while a superframe waits for its payload
  std::vector<SweepPoint> sweep = kSweepCommon;
  if (!layout) sweep.push_back({"z256_parity_beats", {{256, 16, 32, 4, false, false}, 64, 1, 192}});
  const WaitPoint wait_z28{{28, 4, 16, 4, false, false}, 32, 3, 32};
  const WaitPoint wait_z34{{34, 4, 16, 4, false, false}, 32, 2, 64};
  const WaitPoint wait_z16{{16, 4, 8, 4, false, false}, 32, 5, 96};
  const WaitPoint wait_z17{{17, 4, 16, 4, false, false}, 80, 3, 48};
  add_cases(cases, {
                       {"late_stop_z28", [wait_z28] { return case_late_stop("z28", wait_z28); }},
                       {"late_switch_z34", [wait_z34] { return case_late_switch("z34", wait_z34, 39); }},
                       {"late_stop_short_z16", [wait_z16] { return case_late_stop("short_z16", wait_z16); }},
                       {"late_switch_short_z16", [wait_z16] { return case_late_switch("short_z16", wait_z16, 20); }},
                       {"late_stop_z17", [wait_z17] { return case_late_stop("z17", wait_z17); }},
                       {"late_switch_z17", [wait_z17] { return case_late_switch("z17", wait_z17, 20); }},
                       {"cancel_waiting_short_z21",
                        [] { return case_cancel_waiting("short_z21", {{21, 4, 12, 4, false, false}, 32, 2, 64}); }},
                       {"cancel_waiting_z17", [wait_z17] { return case_cancel_waiting("z17", wait_z17); }},
                       {"cancel_race", case_cancel_race},
                       {"boundary_sweep", [sweep] { return case_boundary_sweep(sweep); }},
                       {"start_window_sweep",
                        [z_max] { return window_result(txtb::start_window_sweep(g_context, g_suite, z_max)); }},
                       {"resume_window_sweep",
                        [z_max] { return window_result(txtb::resume_window_sweep(g_context, g_suite, z_max)); }},
                   });

  // Run only the cases named by +case= arguments, when there are any
  std::vector<std::string> only;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+case=", 0) == 0) only.push_back(arg.substr(6));
  }

  // Mutant runs stop at the first failing case
  const char* stop_first_env = std::getenv("TX_TB_STOP_FIRST");
  const bool stop_first = stop_first_env != nullptr && std::string(stop_first_env) == "1";

  int passed = 0;
  int failed = 0;
  int not_run = 0;
  for (const auto& [name, run] : cases) {
    if (!only.empty() && std::find(only.begin(), only.end(), name) == only.end()) continue;
    if (stop_first && failed > 0) {
      not_run++;
      continue;
    }
    context->errorCount(0);
    Result result;
    try {
      result = run();
    } catch (const std::exception& error) {
      result = {false, std::string("exception: ") + error.what()};
    }
    if (result.pass && context->errorCount() > 0) result = {false, "RTL assertion failed"};
    std::printf("%s: %-18s %s%s%s\n", suite.c_str(), name.c_str(), result.pass ? "PASS" : "FAIL",
                result.pass ? "" : ": ", result.detail.c_str());
    std::fflush(stdout);
    (result.pass ? passed : failed)++;
  }
  if (not_run > 0) {
    std::printf("%s: %d passed, %d failed, %d not run after the first failure\n", suite.c_str(), passed, failed,
                not_run);
  } else {
    std::printf("%s: %d passed, %d failed\n", suite.c_str(), passed, failed);
  }
  return failed == 0 ? 0 : 1;
}
