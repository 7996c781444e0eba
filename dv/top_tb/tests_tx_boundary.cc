// Transmit superframe boundary cases

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vtop.h"
#include "tests.h"
#include "tx_runs.h"

namespace top_tb {
namespace {

// Rule of a boundary, from the cycle T of the payload transfer of the beat that holds the first
// payload bit of the superframe after it. A clear or a select that completes before T acts at the
// boundary, one that completes more than this many cycles after T acts at the boundary after,
// and in between either may happen. A set after a clear that acts at the boundary cancels the
// stop when it completes before the transfer of the last payload bit of the superframe before
// the boundary, and does not when it completes more than this many cycles after that transfer.
constexpr long kUndecidedCycles = 0;

// Clear the enable with payload flowing and wait for the stop
void stop_side(Bench& b) {
  b.write(kRegCtrl, 0);
  b.check(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the final clear");
  b.txp.on = false;
  b.run(50);
}

// First payload bit of the superframe after the boundary that follows superframe boundary of a
// run, whose transfer decides that boundary. Boundary -1 is the start of the run.
long reference_bit(const czf::Profile& profile, const czf::FramerSettings& framer, int boundary) {
  return (boundary + 1) * payload_per_superframe(profile, framer);
}

// Name a stop after count superframes followed by a new run at the next beat, if that is what the
// line shows, with the payload bits it dropped
std::string stop_and_restart(Bench& b, const czf::FramerSettings& framer, const czf::Profile& profile, int count) {
  const long at = round_up(count * 8L * profile.n());
  if (!compare_runs(b, framer, {0, at}, {repeat(profile, count), RunWant{{}, &profile, 1}}).empty()) return "";
  const long used = count * payload_per_superframe(profile, framer);
  return "stop after superframe " + std::to_string(count - 1) + " and a new run at line bit " + std::to_string(at) +
         ", payload bits " + std::to_string(used) + " to " + std::to_string(round_up(used) - 1) + " not sent";
}

// Stop or switch while a superframe waits for its last payload bits. The source gives every
// payload bit up to short_bits before the end of superframe waiting, the line stalls there,
// and 300 cycles later the clear (or the select of next) is written. Payload comes again every
// cycle payload_delay cycles after it.
void late_boundary(Bench& b, const czf::Profile& profile, const czf::Profile* next, int waiting, long short_bits,
                   long payload_delay) {
  czf::FramerSettings framer = framer_with_len(32);
  std::printf("  %s, AW_LEN %d\n", describe(profile).c_str(), framer.aw_len);
  if (next) std::printf("  selected profile: %s\n", describe(*next).c_str());
  std::vector<const czf::Profile*> profiles = {&profile};
  if (next) profiles.push_back(next);
  start_fresh(b, framer, profiles);

  // Feed all but the last short_bits payload bits of the waiting superframe
  const long given = (waiting + 1) * payload_per_superframe(profile, framer) - short_bits;
  b.require(given % kLine == 0, "the short superframe does not end the payload on a beat boundary");
  offer(b, given / kLine);
  b.write(kRegCtrl, 1);
  wait_line_stalled(b);
  b.run(300);
  b.check(static_cast<long>(b.txc.marks.size()) == waiting + 1,
          "superframe " + std::to_string(waiting) + " has not started before the event, superframes start at " +
              join(b.txc.marks));
  std::printf("  line waits at bit %zu in superframe %d, %ld payload bits short\n", b.txc.line.size(), waiting,
              short_bits);

  // Clear or select, then payload every cycle
  long event = next ? timed_write(b, kRegTxSelect, 2) : timed_write(b, kRegCtrl, 0);
  b.run(payload_delay);
  offer(b, -1);
  std::printf("  %s at cycle %ld, payload every cycle from cycle %ld\n", next ? "TX_SELECT 2" : "CTRL 0", event,
              b.cycle);

  std::vector<long> starts = {0};
  std::vector<RunWant> wants = {repeat(profile, waiting + 1)};
  if (!next) {
    // Check the stop, then start again
    b.check(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the clear");
    long stopped = static_cast<long>(b.txc.line.size());
    b.run(1000);
    b.check(static_cast<long>(b.txc.line.size()) == stopped, "line beats after TX_IDLE rose");
    std::printf("  side stopped with %zu superframes, line ends at bit %ld\n", b.txc.marks.size(), stopped);
    starts.push_back(stopped);
    wants.push_back(RunWant{{}, &profile, 2});
    b.write(kRegCtrl, 1);
  } else {
    b.check(wait_switch_done(b, kSettleLimit), "transmit switch did not complete");
    b.check(tx_active_of(b.read(kRegStatus)) == 2, "TX_ACTIVE is not 2 after the switch");
    wants.back().tail = next;
    wants.back().tail_min = 2;
  }

  // Let two more superframes out, then stop
  size_t marks = b.txc.marks.size();
  b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 3; }, kSettleLimit), "line stopped after the event");
  stop_side(b);
  std::string seen = compare_runs(b, framer, starts, wants);
  b.check(seen.empty(), seen);
  if (seen.empty()) std::printf("  %zu superframes match the model\n", b.txc.marks.size());
}

void stop_late_z28(Bench& b, const Options&) {
  czf::Profile profile = make_profile(28, 4, 16, 2, b.data_rng);
  late_boundary(b, profile, nullptr, 2, 32, 200);
}

void stop_late_short(Bench& b, const Options&) {
  czf::Profile profile = make_profile(16, 4, 8, 2, b.data_rng);
  late_boundary(b, profile, nullptr, 4, 96, 200);
}

// Superframe of 11.25 beats that ends at bit 64 of its last beat
void stop_late_mid_beat(Bench& b, const Options&) {
  czf::Profile profile = make_profile(24, 4, 15, 2, b.data_rng);
  late_boundary(b, profile, nullptr, 0, 32, 200);
}

void switch_late_z34(Bench& b, const Options&) {
  czf::Profile profile = make_profile(34, 4, 16, 2, b.data_rng);
  czf::Profile next = make_profile(40, 4, 12, 2, b.data_rng);
  late_boundary(b, profile, &next, 1, 64, 39);
}

void switch_late_short(Bench& b, const Options&) {
  czf::Profile profile = make_profile(16, 4, 8, 2, b.data_rng);
  czf::Profile next = make_profile(24, 4, 8, 2, b.data_rng);
  late_boundary(b, profile, &next, 4, 96, 39);
}

void switch_late_mid_beat(Bench& b, const Options&) {
  czf::Profile profile = make_profile(24, 4, 15, 2, b.data_rng);
  czf::Profile next = make_profile(34, 4, 16, 2, b.data_rng);
  late_boundary(b, profile, &next, 0, 32, 39);
}

// Clear and set again while a superframe waits for its last payload bits: the set comes before
// the boundary, so the side must not stop
void cancelled_stop(Bench& b, const czf::Profile& profile, int waiting, long short_bits, long gap, long payload_delay,
                    int& failures) {
  czf::FramerSettings framer = framer_with_len(32);
  start_fresh(b, framer, {&profile});
  const long given = (waiting + 1) * payload_per_superframe(profile, framer) - short_bits;
  b.require(given % kLine == 0, "the short superframe does not end the payload on a beat boundary");
  offer(b, given / kLine);
  b.write(kRegCtrl, 1);
  wait_line_stalled(b);
  b.run(300);

  // Clear, set after the gap, then payload every cycle
  long clear = timed_write(b, kRegCtrl, 0);
  b.run(gap);
  long set = timed_write(b, kRegCtrl, 1);
  b.run(payload_delay);
  offer(b, -1);
  size_t marks = b.txc.marks.size();
  b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 2; }, kSettleLimit), "line stopped after the set");
  stop_side(b);

  RunWant want = repeat(profile, waiting + 1);
  want.tail = &profile;
  want.tail_min = 2;
  std::string seen = compare_runs(b, framer, {0}, {want});
  std::string stop = seen.empty() ? "" : stop_and_restart(b, framer, profile, waiting + 1);
  if (!stop.empty()) seen = stop;
  std::printf("  gap %ld: clear at cycle %ld, set at cycle %ld: %s\n", gap, clear, set,
              seen.empty() ? "no stop, line matches the model" : seen.c_str());
  b.check(seen.empty(), "gap " + std::to_string(gap) + ": " + seen);
  failures += seen.empty() ? 0 : 1;
}

