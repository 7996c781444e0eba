// Transmit run start cases

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "Vtop.h"
#include "tests.h"
#include "tx_runs.h"

namespace top_tb {
namespace {

// Start window. A clear or a select that completes up to kWindowCycles after the anchor may act at
// any boundary from the start of the run up to the one that the transfer rule gives, and one that
// completes later must act exactly there. The anchor is the later of the set (S) and the transfer
// of the last line beat before the start (L).
enum class Anchor { kSet, kLastLineBeat, kLater };
constexpr Anchor kAnchor = Anchor::kLater;
constexpr long kWindowCycles = 4;

std::string signed_text(long value) { return (value >= 0 ? "+" : "") + std::to_string(value); }

// Clock that releases a held line in a chosen cycle, whatever wait is running then
struct Clock {
  Bench& b;
  long release = -1;

  void tick() {
    if (b.cycle == release) b.txc.hold = false;
    b.tick();
  }
  void run(long cycles) {
    for (long i = 0; i < cycles; ++i) tick();
  }
  void run_to(long cycle) {
    while (b.cycle < cycle) tick();
  }
  bool wait_for(const std::function<bool()>& done, long limit) {
    long end = b.cycle + limit;
    while (!done()) {
      if (b.cycle >= end) return false;
      tick();
    }
    return true;
  }

  // Write and return the cycle of its completing edge
  long write(uint16_t addr, uint32_t data) { return timed_write(b, addr, data, [this] { tick(); }); }

  uint32_t status() {
    ApbResult result;
    timed_access(b, false, kRegStatus, 0, [this] { tick(); }, result);
    return result.data;
  }
  bool wait_status(uint32_t mask, uint32_t value, long limit) {
    long end = b.cycle + limit;
    while (b.cycle < end)
      if ((status() & mask) == value) return true;
    return false;
  }
};

std::string superframes_text(int boundary) {
  return std::to_string(boundary + 1) + (boundary == 0 ? " superframe" : " superframes");
}

// Port events of one trial
struct Events {
  int first_superframes = -1;  // superframes of the first run, or -1 to take them from the rule
  long first_clear = -1;
  long set = -1;
  long event = -1;
  bool select = false;
};

struct StartSetup {
  const czf::Profile* profile;
  const czf::Profile* other;  // selected in place of the second clear, or null
  czf::FramerSettings framer;
};

// Figures of a sweep
struct Tally {
  int trials = 0;
  int failed = 0;
  int deviations = 0;
  long latest_deviation = -kNever;
  long latest_from_set = -kNever;
  long latest_from_last_beat = -kNever;
  long least_anchor_offset = kNever;
  long most_anchor_offset = -kNever;

