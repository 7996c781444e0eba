// Transmit window sweeps

#include "window_sweep.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <vector>

#include "tx_bench.h"

namespace txtb {

namespace {

// Cycles below are those of the top level. The control register drives the
// unit one cycle after the CTRL write completes, so a set or a clear raised at
// the harness in cycle u completes at the top in S = u - 1 or C = u - 1. The
// switch controller raises tx_hold two cycles after an accepted TX_SELECT
// completes, so a select raised in cycle u completes in C = u - 2. tx_hold
// falls in D itself, the cycle of the switch-done pulse. Both streams reach
// the unit directly, so their transfers fall in the same cycles at both levels.
constexpr long kControlLag = 1;
constexpr long kSelectLag = 2;

// Two register writes complete at least two cycles apart, one setup and one access phase each
constexpr long kWriteSpacing = 2;

// Windows of the interface specification. A request that completes later than
// ANCHOR + N must act at the boundary of the transfer rule, and one inside the
// window at that boundary or an earlier one of the same run. The start window
// ends four cycles after the later of S and L, the resume window at D + 1.
enum class Anchor { kSet, kSetOrLastLineBeat, kSwitchDone };
constexpr Anchor kStartAnchor = Anchor::kSetOrLastLineBeat;
constexpr long kStartWindow = 4;
constexpr Anchor kResumeAnchor = Anchor::kSwitchDone;
constexpr long kResumeWindow = 1;

struct AnchorEvents {
  long set = 0;
  long last_line_beat = 0;
  long switch_done = 0;
};

long anchor_cycle(Anchor anchor, const AnchorEvents& events) {
  if (anchor == Anchor::kSet) return events.set;
  if (anchor == Anchor::kSetOrLastLineBeat) return std::max(events.set, events.last_line_beat);
  return events.switch_done;
}

constexpr long kWatchdog = 400000;
constexpr int kSettle = 8;
constexpr int kQuietCycles = 4;
constexpr long kPastWindow = 2;
constexpr long kNearCycles = 1;
constexpr long kBetweenSamples = 1;
constexpr int kQueuedMax = 4;
constexpr int kRandomZMax = 64;
constexpr int kLeadSuperframes = 8;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

struct Stall {
  std::string tag;
  std::function<bool(long)> ready;
};

std::vector<Stall> stall_patterns(const std::string& seed) {
  const uint64_t key = named_seed(seed + "_stalls");
  return {
      {"ready", [](long) { return true; }},
      {"alternate", [](long cycle) { return cycle % 2 == 0; }},
      {"bursts", [](long cycle) { return cycle % 16 < 10; }},
      {"random", [key](long cycle) { return mix(key ^ static_cast<uint64_t>(cycle)) % 10 < 7; }},
  };
}

struct WindowProfile {
  std::string tag;
  czf::Profile code;
  czf::FramerSettings framer;
  int first_superframes = 1;
};

long sf_payload(const WindowProfile& profile) { return 8L * profile.code.k() - profile.framer.aw_len; }
long sf_line_bits(const WindowProfile& profile) { return 8L * profile.code.n(); }
long round_up(long bits) { return (bits + kLineW - 1) / kLineW * kLineW; }

// Draw fixed shapes, then random ones
std::vector<WindowProfile> window_profiles(const std::string& seed, int z_max) {
  czf::Rng rng(named_seed(seed + "_profiles"));
  auto pick = [&rng](int lo, int hi) { return lo + static_cast<int>(rng.next() % static_cast<uint64_t>(hi - lo + 1)); };
  struct Draw {
    std::string tag;
    ProfileShape shape;
    int aw_len;
    int first_superframes;
  };
  std::vector<Draw> draws = {
      {"z16_nb8_aw63", {16, 4, 8, 4, false, false}, 63, 2},  // smallest superframe payload
      {"z16_nb8_aw32", {16, 4, 8, 4, false, false}, 32, 8},  // full queue holds three boundaries
      {"z32_nb9", {32, 4, 9, 4, false, false}, 128, 2},      // payload and line end on beat ends
      {"z" + std::to_string(z_max) + "_mb16", {z_max, 16, 32, 4, false, false}, 128, 1},
  };
  for (int i = 0; i < 2; i++) {
    ProfileShape shape;
    shape.z = pick(16, std::min(z_max, kRandomZMax));
    shape.mb = pick(4, 16);
    shape.nb = pick(2 * shape.mb, 32);
    shape.max_col_weight = pick(1, 4);
    int k = (shape.nb - shape.mb) * shape.z;
    std::string tag = "random_z" + std::to_string(shape.z) + "_mb" + std::to_string(shape.mb) + "_nb" +
                      std::to_string(shape.nb);
    draws.push_back({tag, shape, pick(32, std::min(128, k - 1)), pick(1, 2)});
  }

  std::vector<WindowProfile> profiles;
  for (auto& draw : draws) {
    WindowProfile profile;
    profile.tag = draw.tag;
    try {
      profile.code = make_profile(draw.shape, rng);
    } catch (const std::runtime_error&) {
      // Narrow rows cannot hold heavy columns, so fall back to weight one
      draw.shape.max_col_weight = 1;
      profile.code = make_profile(draw.shape, rng);
    }
    profile.framer = framer_settings(draw.aw_len, rng);
    profile.first_superframes = draw.first_superframes;
    profiles.push_back(profile);
  }
  return profiles;
}

// Count the superframes that the transfer rule gives a run, with every payload
// beat counted at its own transfer cycle
long rule_superframes(const Bench& bench, long start_bit, long payload, long request, bool select) {
  for (long j = 0;; j++) {
    long beat = (start_bit + j * payload) / kLineW;
    if (beat >= bench.payload_beats()) return j;
    long transfer = bench.transfer_cycle(beat);
    if (select ? request < transfer : request <= transfer) return j;
  }
}

std::unique_ptr<Bench> new_bench(VerilatedContext* context, const std::string& seed, const WindowProfile& profile,
                                 const Stall& stall) {
  auto bench = std::make_unique<Bench>(context, seed);
  bench->ready_pattern = stall.ready;
  bench->reset(4);
  bench->set_framer(profile.framer);
  bench->load_profile(profile.code);
  return bench;
}

bool wait_until(Bench& bench, const std::function<bool()>& done, const std::string& what) {
  while (!done()) {
    if (bench.failed()) return false;
    if (bench.cycle() >= kWatchdog) {
      bench.fail("watchdog: " + what);
      return false;
    }
    bench.step();
  }
  return !bench.failed();
}

void step_to(Bench& bench, long cycle) {
  while (bench.cycle() < cycle && !bench.failed()) bench.step();
}

// Run the first superframes. The beat that holds the next superframe's first
// bit is offered only with the request, so the request acts at the run's end.
struct FirstRun {
  long end_bit = 0;
  long request_cycle = 0;
  long last_transfer = 0;
};

FirstRun run_first(Bench& bench, const WindowProfile& profile, int queued, bool select) {
  FirstRun first;
  first.end_bit = profile.first_superframes * sf_payload(profile);
  const long whole = first.end_bit / kLineW;
  bench.offer_limit = whole;
  bench.dut()->tx_enable = 1;
  wait_until(bench, [&] { return bench.payload_beats() >= whole; }, "payload of the first run");

  // Drain the line
  int quiet = 0;
  while (quiet < kQuietCycles && !bench.failed()) {
    if (bench.cycle() >= kWatchdog) bench.fail("watchdog: line of the first run not quiet");
    quiet = bench.dut()->m_axis_txc_tvalid ? 0 : quiet + 1;
    bench.step();
  }

  // Raise the request and offer the queue
  first.request_cycle = bench.cycle();
  if (select) {
    bench.dut()->tx_hold = 1;
  } else {
    bench.dut()->tx_enable = 0;
  }
  bench.offer_limit = whole + (first.end_bit % kLineW != 0 ? 1 : 0) + queued;
  const long last_beat = (first.end_bit - 1) / kLineW;
  wait_until(bench, [&] { return bench.payload_beats() > last_beat; }, "last payload beat of the first run");
  if (!bench.failed()) first.last_transfer = bench.transfer_cycle(last_beat);
  return first;
}

// Wait for the stop or the hold
bool settle_after(Bench& bench, bool select) {
  for (int i = 0; i < 4; i++) bench.step();
  if (select) return wait_until(bench, [&] { return bench.dut()->tx_held != 0; }, "tx_held after the select");
  if (!wait_until(bench, [&] { return bench.dut()->tx_idle != 0; }, "tx_idle after the clear")) return false;
  const long beats = bench.line_beats();
  for (int i = 0; i < kSettle; i++) bench.step();
  if (!bench.dut()->tx_idle || bench.line_beats() != beats) bench.fail("line beats after tx_idle rose");
  return !bench.failed();
}

// Raise a clear or a select that completes at the top in cycle request, and wait for the stop or the hold
void raise_request(Bench& bench, long request, bool select) {
  step_to(bench, request + (select ? kSelectLag : kControlLag));
  if (select) {
    bench.dut()->tx_hold = 1;
  } else {
    bench.dut()->tx_enable = 0;
  }
  settle_after(bench, select);
}

// Stop a held side at its switch boundary
void stop_held(Bench& bench, const WindowProfile& profile) {
  bench.broadcast(profile.code);
  bench.dut()->tx_enable = 0;
  bench.dut()->tx_hold = 0;
  settle_after(bench, false);
}

// Outcome of one request of a sweep
struct StepSeen {
  long request = 0;
  long anchor = 0;
  long rule = 0;
  long seen = 0;
  std::string error;
};

std::string beats_text(int beats) { return std::to_string(beats) + (beats == 1 ? " beat" : " beats"); }

std::string offset_text(long offset) {
  return std::string("ANCHOR ") + (offset >= 0 ? "+ " : "- ") + std::to_string(std::labs(offset));
}

std::string describe(const std::string& inputs, const StepSeen& step) {
  return inputs + ", C = " + offset_text(step.request - step.anchor) + ": expected " + std::to_string(step.rule) +
         " superframe(s), seen " + std::to_string(step.seen);
}

// Check one step against the rule and the model
void judge(Bench& bench, StepSeen& step, long window) {
  if (bench.failed()) {
    step.error = bench.error();
    return;
  }
  std::string why;
  if (step.seen < 0) {
    step.error = "stop before the start boundary";
  } else if (step.seen > step.rule) {
    step.error = "stop later than the rule boundary";
  } else if (step.request > step.anchor + window && step.seen != step.rule) {
    step.error = "stop off the rule boundary after the window";
  } else if (!bench.check(&why)) {
    step.error = why;
  }
}

enum class SetMode { kStopping, kIdle };

const char* set_name(SetMode mode) { return mode == SetMode::kStopping ? "set while stopping" : "set when idle"; }

struct StartPoint {
  const WindowProfile* profile;
  const Stall* stall;
  int queued;
  SetMode set;
  std::string seed;
};

// Run one start with a clear or a select `offset` cycles after S
StepSeen run_start_step(VerilatedContext* context, const StartPoint& point, bool select, long offset) {
  const WindowProfile& profile = *point.profile;
  auto bench = new_bench(context, point.seed, profile, *point.stall);
  FirstRun first = run_first(*bench, profile, point.queued, false);
  const long first_superframes = profile.first_superframes;

  // Set once the stop can no longer be cancelled
  long set_at = std::max(first.last_transfer + 1 + kControlLag, first.request_cycle + kWriteSpacing);
  if (point.set == SetMode::kIdle) {
    wait_until(*bench, [&] { return bench->dut()->tx_idle != 0; }, "tx_idle after the first run");
    for (int i = 0; i < kSettle; i++) bench->step();
    set_at = bench->cycle();
  }
  step_to(*bench, set_at);
  bench->dut()->tx_enable = 1;
  bench->offer_limit = -1;
  const long set_cycle = set_at - kControlLag;

  // Raise the swept request
  StepSeen step;
  step.request = set_cycle + offset;
  raise_request(*bench, step.request, select);

  // Find the anchor
  const long last_line_beat = round_up(first_superframes * sf_line_bits(profile)) / kLineW - 1;
  wait_until(*bench, [&] { return bench->line_beats() > last_line_beat; }, "last line beat of the first run");
  if (bench->failed()) {
    step.error = bench->error();
    return step;
  }
  step.anchor = anchor_cycle(kStartAnchor, {set_cycle, bench->line_cycle(last_line_beat), 0});

  // Compare with the rule and the model
  const long start_bit = round_up(first.end_bit);
  step.rule = rule_superframes(*bench, start_bit, sf_payload(profile), step.request, select);
  step.seen = bench->marks_seen() - first_superframes;
  if (select) stop_held(*bench, profile);
  bench->set_segments({{profile.code, profile.framer, first_superframes, true},
                       {profile.code, profile.framer, step.seen, true}});
  judge(*bench, step, kStartWindow);
  return step;
}

struct ResumePoint {
  const WindowProfile* from;
  const WindowProfile* to;
  const Stall* stall;
  int queued;
  std::string seed;
};

// Run one switch with a clear or a select `offset` cycles after D
StepSeen run_resume_step(VerilatedContext* context, const ResumePoint& point, bool select, long offset) {
  const WindowProfile& from = *point.from;
  const WindowProfile& to = *point.to;
  auto bench = new_bench(context, point.seed, from, *point.stall);
  FirstRun first = run_first(*bench, from, point.queued, true);
  const long first_superframes = from.first_superframes;

  // Load the new profile
  wait_until(*bench, [&] { return bench->dut()->tx_held != 0; }, "tx_held for the switch");
  bench->broadcast(to.code);
  StepSeen step;
  const long done_cycle = bench->cycle();
  bench->dut()->tx_hold = 0;
  bench->offer_limit = -1;
  step.anchor = anchor_cycle(kResumeAnchor, {0, 0, done_cycle});

  // Raise the swept request
  step.request = done_cycle + offset;
  raise_request(*bench, step.request, select);
  if (bench->failed()) {
    step.error = bench->error();
    return step;
  }

  // Compare with the rule and the model
  step.rule = rule_superframes(*bench, first.end_bit, sf_payload(to), step.request, select);
  step.seen = bench->marks_seen() - first_superframes;
  if (select) stop_held(*bench, to);
  bench->set_segments({{from.code, from.framer, first_superframes, false}, {to.code, to.framer, step.seen, true}});
  judge(*bench, step, kResumeWindow);
  return step;
}

// Count deviations per group
struct Tally {
  long requests = 0;
  long deviations = 0;
  long largest = LONG_MIN;
  long failures = 0;