void cancel_gaps_z21(Bench& b, const Options&) {
  czf::Profile profile = make_profile(21, 4, 12, 2, b.data_rng);
  std::printf("  %s, AW_LEN 32, superframe 1 ends at bit 192 of line beat 15\n", describe(profile).c_str());
  int failures = 0;
  for (long gap = 0; gap <= 8; ++gap) cancelled_stop(b, profile, 1, 64, gap, 28, failures);
  std::printf("  %d of 9 gaps failed\n", failures);
}

// Payload at the full rate stops 128 bits before the end of superframe 11 (line bit 12,288). The
// clear is written clear_delay cycles after the last beat is taken, the set four cycles after the
// clear and payload comes again four cycles after the set. Superframe 11 cannot end before the
// set, so a clear that counts for the boundary after it is cancelled. A clear that completes within
// kUndecidedCycles of the transfer deciding the boundary before superframe 11 may stop the side
// there instead, and the set then starts a new run at the next beat.
void cancel_race_short(Bench& b, const Options&) {
  czf::Profile profile = make_profile(16, 4, 8, 2, b.data_rng);
  czf::FramerSettings framer = framer_with_len(32);
  const int waiting = 11;
  const long given = (waiting + 1) * payload_per_superframe(profile, framer) - 128;
  const long boundary_before = waiting * 8L * profile.n();
  std::printf("  %s, AW_LEN 32, payload stops at bit %ld, superframe %d from line bit %ld to %ld\n",
              describe(profile).c_str(), given, waiting, boundary_before, (waiting + 1) * 8L * profile.n());
  int failures = 0;
  for (long clear_delay = 0; clear_delay <= 8; ++clear_delay) {
    start_fresh(b, framer, {&profile});
    offer(b, given / kLine);
    b.write(kRegCtrl, 1);
    b.require(b.wait_for([&] { return static_cast<long>(b.txp.taken.size()) >= given; }, kSettleLimit),
              "payload not taken");
    b.run(clear_delay);
    long clear = timed_write(b, kRegCtrl, 0);
    b.run(4);
    long set = timed_write(b, kRegCtrl, 1);
    b.run(4);
    offer(b, -1);
    size_t marks = b.txc.marks.size();
    b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 3; }, kSettleLimit), "line stopped after the set");
    stop_side(b);

    // Judge against both outcomes the rule can allow
    const long offset = clear - transfer_cycle(b, reference_bit(profile, framer, waiting - 1));
    RunWant go_on;
    go_on.tail = &profile;
    go_on.tail_min = waiting + 3;
    std::string seen = compare_runs(b, framer, {0}, {go_on});
    std::string outcome = "no stop";
    for (int stopped = waiting; stopped <= waiting + 1 && !seen.empty(); ++stopped) {
      std::string stop = stop_and_restart(b, framer, profile, stopped);
      if (stop.empty()) continue;
      outcome = stop;
      if (stopped == waiting && offset <= kUndecidedCycles) {
        seen.clear();
        outcome += ", allowed this close to the deciding transfer";
      } else {
        seen = outcome;
      }
    }
    std::printf("  clear %+ld cycles from the transfer deciding line bit %ld, set %ld cycles after the clear: %s\n",
                offset, boundary_before, set - clear, seen.empty() ? outcome.c_str() : seen.c_str());
    b.check(seen.empty(), "clear " + std::to_string(offset) + " cycles from the deciding transfer: " + seen);
    failures += seen.empty() ? 0 : 1;
  }
  std::printf("  %d of 9 clear cycles failed\n", failures);
}