  void report(const std::string& what) const {
    std::printf("  %s: %d trials, clear or select from %s to %s cycles after the anchor, %d deviations from the "
                "rule boundary, %d failed\n",
                what.c_str(), trials, signed_text(least_anchor_offset).c_str(),
                signed_text(most_anchor_offset).c_str(), deviations, failed);
    if (deviations)
      std::printf("  %s: largest C - anchor with a deviation: %s (window %ld), largest C - S %s, largest C - L %s\n",
                  what.c_str(), signed_text(latest_deviation).c_str(), kWindowCycles,
                  signed_text(latest_from_set).c_str(),
                  latest_from_last_beat == -kNever ? "none" : signed_text(latest_from_last_beat).c_str());
    else
      std::printf("  %s: largest C - anchor with a deviation: none\n", what.c_str());
  }
};

long anchor_of(long set, long last_line_beat) {
  switch (kAnchor) {
    case Anchor::kSet: return set;
    case Anchor::kLastLineBeat: return last_line_beat;
    case Anchor::kLater: return std::max(set, last_line_beat);
  }
  return set;
}

// Finish a trial after its clear or select and stop the side
void finish(Clock& clock, const StartSetup& setup, const Events& events) {
  Bench& b = clock.b;
  if (!events.select) {
    b.check(clock.wait_status(kStTxIdle, kStTxIdle, kSettleLimit), "TX_IDLE did not rise after the second clear");
    b.txp.on = false;
    clock.run(50);
    return;
  }
  b.check(clock.wait_status(kStTxSwitchPending, 0, kSettleLimit), "transmit switch did not complete");
  b.check(tx_active_of(clock.status()) == 2, "TX_ACTIVE is not 2 after the switch");
  size_t marks = b.txc.marks.size();
  b.require(clock.wait_for([&] { return b.txc.marks.size() >= marks + 2; }, kSettleLimit),
            "line stopped after the switch");
  clock.write(kRegCtrl, 0);
  b.check(clock.wait_status(kStTxIdle, kStTxIdle, kSettleLimit), "TX_IDLE did not rise after the final clear");
  b.txp.on = false;
  clock.run(50);
}

// Judge the run that the set starts against the transfer rule and the start window
void judge(Bench& b, const StartSetup& setup, const Events& events, const std::string& inputs, Tally& tally) {
  const czf::Profile& profile = *setup.profile;
  const long payload_bits = payload_per_superframe(profile, setup.framer);
  const std::string event_name = events.select ? "select" : "clear";
  ++tally.trials;
  int errors = b.errors;

  // Find the first run's stop and the start of the second
  const long first_count = events.first_superframes >= 0
                               ? events.first_superframes
                               : rule_boundary(b, 0, payload_bits, events.first_clear, false) + 1;
  const long last_bit = first_count * payload_bits - 1;
  b.require(first_count == 0 || events.set > transfer_cycle(b, last_bit),
            inputs + ": the set completes in cycle " + std::to_string(events.set) +
                ", no later than the transfer of the first run's last payload bit, so it cancels the stop");
  const long begin = round_up(first_count * superframe_bits(profile));
  const long first_bit = round_up(first_count * payload_bits);
  long last_line_beat = kNever;
  if (first_count > 0) {
    if (begin / kLine <= static_cast<long>(b.txc.cycles.size())) last_line_beat = b.txc.cycles[begin / kLine - 1];
    b.require(last_line_beat != kNever, inputs + ": the first run's last line beat was never transferred");
  }

  // Without a line beat before the start the set alone is the anchor
  const long anchor = first_count > 0 ? anchor_of(events.set, last_line_beat) : events.set;
  const long from_anchor = events.event - anchor;

  // Count the superframes of the second run before its stop or switch
  std::vector<long> marks;
  for (long mark : b.txc.marks)
    if (mark >= begin) marks.push_back(mark);
  const long length = superframe_bits(profile);
  int seen = -1;
  for (size_t i = 0; i < marks.size() && marks[i] == begin + (seen + 1) * length; ++i) {
    bool whole = i + 1 < marks.size() ? marks[i + 1] - marks[i] == length : !events.select;
    if (!whole) break;
    ++seen;
  }
  const int rule = rule_boundary(b, first_bit, payload_bits, events.event, events.select);

  // Check the line against the model
  RunWant second = repeat(profile, seen + 1);
  if (events.select) {
    second.tail = setup.other;
    second.tail_min = 1;
  }
  std::string content = compare_runs(b, setup.framer, {0, begin}, {repeat(profile, first_count), second});

  // Print and check
  std::string where = first_count == 0 ? std::string("first run sent nothing")
                                       : "first run of " + superframes_text(first_count - 1) + " ends with line beat " +
                                             std::to_string(begin / kLine - 1) + " in cycle " +
                                             std::to_string(last_line_beat);
  std::string verdict = seen == rule ? "as the rule"
                        : from_anchor > kWindowCycles ? "deviation after the window"
                                                      : "deviation in the window";
  std::vector<long> deciding;
  for (int boundary = -1; boundary <= std::max(rule, seen) + 1; ++boundary) {
    long transfer = transfer_cycle(b, first_bit + (boundary + 1) * payload_bits);
    deciding.push_back(transfer == kNever ? -1 : transfer);
  }
  std::printf("  %s: S %ld, %s C %ld (S%s, anchor%s), %s, second run decided in cycles %s: rule %s, seen %s, %s\n",
              inputs.c_str(), events.set, event_name.c_str(), events.event,
              signed_text(events.event - events.set).c_str(), signed_text(from_anchor).c_str(), where.c_str(),
              join(deciding).c_str(), superframes_text(rule).c_str(), superframes_text(seen).c_str(), verdict.c_str());
  const std::string failure = inputs + ", S " + std::to_string(events.set) + ", L " +
                              (first_count > 0 ? std::to_string(last_line_beat) : std::string("none")) +
                              ", " + event_name + " C " + std::to_string(events.event) + ": expected ";
  b.check(content.empty(), failure + "the line to match the model, seen " + content);
  b.check(seen <= rule, failure + "at most " + superframes_text(rule) + " before the stop, seen " +
                            superframes_text(seen));
  if (from_anchor > kWindowCycles)
    b.check(seen == rule, failure + superframes_text(rule) + " (C - anchor " + signed_text(from_anchor) +
                              "), seen " + superframes_text(seen));

  // Record the figures
  tally.least_anchor_offset = std::min(tally.least_anchor_offset, from_anchor);
  tally.most_anchor_offset = std::max(tally.most_anchor_offset, from_anchor);
  if (seen != rule) {
    ++tally.deviations;
    tally.latest_deviation = std::max(tally.latest_deviation, from_anchor);
    tally.latest_from_set = std::max(tally.latest_from_set, events.event - events.set);
    if (first_count > 0)
      tally.latest_from_last_beat = std::max(tally.latest_from_last_beat, events.event - last_line_beat);
  }
  if (b.errors != errors) ++tally.failed;
}

// Side stopped with payload left

// Stop the first run with its last payload beat and extra whole beats offered together, so the
// side takes the extra beats while it stops. Then set, offer payload every cycle and clear delay
// cycles after the set.
void leftover_trial(Bench& b, const StartSetup& setup, int first_run, long extra, long delay, Tally& tally,
                    std::vector<long>& reached) {
  Clock clock{b};
  const czf::Profile& profile = *setup.profile;
  start_fresh(b, setup.framer, {setup.profile});
  const long payload_bits = payload_per_superframe(profile, setup.framer);
  const long held_beat = (first_run * payload_bits - 1) / kLine;
  Events events;

  // Run until only the last payload beat of the first run is missing
  offer(b, held_beat);
  clock.write(kRegCtrl, 1);
  b.require(clock.wait_for([&] { return beats_taken(b) == held_beat; }, kSettleLimit), "payload not taken");
  clock.run(100);
  events.first_clear = clock.write(kRegCtrl, 0);

  // Offer that beat and the extra beats, then wait for the stop
  offer(b, 1 + extra);
  b.check(clock.wait_status(kStTxIdle, kStTxIdle, kSettleLimit), "TX_IDLE did not rise after the first clear");
  clock.run(20);
  const long left = beats_taken(b) - round_up(first_run * payload_bits) / kLine;
  reached.push_back(left);

  // Set, offer payload, clear
  events.set = clock.write(kRegCtrl, 1);
  offer(b, -1);
  clock.run(delay - 2);
  events.event = clock.write(kRegCtrl, 0);
  finish(clock, setup, events);
  const std::string inputs = std::to_string(extra) + " beats offered, " + std::to_string(left) + " left";
  judge(b, setup, events, inputs + ", clear at S+" + std::to_string(delay), tally);
}

// A first run whose payload ends inside a beat has left at most three whole beats in every run so
// far, so four are required only where it ends with a beat
template <int kZ, int kAwLen, int kFirstRun>
void leftover_case(Bench& b, const Options&) {
  czf::Profile profile = make_profile(kZ, 4, 8, 2, b.data_rng);
  StartSetup setup{&profile, nullptr, framer_with_len(kAwLen)};
  const long first_payload = kFirstRun * payload_per_superframe(profile, setup.framer);
  const long required = first_payload % kLine == 0 ? 4 : 3;
  std::printf("  %s, first run of %d superframes and %ld payload bits\n", describe(profile, setup.framer).c_str(),
              kFirstRun, first_payload);
  std::printf("  the clear is swept from S+2, because S+1 would need a second APB access in the set's access phase\n");
  Tally tally;
  std::vector<long> reached;
  for (long extra = 1; extra <= 4; ++extra)
    for (long delay = 2; delay <= 10; ++delay) leftover_trial(b, setup, kFirstRun, extra, delay, tally, reached);
  tally.report("leftover beats");

  // Check that the sweep reached every leftover count it needs
  const long most = *std::max_element(reached.begin(), reached.end());
  for (long left = 1; left <= required; ++left)
    b.check(std::count(reached.begin(), reached.end(), left) > 0,
            "no trial left " + std::to_string(left) + " whole beats from the stop");
  std::printf("  the side took at most %ld whole beats while it stopped%s\n", most,
              most < 4 ? ", so the trials offering 4 have the last one taken after the set" : "");
}

// Set while the side is still stopping

constexpr int kFirstRunSuperframes = 4;

// The last payload beat of the first run is held back for 100 cycles, the first clear completes,
// and payload comes every cycle from then on. The set completes set_after cycles after the
// transfer of the held beat, and the second clear or the select event_after cycles after the set.
// A nonzero stall holds the line from the first clear for that many cycles.
struct StoppingPlan {
  long set_after = 3;
  long event_after = 4;
  long stall = 0;
  bool select = false;
};

// Returns L - S
long stopping_trial(Bench& b, const StartSetup& setup, const StoppingPlan& plan, Tally& tally,
                    const std::string& label) {
  Clock clock{b};
  const czf::Profile& profile = *setup.profile;
  start_fresh(b, setup.framer, {setup.profile, setup.other});
  const long payload_bits = payload_per_superframe(profile, setup.framer);
  const long held_beat = (kFirstRunSuperframes * payload_bits - 1) / kLine;
  Events events;
  events.select = plan.select;

  // Run until the held beat is missing, then offer nothing for 100 cycles
  offer(b, held_beat);
  clock.write(kRegCtrl, 1);
  b.require(clock.wait_for([&] { return beats_taken(b) == held_beat; }, kSettleLimit), "payload not taken");
  clock.run(100);

  // Clear, hold the line, offer payload every cycle
  events.first_clear = clock.write(kRegCtrl, 0);
  if (plan.stall) {
    b.txc.hold = true;
    clock.release = b.cycle + plan.stall;
  }
  offer(b, -1);

  // Set after the transfer of the held beat
  b.require(clock.wait_for([&] { return beats_taken(b) > held_beat; }, kSettleLimit), "held beat not taken");
  clock.run(plan.set_after - 2);
  events.set = clock.write(kRegCtrl, 1);

  // Clear or select
  clock.run_to(events.set + plan.event_after - 1);
  events.event = plan.select ? clock.write(kRegTxSelect, 2) : clock.write(kRegCtrl, 0);
  finish(clock, setup, events);
  b.require(clock.release < 0 || b.cycle > clock.release, "line still held at the end of the trial");
  judge(b, setup, events, label + "set at T+" + std::to_string(plan.set_after) + ", " +
                              (plan.select ? "select" : "clear") + " at S+" + std::to_string(plan.event_after),
        tally);

  const long begin = round_up(kFirstRunSuperframes * superframe_bits(profile));
  return b.txc.cycles.at(begin / kLine - 1) - events.set;
}

void print_stopping(const StartSetup& setup) {
  std::printf("  %s, first run of %d superframes\n", describe(*setup.profile, setup.framer).c_str(),
              kFirstRunSuperframes);
  if (setup.other) std::printf("  selected profile: %s\n", describe(*setup.other, setup.framer).c_str());
  std::printf("  T is the transfer of the first run's last payload beat\n");
}

// Set three cycles after T, clear from kFirst to kLast cycles after the set
template <long kFirst, long kLast>
void stopping_ready(Bench& b, const Options&) {
  czf::Profile profile = make_profile(25, 4, 8, 2, b.data_rng);
  StartSetup setup{&profile, nullptr, framer_with_len(32)};
  print_stopping(setup);
  Tally tally;
  for (long after = kFirst; after <= kLast; ++after) {
    StoppingPlan plan;
    plan.event_after = after;
    stopping_trial(b, setup, plan, tally, "");
  }
  tally.report("stopping, line ready");
}

// Line held from the first clear, the second clear or the select swept over S+2 to S+6 and
// around L. A first trial with the event long after the set finds L - S.
template <bool kSelect>
void stopping_stalled(Bench& b, const Options&) {
  czf::Profile profile = make_profile(25, 4, 8, 2, b.data_rng);
  czf::Profile other = make_profile(16, 4, 8, 2, b.data_rng);
  StartSetup setup{&profile, kSelect ? &other : nullptr, framer_with_len(32)};
  print_stopping(setup);
  Tally tally;
  for (long stall : {50L, 150L, 300L}) {
    const std::string label = "stall " + std::to_string(stall) + ", ";
    StoppingPlan plan;
    plan.stall = stall;
    plan.select = kSelect;
    plan.event_after = stall + 60;
    const long last_from_set = stopping_trial(b, setup, plan, tally, label);
    std::printf("  stall %ld: L is S%s\n", stall, signed_text(last_from_set).c_str());
    std::vector<long> afters;
    for (long after = 2; after <= 6; ++after) afters.push_back(after);
    for (long after = last_from_set - 6; after <= last_from_set + 8; ++after)
      if (after > 6) afters.push_back(after);
    for (long after : afters) {
      plan.event_after = after;
      stopping_trial(b, setup, plan, tally, label);
    }
  }
  tally.report(kSelect ? "stopping, line stalled, select" : "stopping, line stalled, clear");
}

// Payload at the full rate, Z 16: the first clear completes before the transfer of the last
// payload beat of superframe 4, whose rest holds the first bits of superframe 5, the set
// set_after cycles after that transfer and the second clear event_after cycles after the set
constexpr int kFullRateSuperframes = 5;

void full_rate_trial(Bench& b, const StartSetup& setup, long set_after, long event_after, Tally& tally) {
  Clock clock{b};
  const czf::Profile& profile = *setup.profile;
  start_fresh(b, setup.framer, {setup.profile});
  const long payload_bits = payload_per_superframe(profile, setup.framer);
  const long last_beat = (kFullRateSuperframes * payload_bits - 1) / kLine;
  Events events;

  // Payload every cycle from the enable
  offer(b, -1);
  clock.write(kRegCtrl, 1);

  // Clear so that it completes before the last payload beat of superframe 4
  b.require(clock.wait_for([&] { return beats_taken(b) >= last_beat - 1; }, kSettleLimit), "payload not taken");
  events.first_clear = clock.write(kRegCtrl, 0);
  b.require(transfer_cycle(b, last_beat * kLine) > events.first_clear,
            "the first clear completes after the transfer of the last payload beat of superframe 4");

  // Set after that transfer, then clear again
  b.require(clock.wait_for([&] { return beats_taken(b) > last_beat; }, kSettleLimit), "payload not taken");
  clock.run(set_after - 2);
  events.set = clock.write(kRegCtrl, 1);
  clock.run_to(events.set + event_after - 1);
  events.event = clock.write(kRegCtrl, 0);
  finish(clock, setup, events);
  const int first_rule = rule_boundary(b, 0, payload_bits, events.first_clear, false);
  b.check(first_rule + 1 == kFullRateSuperframes, "the first clear acts after " + superframes_text(first_rule) +
                                                     " by the rule, the case needs " +
                                                     std::to_string(kFullRateSuperframes));
  judge(b, setup, events, "set at T+" + std::to_string(set_after) + ", clear at S+" + std::to_string(event_after),
        tally);
}

void print_full_rate(const StartSetup& setup) {
  std::printf("  %s, payload every cycle, first run of %d superframes\n",
              describe(*setup.profile, setup.framer).c_str(), kFullRateSuperframes);
  std::printf("  T is the transfer of the beat that holds the last payload bit of superframe %d\n",
              kFullRateSuperframes - 1);
}

// Set kSetFirst to kSetLast cycles after T, clear kClearFirst to kClearLast cycles after the set
template <long kSetFirst, long kSetLast, long kClearFirst, long kClearLast>
void full_rate(Bench& b, const Options&) {
  czf::Profile profile = make_profile(16, 4, 8, 2, b.data_rng);
  StartSetup setup{&profile, nullptr, framer_with_len(32)};
  print_full_rate(setup);
  Tally tally;
  for (long set_after = kSetFirst; set_after <= kSetLast; ++set_after)
    for (long after = kClearFirst; after <= kClearLast; ++after) full_rate_trial(b, setup, set_after, after, tally);
  tally.report("full rate");
}

// Empty first run

// Superframes of the first run that the line shows, with the second run after them, or -1
int first_run_seen(const Bench& b, const StartSetup& setup, int most) {
  const czf::Profile& profile = *setup.profile;
  for (int count = 0; count <= most; ++count) {
    const long begin = round_up(count * superframe_bits(profile));
    RunWant second;
    second.tail = &profile;
    if (compare_runs(b, setup.framer, {0, begin}, {repeat(profile, count), second}).empty()) return count;
  }
  return -1;
}

// Payload is offered every cycle. A set starts the side, a clear two cycles later cuts the run at
// its own start while the side takes payload beats, and a set two cycles after that clear starts
// the second run on the four beats that the side holds by then. The second clear completes
// event_after cycles after that set.
void empty_run_trial(Bench& b, const StartSetup& setup, long event_after, Tally& tally) {
  Clock clock{b};
  start_fresh(b, setup.framer, {setup.profile});
  Events events;

  // Offer payload, then set, clear, set and clear
  offer(b, -1);
  clock.write(kRegCtrl, 1);
  events.first_clear = clock.write(kRegCtrl, 0);
  events.set = clock.write(kRegCtrl, 1);
  clock.run_to(events.set + event_after - 1);
  events.event = clock.write(kRegCtrl, 0);
  finish(clock, setup, events);

  // Check that the first run sent nothing
  std::string taken;
  for (size_t beat = 0; beat < 6 && beat < b.txp.cycles.size(); ++beat)
    taken += (taken.empty() ? "S" : ", S") + signed_text(b.txp.cycles[beat] - events.set);
  const std::string inputs = "clear at S+" + std::to_string(event_after) + ", payload beats taken at " + taken;
  const int first_seen = first_run_seen(b, setup, 4);
  b.require(first_seen <= 0, inputs + ": the first clear completes in cycle " + std::to_string(events.first_clear) +
                                 " and the first run sent " + superframes_text(first_seen - 1) +
                                 ", so the trial cannot start from an empty run");
  events.first_superframes = 0;
  judge(b, setup, events, inputs, tally);
}

void after_empty_run(Bench& b, const Options&) {
  czf::Profile profile = make_profile(16, 4, 8, 2, b.data_rng);
  StartSetup setup{&profile, nullptr, framer_with_len(32)};
  std::printf("  %s, first run cut at its start, second run on four queued beats\n",
              describe(profile, setup.framer).c_str());
  Tally tally;
  for (long after = 2; after <= 8; ++after) empty_run_trial(b, setup, after, tally);
  tally.report("after an empty run");
}

}  // namespace

const std::vector<TestCase>& tx_start_tests() {
  static const std::vector<TestCase> tests = {
      {"tx_start_leftover_z16_aw32", leftover_case<16, 32, 8>, true, 1000000, Build::kLayout},
      {"tx_start_leftover_z16_aw63", leftover_case<16, 63, 4>, true, 1000000, Build::kLayout},
      {"tx_start_leftover_z25_aw32", leftover_case<25, 32, 4>, true, 1000000, Build::kLayout},
      {"tx_start_leftover_z25_aw96", leftover_case<25, 96, 4>, true, 1000000, Build::kLayout},
      {"tx_start_stopping_ready_clear_s4", stopping_ready<4, 4>, true, 100000, Build::kLayout},
      {"tx_start_stopping_ready_sweep", stopping_ready<2, 16>, true, 1000000, Build::kLayout},
      {"tx_start_full_rate_clear_s5", full_rate<2, 2, 5, 5>, true, 100000, Build::kLayout},
      {"tx_start_full_rate_sweep", full_rate<2, 4, 2, 20>, true, 1000000, Build::kLayout},
      {"tx_start_stalled_clear_sweep", stopping_stalled<false>, true, 2000000, Build::kLayout},
      {"tx_start_stalled_select_sweep", stopping_stalled<true>, true, 2000000, Build::kLayout},
      {"tx_start_after_empty_run", after_empty_run, true, 200000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