  void add(const StepSeen& step) {
    requests++;
    if (!step.error.empty()) failures++;
    if (step.seen != step.rule) {
      deviations++;
      largest = std::max(largest, step.request - step.anchor);
    }
  }
  std::string text() const {
    std::string out = std::to_string(deviations) + " of " + std::to_string(requests) + " off the rule boundary";
    if (deviations > 0) out += ", the latest at " + offset_text(largest);
    if (failures > 0) out += ", " + std::to_string(failures) + " failed";
    return out;
  }
};

struct Totals {
  std::map<std::string, Tally> by_profile;
  std::map<std::string, Tally> by_stall;
  Tally all;
  SweepResult result;

  void add(const std::string& profile, const std::string& stall, const StepSeen& step, const std::string& inputs) {
    by_profile[profile].add(step);
    by_stall[stall].add(step);
    all.add(step);
    if (step.error.empty()) return;
    if (result.pass) result = {false, step.error + " (" + describe(inputs, step) + ")"};
    std::printf("    FAIL %s: %s\n", describe(inputs, step).c_str(), step.error.c_str());
  }

  void print(const std::string& suite, const std::string& name) const {
    for (const auto& [tag, tally] : by_profile) {
      std::printf("%s:   %s profile %s: %s\n", suite.c_str(), name.c_str(), tag.c_str(), tally.text().c_str());
    }
    for (const auto& [tag, tally] : by_stall) {
      std::printf("%s:   %s stalls %s: %s\n", suite.c_str(), name.c_str(), tag.c_str(), tally.text().c_str());
    }
    std::printf("%s:   %s all: %s\n", suite.c_str(), name.c_str(), all.text().c_str());
  }
};

std::string largest_text(const Tally& tally) {
  return tally.deviations == 0 ? "none off" : "latest off at " + offset_text(tally.largest);
}

// Clears and selects of one queue depth
struct QueueTally {
  Tally clear;
  Tally select;