// Sweeps of the cycle of a clear, a select or a cancelling set against the payload transfers
// that decide a boundary, judged by the rule above

enum class Event { kClear, kSelect };
enum class Feed { kWaiting, kFlowing };

struct RuleSetup {
  const czf::Profile* profile;
  const czf::Profile* other;
  czf::FramerSettings framer;
  std::vector<int> superframes;  // the boundaries after these superframes are swept
};

void describe_boundary(const czf::Profile& profile, const czf::FramerSettings& framer, int s) {
  const long next_start = (s + 1) * 8L * profile.n();
  const long reference = reference_bit(profile, framer, s);
  const long in_beat = reference % kLine;
  std::string where = in_beat ? "the reference beat holds the last " + std::to_string(in_beat) +
                                    " payload bits of superframe " + std::to_string(s)
                              : "superframe " + std::to_string(s) + " has all its payload before the reference beat";
  if (next_start % kLine + framer.aw_len >= kLine) where += ", the next superframe's first line beat holds only alignment bits";
  std::printf("  boundary after superframe %d at line bit %ld, reference payload bit %ld, %s\n", s, next_start,
              reference, where.c_str());
}

struct TrialResult {
  long offset;  // event completion minus the reference transfer of the swept boundary
  int acted;    // boundary the event acted at, -1 for the start of the run
  bool fits;
  bool allowed;
};

// One trial: fresh start, the event at a chosen cycle, then the line judged by the rule. In the
// waiting feed the payload stops before the reference beat and is released lead cycles after the
// access starts (before it when lead is negative). In the flowing feed payload comes every cycle
// and the access starts lead cycles after the reference beat minus four is taken.
TrialResult rule_trial(Bench& b, const RuleSetup& setup, int s, Event event, Feed feed, long lead) {
  const czf::Profile& profile = *setup.profile;
  start_fresh(b, setup.framer, {setup.profile, setup.other});
  const long reference_beat = reference_bit(*setup.profile, setup.framer, s) / kLine;

  // Bring the line up to the event
  long access_at = 0;
  long release_at = -1;
  if (feed == Feed::kWaiting) {
    offer(b, reference_beat);
    b.write(kRegCtrl, 1);
    wait_line_stalled(b);
    b.check(static_cast<int>(b.txc.marks.size()) == s + 1,
            "superframe " + std::to_string(s) + " has not started while the source waits");
    access_at = std::max(0L, -lead);
    release_at = access_at + lead;
  } else {
    offer(b, -1);
    b.write(kRegCtrl, 1);
    b.require(b.wait_for([&] { return beats_taken(b) >= reference_beat - 4; }, kSettleLimit), "payload not taken");
    access_at = lead;
  }

  // Start the access and release the payload on their cycles
  long done = -1;
  for (long i = 0; done < 0 || i <= release_at; ++i) {
    if (i == access_at) {
      if (event == Event::kClear) b.apb_start(true, kRegCtrl, 0);
      else b.apb_start(true, kRegTxSelect, 2);
    }
    if (i == release_at) offer(b, -1);
    b.tick();
    if (i >= access_at && done < 0 && !b.apb_busy()) done = b.cycle - 1;
  }
  ApbResult access = b.apb_finish();
  b.check(!access.error, "event write got pslverr");

  // Finish the run
  if (event == Event::kClear) {
    b.check(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the clear");
    b.txp.on = false;
    b.run(50);
  } else {
    b.check(wait_switch_done(b, kSettleLimit), "transmit switch did not complete");
    size_t marks = b.txc.marks.size();
    b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 2; }, kSettleLimit), "line stopped after the switch");
    stop_side(b);
  }

  // Find the boundary the event acted at
  const long reference_transfer = transfer_cycle(b, reference_bit(*setup.profile, setup.framer, s));
  const bool reference_never = reference_transfer == kNever;
  TrialResult result{reference_never ? kNever : done - reference_transfer, -1, false, false};
  std::string seen;
  for (int acted = -1; acted <= s + 6 && !result.fits; ++acted) {
    RunWant want = repeat(profile, acted + 1);
    if (event == Event::kSelect) {
      want.tail = setup.other;
      want.tail_min = 1;
    }
    std::string why = compare_runs(b, setup.framer, {0}, {want});
    result.fits = why.empty();
    if (result.fits) result.acted = acted;
    if (acted == s) seen = why;
  }

  // Judge the boundary by the rule
  if (result.fits) {
    long reference = transfer_cycle(b, reference_bit(*setup.profile, setup.framer, result.acted));
    bool late_enough = reference == kNever || done <= reference + kUndecidedCycles;
    bool not_due_earlier = true;
    for (int j = -1; j < result.acted; ++j) not_due_earlier = not_due_earlier && done >= transfer_cycle(b, reference_bit(*setup.profile, setup.framer, j));
    result.allowed = late_enough && not_due_earlier;
  }
  std::string what = !result.fits        ? "the line fits no boundary (" + seen + ")"
                     : result.acted < 0 ? std::string("acts at the start of the run")
                                        : "acts at the boundary after superframe " + std::to_string(result.acted);
  std::string when = reference_never ? "before the reference beat, which was never taken"
                                     : std::to_string(result.offset) + " cycles from the reference transfer";
  std::printf("  lead %+ld: %s completes %s, %s%s\n", lead, event == Event::kClear ? "clear" : "select", when.c_str(),
              what.c_str(), result.fits && !result.allowed ? ", which the rule does not allow" : "");
  b.check(result.allowed, std::string(event == Event::kClear ? "clear" : "select") + " completing " + when + ": " +
                              what + (result.fits ? ", not allowed by the rule" : ""));
  return result;
}