  void add(bool is_select, const StepSeen& step) { (is_select ? select : clear).add(step); }
  std::string text(int queued) const {
    return " q" + std::to_string(queued) + " clear " + largest_text(clear) + ", select " + largest_text(select) + ";";
  }
};

// Pick the queue depths. A queue shorter than a superframe's payload decides
// no boundary past the start, so long superframes take 0, 1 and 4 beats only.
std::vector<int> queue_depths(const WindowProfile& profile) {
  if (sf_payload(profile) > kQueuedMax * kLineW) return {0, 1, kQueuedMax};
  std::vector<int> depths;
  for (int queued = 0; queued <= kQueuedMax; queued++) depths.push_back(queued);
  return depths;
}

// Pick the request offsets from S. The first is always the earliest, and its
// step measures the anchor for the rest.
std::vector<long> start_offsets(long anchor_offset) {
  const long near_set = kWriteSpacing + kNearCycles;
  const long near_anchor = anchor_offset - kNearCycles;
  const long stride = std::max(1L, (near_anchor - near_set) / kBetweenSamples);
  std::vector<long> offsets;
  for (long offset = kWriteSpacing; offset <= anchor_offset + kStartWindow + kPastWindow; offset++) {
    if (offset < near_set || offset >= near_anchor || (offset - near_set) % stride == 0) offsets.push_back(offset);
  }
  return offsets;
}

}  // namespace

SweepResult start_window_sweep(VerilatedContext* context, const std::string& suite, int z_max) {
  const std::string seed = "seed_tx_start_window";
  const auto profiles = window_profiles(seed, z_max);
  const auto stalls = stall_patterns(seed);
  Totals totals;
  for (const auto& profile : profiles) {
    int status = czf::validate(profile.code);
    if (status != czf::kValid) return {false, profile.tag + ": profile rejected by the model validator"};
    for (const auto& stall : stalls) {
      for (SetMode set : {SetMode::kStopping, SetMode::kIdle}) {
        std::string line;
        for (int queued : queue_depths(profile)) {
          StartPoint point{&profile, &stall, queued, set,
                           seed + "_" + profile.tag + "_" + stall.tag + "_q" + std::to_string(queued)};
          QueueTally tally;
          std::vector<long> offsets = {kWriteSpacing};
          for (int select = 0; select < 2; select++) {
            for (size_t i = 0; i < offsets.size(); i++) {
              const long offset = offsets[i];
              StepSeen step = run_start_step(context, point, select != 0, offset);
              if (select == 0 && i == 0 && step.error.empty()) {
                offsets = start_offsets(step.anchor - (step.request - offset));
              }
              std::string inputs = profile.tag + ", " + stall.tag + " line, " + beats_text(queued) + " queued, " +
                                   set_name(set) + ", " + (select ? "select" : "clear") + " at S + " +
                                   std::to_string(offset);
              tally.add(select != 0, step);
              totals.add(profile.tag, stall.tag, step, inputs);
            }
          }
          line += tally.text(queued);
        }
        std::printf("%s:   start %s %s %s:%s\n", suite.c_str(), profile.tag.c_str(), stall.tag.c_str(),
                    set_name(set), line.c_str());
        std::fflush(stdout);
      }
    }
  }
  totals.print(suite, "start");
  return totals.result;
}

SweepResult resume_window_sweep(VerilatedContext* context, const std::string& suite, int z_max) {
  const std::string seed = "seed_tx_resume_window";
  const auto profiles = window_profiles(seed, z_max);
  const auto stalls = stall_patterns(seed);
  Totals totals;
  for (const WindowProfile& target : profiles) {
    // Switch from the smallest profile. The framer settings stay through a
    // switch, so both take the new profile's settings cut to fit. The first
    // run ends nearest after a payload beat start to fill the queue.
    WindowProfile from = profiles.front();
    WindowProfile to = target;
    to.framer.aw_len = std::min(to.framer.aw_len, from.code.k() - 1);
    from.framer = to.framer;
    from.first_superframes = 1;
    for (int superframes = 2; superframes <= kLeadSuperframes; superframes++) {
      long offset = superframes * sf_payload(from) % kLineW;
      if (offset < from.first_superframes * sf_payload(from) % kLineW) from.first_superframes = superframes;
    }
    for (const auto* profile : {&from, &to}) {
      if (czf::validate(profile->code) != czf::kValid) {
        return {false, profile->tag + ": profile rejected by the model validator"};
      }
    }
    for (const auto& stall : stalls) {
      std::string line;
      for (int queued = 0; queued <= kQueuedMax; queued++) {
        ResumePoint point{&from, &to, &stall, queued,
                          seed + "_" + to.tag + "_" + stall.tag + "_q" + std::to_string(queued)};
        QueueTally tally;
        for (int select = 0; select < 2; select++) {
          for (long offset = 0; offset <= kResumeWindow + kPastWindow; offset++) {
            StepSeen step = run_resume_step(context, point, select != 0, offset);
            std::string inputs = from.tag + " to " + to.tag + ", " + stall.tag + " line, " + beats_text(queued) +
                                 " offered in the hold, " + (select ? "select" : "clear") + " at D + " +
                                 std::to_string(offset);
            tally.add(select != 0, step);
            totals.add(to.tag, stall.tag, step, inputs);
          }
        }
        line += tally.text(queued);
      }
      std::printf("%s:   resume %s to %s %s:%s\n", suite.c_str(), from.tag.c_str(), to.tag.c_str(),
                  stall.tag.c_str(), line.c_str());
      std::fflush(stdout);
    }
  }
  totals.print(suite, "resume");
  return totals.result;
}

}  // namespace txtb