void boundary_rule(Bench& b, const RuleSetup& setup, Event event, Feed feed) {
  const czf::Profile& profile = *setup.profile;
  std::printf("  %s, AW_LEN %d\n", describe(profile).c_str(), setup.framer.aw_len);
  if (event == Event::kSelect) std::printf("  selected profile: %s\n", describe(*setup.other).c_str());
  const long first = feed == Feed::kWaiting ? -kUndecidedCycles - 6 : 0;
  const long last = kUndecidedCycles + (feed == Feed::kWaiting ? 6 : 12);
  int bad = 0;
  int trials = 0;
  for (int s : setup.superframes) {
    describe_boundary(profile, setup.framer, s);
    long lowest = kNever;
    long highest = -kNever;
    for (long lead = first; lead <= last; ++lead) {
      TrialResult result = rule_trial(b, setup, s, event, feed, lead);
      bad += result.allowed ? 0 : 1;
      ++trials;
      if (result.offset == kNever) continue;
      lowest = std::min(lowest, result.offset);
      highest = std::max(highest, result.offset);
    }
    std::printf("  completions from %+ld to %+ld cycles of the reference transfer\n", lowest, highest);
  }
  std::printf("  %d of %d trials break the rule\n", bad, trials);
}

// Superframes of 14 beats, waiting for 192 and 32 payload bits
RuleSetup long_setup(Bench& b, czf::Profile& profile, czf::Profile& other) {
  profile = make_profile(28, 4, 16, 2, b.data_rng);
  other = make_profile(40, 4, 12, 2, b.data_rng);
  return {&profile, &other, framer_with_len(32), {1, 2}};
}

// Superframes of four beats, waiting for 96 and 32 payload bits, and superframe 7, whose payload
// ends with its 15th beat
RuleSetup short_setup(Bench& b, czf::Profile& profile, czf::Profile& other) {
  profile = make_profile(16, 4, 8, 2, b.data_rng);
  other = make_profile(24, 4, 8, 2, b.data_rng);
  return {&profile, &other, framer_with_len(32), {4, 6, 7}};
}

// Odd superframes of Z 21, nb 16 start at bit 128 of a beat, so AW_LEN 128 fills that beat
RuleSetup alignment_long_setup(Bench& b, czf::Profile& profile, czf::Profile& other) {
  profile = make_profile(21, 4, 16, 2, b.data_rng);
  other = make_profile(28, 4, 16, 2, b.data_rng);
  return {&profile, &other, framer_with_len(128), {0, 2}};
}

// Superframe 1 of Z 21, nb 12 starts at bit 224 of a beat, so AW_LEN 32 fills that beat
RuleSetup alignment_short_setup(Bench& b, czf::Profile& profile, czf::Profile& other) {
  profile = make_profile(21, 4, 12, 2, b.data_rng);
  other = make_profile(24, 4, 8, 2, b.data_rng);
  return {&profile, &other, framer_with_len(32), {0}};
}

// A clear completes while superframe s waits for its last payload bits, then the set access starts
// and the beat holding those bits is released lead cycles after it (before it when lead is
// negative). A set too late to cancel lets the side stop after superframe s and start a new run
// at the next beat, because the enable is set again.
bool cancel_trial(Bench& b, const RuleSetup& setup, int s, long lead, long& offset) {
  const czf::Profile& profile = *setup.profile;
  start_fresh(b, setup.framer, {setup.profile});
  const long last_bit = reference_bit(profile, setup.framer, s) - 1;
  offer(b, last_bit / kLine);
  b.write(kRegCtrl, 1);
  wait_line_stalled(b);
  b.check(static_cast<int>(b.txc.marks.size()) == s + 1,
          "superframe " + std::to_string(s) + " has not started while the source waits");
  long clear = timed_write(b, kRegCtrl, 0);
  b.run(20);

  // Start the set and release the payload on their cycles
  const long access_at = std::max(0L, -lead);
  const long release_at = access_at + lead;
  long done = -1;
  for (long i = 0; done < 0 || i <= release_at; ++i) {
    if (i == access_at) b.apb_start(true, kRegCtrl, 1);
    if (i == release_at) offer(b, -1);
    b.tick();
    if (i >= access_at && done < 0 && !b.apb_busy()) done = b.cycle - 1;
  }
  b.check(!b.apb_finish().error, "set got pslverr");
  size_t marks = b.txc.marks.size();
  b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 2; }, kSettleLimit), "line stopped after the set");
  stop_side(b);

  // Judge the outcome by the rule
  offset = done - transfer_cycle(b, last_bit);
  RunWant go_on = repeat(profile, s + 1);
  go_on.tail = &profile;
  go_on.tail_min = 2;
  std::string seen = compare_runs(b, setup.framer, {0}, {go_on});
  std::string stop = stop_and_restart(b, setup.framer, profile, s + 1);
  bool cancelled = seen.empty();
  bool allowed = offset < 0 ? cancelled : offset > kUndecidedCycles ? !stop.empty() : cancelled || !stop.empty();
  std::string what = cancelled ? "no stop" : !stop.empty() ? stop : "the line fits neither outcome (" + seen + ")";
  std::printf("  lead %+ld: clear at cycle %ld, set completes %+ld cycles from the transfer of the last payload bit, "
              "%s%s\n",
              lead, clear, offset, what.c_str(), allowed ? "" : ", which the rule does not allow");
  b.check(allowed, "set completing " + std::to_string(offset) + " cycles from the last payload transfer: " + what);
  return allowed;
}

template <RuleSetup (*Make)(Bench&, czf::Profile&, czf::Profile&)>
void cancel_case(Bench& b, const Options&) {
  czf::Profile profile;
  czf::Profile other;
  RuleSetup setup = Make(b, profile, other);
  std::printf("  %s, AW_LEN %d\n", describe(profile).c_str(), setup.framer.aw_len);
  int bad = 0;
  int trials = 0;
  for (int s : setup.superframes) {
    const long last_bit = reference_bit(profile, setup.framer, s) - 1;
    if ((last_bit + 1) % kLine == 0) {
      std::printf("  superframe %d not swept: its payload ends with a beat, so a stop and a new run give the same "
                  "line and payload order as no stop\n",
                  s);
      continue;
    }
    std::printf("  superframe %d waits for its last %ld payload bits, the last one is bit %ld\n", s,
                last_bit % kLine + 1, last_bit);
    long lowest = kNever;
    long highest = -kNever;
    for (long lead = -kUndecidedCycles - 6; lead <= kUndecidedCycles + 6; ++lead) {
      long offset = 0;
      bad += cancel_trial(b, setup, s, lead, offset) ? 0 : 1;
      ++trials;
      lowest = std::min(lowest, offset);
      highest = std::max(highest, offset);
    }
    std::printf("  sets completed from %+ld to %+ld cycles of the last payload transfer\n", lowest, highest);
  }
  std::printf("  %d of %d trials break the rule\n", bad, trials);
}

template <RuleSetup (*Make)(Bench&, czf::Profile&, czf::Profile&), Event kEvent, Feed kFeed>
void rule_case(Bench& b, const Options&) {
  czf::Profile profile;
  czf::Profile other;
  boundary_rule(b, Make(b, profile, other), kEvent, kFeed);
}

}  // namespace

const std::vector<TestCase>& tx_boundary_tests() {
  static const std::vector<TestCase> tests = {
      {"tx_boundary_stop_late_z28", stop_late_z28, true, 200000, Build::kLayout},
      {"tx_boundary_stop_late_short", stop_late_short, true, 200000, Build::kLayout},
      {"tx_boundary_stop_late_mid_beat", stop_late_mid_beat, true, 200000, Build::kLayout},
      {"tx_boundary_switch_late_z34", switch_late_z34, true, 200000, Build::kLayout},
      {"tx_boundary_switch_late_short", switch_late_short, true, 200000, Build::kLayout},
      {"tx_boundary_switch_late_mid_beat", switch_late_mid_beat, true, 200000, Build::kLayout},
      {"tx_boundary_cancel_gaps_z21", cancel_gaps_z21, true, 400000, Build::kLayout},
      {"tx_boundary_cancel_race_short", cancel_race_short, true, 400000, Build::kLayout},
      {"tx_boundary_rule_clear_long", rule_case<long_setup, Event::kClear, Feed::kWaiting>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_clear_short", rule_case<short_setup, Event::kClear, Feed::kWaiting>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_clear_aw_only_long", rule_case<alignment_long_setup, Event::kClear, Feed::kWaiting>, true,
       1000000, Build::kLayout},
      {"tx_boundary_rule_clear_aw_only_short", rule_case<alignment_short_setup, Event::kClear, Feed::kWaiting>, true,
       1000000, Build::kLayout},
      {"tx_boundary_rule_clear_flowing_long", rule_case<long_setup, Event::kClear, Feed::kFlowing>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_clear_flowing_short", rule_case<short_setup, Event::kClear, Feed::kFlowing>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_cancel_long", cancel_case<long_setup>, true, 1000000, Build::kLayout},
      {"tx_boundary_rule_cancel_short", cancel_case<short_setup>, true, 1000000, Build::kLayout},
      {"tx_boundary_rule_cancel_z21", cancel_case<alignment_short_setup>, true, 1000000, Build::kLayout},
      {"tx_boundary_rule_select_long", rule_case<long_setup, Event::kSelect, Feed::kWaiting>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_select_short", rule_case<short_setup, Event::kSelect, Feed::kWaiting>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_select_aw_only_long", rule_case<alignment_long_setup, Event::kSelect, Feed::kWaiting>, true,
       1000000, Build::kLayout},
      {"tx_boundary_rule_select_aw_only_short", rule_case<alignment_short_setup, Event::kSelect, Feed::kWaiting>,
       true, 1000000, Build::kLayout},
      {"tx_boundary_rule_select_flowing_long", rule_case<long_setup, Event::kSelect, Feed::kFlowing>, true, 1000000,
       Build::kLayout},
      {"tx_boundary_rule_select_flowing_short", rule_case<short_setup, Event::kSelect, Feed::kFlowing>, true, 1000000,
       Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
