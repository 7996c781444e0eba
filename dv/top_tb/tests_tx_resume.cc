// Transmit resume after a switch

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vtop.h"
#include "tests.h"
#include "tx_runs.h"

namespace top_tb {
namespace {

// Resume window. A clear or an accepted select that completes more than kResumeWindow cycles
// after the anchor must act exactly at the boundary that the transfer rule gives, with every beat
// counted at its own transfer cycle. Earlier, from the select or the set on, it may act at any
// boundary from the switch boundary up to that one.
enum class Anchor {
  kSwitchDone,    // the cycle at whose end IRQ_STATUS.TX_SWITCH_DONE is set (irq high from the next)
  kFirstNewBeat,  // the transfer of the first line beat of the new profile, or the switch done when there is none
};
constexpr Anchor kAnchor = Anchor::kSwitchDone;
constexpr long kResumeWindow = 1;

constexpr int kOldSlot = 1;
constexpr int kNewSlot = 2;

std::string signed_offset(long offset) { return (offset < 0 ? "D" : "D+") + std::to_string(offset); }

enum class Event { kNone, kClear, kSelect, kReadIrqStatus, kReadStatus };

// How the side comes to the switch
enum class Feed {
  kFlowing,   // payload every cycle, the select completes shortly before the switch boundary is decided
  kWaiting,   // the line waits for the beat that ends the old payload, the select comes, then that beat when
              // the new payload shares it and a set number of new beats, and payload every cycle after D
  kStopped,   // the side stops at the switch boundary, then the select and at once a set, with payload offered
  kLeftover,  // as kStopped, but with whole payload beats left from the stop and payload offered from the set
};

struct Plan {
  const czf::Profile* old_profile;
  const czf::Profile* new_profile;
  czf::FramerSettings framer;
  Feed feed;
  int switch_after;         // old superframes before the switch boundary
  long loaded = 0;          // new beats offered after the select in the waiting feed
  long hold_after = -1;     // line held from the last old line beat up to this many cycles after D
  long extra = 0;           // whole beats offered with the last old one in the leftover feed
};

// Clock the bench one cycle at a time, find D on irq and drive the reactive parts of the plan
struct Window {
  Bench& b;
  long switch_done = -1;
  bool release_at_done = false;
  long hold_from_bits = -1;
  long hold_after = -1;
  long hold_start = -1;
  long hold_end = -1;

  void step() {
    b.tick();
    if (switch_done < 0 && b.top()->irq) {
      switch_done = b.cycle - 1;
      if (release_at_done) offer(b, -1);
    }

    // Hold the line from the last old line beat until hold_after cycles after D
    if (hold_from_bits >= 0 && hold_start < 0 && static_cast<long>(b.txc.line.size()) >= hold_from_bits) {
      b.txc.hold = true;
      hold_start = b.cycle;
    }
    if (hold_start >= 0 && hold_end < 0 && switch_done >= 0 && b.cycle > switch_done + hold_after) {
      b.txc.hold = false;
      hold_end = b.cycle;
    }
  }

  bool settled() const { return switch_done >= 0 && (hold_from_bits < 0 || hold_end >= 0); }

  long access(bool write, uint16_t addr, uint32_t data, bool& error, uint32_t* read_data = nullptr) {
    ApbResult result;
    long done = timed_access(b, write, addr, data, [this] { step(); }, result);
    error = result.error;
    if (read_data) *read_data = result.data;
    return done;
  }
};

struct Trial {
  long origin = -1;       // completion of the select, or of the set in the stopped feed
  long select_done = -1;
  long set_done = -1;
  long switch_done = -1;  // D
  long event_done = -1;   // C
  long late_set_done = -1;  // set after the clear, when the plan has one
  bool event_refused = false;
  uint32_t read_data = 0;
  long hold_start = -1;
  long hold_end = -1;
  long run_start = 0;     // line bit at which the judged run starts
};

bool stopped_first(const Plan& plan) { return plan.feed == Feed::kStopped || plan.feed == Feed::kLeftover; }

// Reset, load both profiles and run the side up to the event, which completes offset cycles after
// the calibrated D, or only up to D when event is kNone. A clear may be followed by a set that
// completes set_after cycles after it.
Trial run_trial(Bench& b, const Plan& plan, Event event, long calibrated, long offset, long set_after = -1) {
  const czf::Profile& old_profile = *plan.old_profile;
  const long old_payload = payload_per_superframe(old_profile, plan.framer);
  const long switch_bit = plan.switch_after * 8L * old_profile.n();
  Trial trial;

  // Reset and load the profiles, the old one active, and enable the switch interrupt
  start_fresh(b, plan.framer, {&old_profile, plan.new_profile});
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegIrqEnable, kIrqTxSwitchDone);
  b.require(b.top()->irq == 0, "irq high before the switch");

  // Bring the side to the select
  const long old_beats = plan.switch_after * old_payload / kLine;
  if (plan.feed == Feed::kFlowing) {
    offer(b, -1);
    b.write(kRegCtrl, 1);
    b.require(b.wait_for([&] { return beats_taken(b) >= old_beats - 2; }, kSettleLimit), "payload not taken");
  } else if (plan.feed == Feed::kLeftover) {
    // Hold back the last old payload beat, clear, then offer it with the extra beats
    const long held_beat = (plan.switch_after * old_payload - 1) / kLine;
    offer(b, held_beat);
    b.write(kRegCtrl, 1);
    b.require(b.wait_for([&] { return beats_taken(b) >= held_beat; }, kSettleLimit), "payload not taken");
    b.run(100);
    b.write(kRegCtrl, 0);
    offer(b, 1 + plan.extra);
  } else {
    offer(b, old_beats);
    b.write(kRegCtrl, 1);
    wait_line_stalled(b);
    b.run(50);
    if (plan.feed == Feed::kStopped) b.write(kRegCtrl, 0);
  }
  if (stopped_first(plan)) {
    b.require(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the first clear");
    b.run(50);
    trial.run_start = static_cast<long>(b.txc.line.size());
    if (plan.feed == Feed::kStopped) offer(b, -1);
  }

  // Select the new profile and set up the reactive parts
  Window window{b};
  window.release_at_done = plan.feed == Feed::kWaiting;
  if (plan.hold_after >= 0) {
    window.hold_from_bits = round_up(switch_bit);
    window.hold_after = plan.hold_after;
  }
  bool error = false;
  trial.select_done = window.access(true, kRegTxSelect, kNewSlot, error);
  b.check(!error, "select of the new profile got pslverr");
  trial.origin = trial.select_done;
  if (plan.feed == Feed::kWaiting) offer(b, plan.loaded + (plan.switch_after * old_payload % kLine ? 1 : 0));
  if (stopped_first(plan)) {
    trial.set_done = window.access(true, kRegCtrl, 1, error);
    b.check(!error, "set of TX_ENABLE got pslverr");
    trial.origin = trial.set_done;
    if (plan.feed == Feed::kLeftover) offer(b, -1);
  }

  // Complete the event on its cycle
  const long end = b.cycle + kSettleLimit;
  if (event != Event::kNone) {
    const long start = trial.origin + calibrated + offset - 1;
    b.require(start >= b.cycle, "the event would start before the select or the set has completed");
    while (b.cycle < start) window.step();
    if (event == Event::kClear) trial.event_done = window.access(true, kRegCtrl, 0, error);
    if (event == Event::kSelect) trial.event_done = window.access(true, kRegTxSelect, kOldSlot, error);
    if (event == Event::kReadIrqStatus)
      trial.event_done = window.access(false, kRegIrqStatus, 0, error, &trial.read_data);
    if (event == Event::kReadStatus) trial.event_done = window.access(false, kRegStatus, 0, error, &trial.read_data);
    trial.event_refused = error;
    b.check(event == Event::kSelect || !error, "event access got pslverr");
    if (event == Event::kClear && set_after >= 0) {
      while (b.cycle < trial.event_done + set_after - 1) window.step();
      trial.late_set_done = window.access(true, kRegCtrl, 1, error);
      b.check(!error, "set after the clear got pslverr");
    }
  }
  while (!window.settled()) {
    b.require(b.cycle < end, "irq never rose for TX_SWITCH_DONE, or the line hold never ended");
    window.step();
  }
  trial.switch_done = window.switch_done;
  trial.hold_start = window.hold_start;
  trial.hold_end = window.hold_end;
  if (event == Event::kNone || event == Event::kReadIrqStatus || event == Event::kReadStatus) return trial;

  // Run the side out
  if (event == Event::kClear && trial.late_set_done < 0) {
    b.check(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the clear");
  } else {
    if (event == Event::kSelect && !trial.event_refused)
      b.check(wait_switch_done(b, kSettleLimit), "switch back did not complete");
    size_t marks = b.txc.marks.size();
    b.require(b.wait_for([&] { return b.txc.marks.size() >= marks + 2; }, kSettleLimit),
              "line stopped after the select or the set");
    b.write(kRegCtrl, 0);
    b.check(wait_tx_idle(b, kSettleLimit), "TX_IDLE did not rise after the final clear");
  }
  b.txp.on = false;
  b.run(50);
  return trial;
}

// Sweep one plan over the event cycle and judge every trial
struct Sweep {
  std::string label;
  int trials = 0;
  int bad = 0;
  long worst = -kNever;  // largest C minus the anchor with a deviation from the rule boundary

  void add(bool ok, bool deviates, long from_anchor) {
    ++trials;
    if (deviates) worst = std::max(worst, from_anchor);
    if (!ok) ++bad;
  }
  void report() const {
    if (worst == -kNever)
      std::printf("  %s: no deviation from the rule boundary, %d of %d trials break the rule\n", label.c_str(), bad,
                  trials);
    else
      std::printf("  %s: largest C - anchor with a deviation %+ld, %d of %d trials break the rule\n", label.c_str(),
                  worst, bad, trials);
  }
};

// D against the completion of the select (or of the set in the stopped feeds), and the transfer of
// the last line beat that holds only old bits against D
struct Calibration {
  long switch_done = 0;
  long last_old_beat = 0;
};

Calibration calibrate(Bench& b, const Plan& plan, const std::string& label) {
  Trial trial = run_trial(b, plan, Event::kNone, 0, 0);
  Calibration result;
  result.switch_done = trial.switch_done - trial.origin;
  const long switch_bit = plan.switch_after * 8L * plan.old_profile->n();
  const size_t last_old = static_cast<size_t>(switch_bit / kLine - 1);
  b.require(last_old < b.txc.cycles.size(), label + ": the last old line beat was not transferred by D");
  result.last_old_beat = b.txc.cycles[last_old] - trial.switch_done;
  std::printf("  %s: D is %ld cycles after the %s, the last old line beat is transferred in %s\n", label.c_str(),
              result.switch_done, stopped_first(plan) ? "set" : "select", signed_offset(result.last_old_beat).c_str());
  if (plan.hold_after >= 0)
    std::printf("  %s: line held from %s to %s\n", label.c_str(),
                signed_offset(trial.hold_start - trial.switch_done).c_str(),
                signed_offset(trial.hold_end - 1 - trial.switch_done).c_str());
  return result;
}

// Where the new profile starts: the runs before it, its first payload bit and its first line bit
struct Resume {
  int switched = 0;  // old superframes in the run that switches
  std::vector<long> starts = {0};
  std::vector<RunWant> prefix;
  long new_base = 0;
  long new_line = 0;
};

Resume locate(Bench& b, const Plan& plan, const Trial& trial) {
  const czf::Profile& old_profile = *plan.old_profile;
  const long old_payload = payload_per_superframe(old_profile, plan.framer);
  Resume where;
  if (stopped_first(plan)) {
    where.starts.push_back(trial.run_start);
    where.prefix.push_back(RunWant{std::vector<const czf::Profile*>(plan.switch_after, &old_profile)});
    where.new_base = round_up(plan.switch_after * old_payload);
    where.new_line = trial.run_start;
    b.check(trial.set_done < trial.switch_done, "the set completed in cycle " + std::to_string(trial.set_done) +
                                                    ", not while the switch was pending (D " +
                                                    std::to_string(trial.switch_done) + ")");
    return where;
  }

  // Find the switch boundary by the rule, from the select and the old payload transfers
  where.switched = 1;
  while (trial.select_done >= transfer_cycle(b, where.switched * old_payload)) ++where.switched;
  where.new_base = where.switched * old_payload;
  where.new_line = where.switched * 8L * old_profile.n();
  b.check(where.switched == plan.switch_after, "the select acts after old superframe " +
                                                   std::to_string(where.switched - 1) + ", not after superframe " +
                                                   std::to_string(plan.switch_after - 1));
  return where;
}

void sweep(Bench& b, const Plan& plan, Event event, const Calibration& calibration, const std::vector<long>& offsets,
           Sweep& result) {
  const czf::Profile& old_profile = *plan.old_profile;
  const czf::Profile& new_profile = *plan.new_profile;
  const long new_payload = payload_per_superframe(new_profile, plan.framer);
  const char* what = event == Event::kClear ? "clear" : "select";

  for (long offset : offsets) {
    Trial trial = run_trial(b, plan, event, calibration.switch_done, offset);
    const long d = trial.switch_done;
    const long c = trial.event_done;
    const Resume where = locate(b, plan, trial);
    long loaded = 0;
    std::string new_beats;
    const size_t first_new_only = static_cast<size_t>((where.new_base + kLine - 1) / kLine);
    for (size_t beat = first_new_only; beat < b.txp.cycles.size(); ++beat) {
      loaded += b.txp.cycles[beat] < d ? 1 : 0;
      if (beat < first_new_only + 6) new_beats += (new_beats.empty() ? "" : " ") + signed_offset(b.txp.cycles[beat] - d);
    }
    if (plan.feed == Feed::kWaiting)
      b.check(loaded == plan.loaded, std::to_string(loaded) + " beats of new payload taken before D, the plan gives " +
                                         std::to_string(plan.loaded));

    // Find the anchor
    long anchor = d;
    const size_t first_new_beat = static_cast<size_t>(where.new_line / kLine);
    if (kAnchor == Anchor::kFirstNewBeat && first_new_beat < b.txc.cycles.size())
      anchor = b.txc.cycles[first_new_beat];

    // Check that a select is refused while the switch is pending. The pending flag clears as the
    // cause is set, so a select in D itself may go either way.
    std::string prefix_text = result.label + ": " + what + " at " + signed_offset(c - d) + " (C " +
                              std::to_string(c) + ", D " + std::to_string(d);
    if (stopped_first(plan)) {
      const long queued = std::count_if(b.txp.cycles.begin(), b.txp.cycles.end(),
                                        [&](long at) { return at < trial.set_done; }) - where.new_base / kLine;
      prefix_text +=
          ", S " + signed_offset(trial.set_done - d) + " with " + std::to_string(queued) + " new beats taken";
    }
    prefix_text += ", new beats at " + new_beats + ")";
    if (event == Event::kSelect && c != d)
      b.check(trial.event_refused == (c < d), prefix_text + ": select " +
                                                  (trial.event_refused ? "refused" : "accepted") +
                                                  ", expected it refused before D and accepted after D");
    if (event == Event::kSelect && trial.event_refused) {
      RunWant want;
      want.superframes.assign(where.switched, &old_profile);
      want.tail = &new_profile;
      want.tail_min = 1;
      std::string why = compare_runs(b, plan.framer, where.starts, {want});
      b.check(why.empty(), prefix_text + ": " + why);
      std::printf("  %s: select %s\n", prefix_text.c_str(), trial.event_refused ? "refused" : "accepted");
      continue;
    }
    const int rule = rule_boundary(b, where.new_base, new_payload, c, event == Event::kSelect) + 1;

    // Find the boundary the side stopped or switched at
    int seen = -1;
    std::string why_rule;
    for (int j = 0; j <= rule + 8 && seen < 0; ++j) {
      std::vector<RunWant> wants = where.prefix;
      RunWant last;
      last.superframes.assign(where.switched, &old_profile);
      last.superframes.insert(last.superframes.end(), j, &new_profile);
      if (event == Event::kSelect) {
        last.tail = &old_profile;
        last.tail_min = 1;
      }
      wants.push_back(last);
      std::string why = compare_runs(b, plan.framer, where.starts, wants);
      if (why.empty()) seen = j;
      if (j == rule) why_rule = why;
    }

    // Check the bounds and the exact boundary outside the window
    const long rule_bit = where.new_line + rule * 8L * new_profile.n();
    std::string expected = "after " + std::to_string(rule) + " new superframes (line bit " + std::to_string(rule_bit) + ")";
    std::string got = seen < 0 ? "no boundary fits (" + why_rule + ")"
                               : "after " + std::to_string(seen) + " new superframes (line bit " +
                                     std::to_string(where.new_line + seen * 8L * new_profile.n()) + ")";
    const bool outside = c - anchor > kResumeWindow;
    const bool deviates = seen != rule;
    bool ok = seen >= 0 && seen <= rule && (!outside || !deviates);
    result.add(ok, deviates, c - anchor);
    std::printf("  %s: rule %s, seen %s%s\n", prefix_text.c_str(), expected.c_str(), got.c_str(),
                ok ? (deviates ? ", inside the window" : "") : ", which breaks the rule");
    b.check(ok, prefix_text + ": expected " + expected + ", seen " + got);
  }
  result.report();
}

std::vector<long> offsets(long first, long last) {
  std::vector<long> list;
  for (long offset = first; offset <= last; ++offset) list.push_back(offset);
  return list;
}

void summary(const std::vector<Sweep>& sweeps) {
  long worst = -kNever;
  int bad = 0;
  int trials = 0;
  for (const Sweep& one : sweeps) {
    worst = std::max(worst, one.worst);
    bad += one.bad;
    trials += one.trials;
  }
  if (worst == -kNever)
    std::printf("  case: no deviation from the rule boundary, %d of %d trials break the rule\n", bad, trials);
  else
    std::printf("  case: largest C - anchor with a deviation %+ld (window %ld), %d of %d trials break the rule\n", worst,
                kResumeWindow, bad, trials);
}

void print_switch(const czf::Profile& old_profile, const czf::Profile& new_profile, const std::string& note) {
  std::printf("  old %s, new %s, AW_LEN 32%s\n", describe(old_profile).c_str(), describe(new_profile).c_str(),
              note.c_str());
}

// Read IRQ_STATUS and STATUS from D-1 to D+1 of repeated runs, to tie D found on irq to the registers
void check_switch_done_cycle(Bench& b, const Plan& plan) {
  const long calibrated = calibrate(b, plan, "register reads").switch_done;
  for (Event event : {Event::kReadIrqStatus, Event::kReadStatus}) {
    for (long offset = -1; offset <= 1; ++offset) {
      Trial trial = run_trial(b, plan, event, calibrated, offset);
      const long at = trial.event_done - trial.switch_done;
      const bool set = event == Event::kReadIrqStatus ? (trial.read_data & kIrqTxSwitchDone) != 0
                                                      : (trial.read_data & kStTxSwitchPending) != 0;
      const char* name = event == Event::kReadIrqStatus ? "IRQ_STATUS.TX_SWITCH_DONE" : "STATUS.TX_SWITCH_PENDING";
      std::printf("  %s read in %s: %d\n", name, signed_offset(at).c_str(), set ? 1 : 0);
      b.check(at == offset, std::string(name) + " read landed in " + signed_offset(at) + ", not " +
                                signed_offset(offset));
      if (event == Event::kReadIrqStatus)
        b.check(set == (at > 0), std::string(name) + " reads " + (set ? "1" : "0") + " in " + signed_offset(at) +
                                     ", irq gives D");
      if (event == Event::kReadStatus && at > 0)
        b.check(!set, std::string(name) + " still set in " + signed_offset(at));
    }
  }
}

// Payload every cycle, Z 23 to Z 22, line always ready. The old payload ends on a beat at the
// boundary after old superframe 3 and in the middle of one after old superframe 2.
void clear_z23_to_z22(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile new_profile = make_profile(22, 4, 8, 2, b.data_rng);
  print_switch(old_profile, new_profile, ", payload every cycle");
  std::vector<Sweep> sweeps;
  for (int after : {4, 3}) {
    Plan plan{&old_profile, &new_profile, framer_with_len(32), Feed::kFlowing, after};
    if (after == 4) check_switch_done_cycle(b, plan);
    sweeps.push_back(Sweep{"switch after old superframe " + std::to_string(after - 1)});
    sweep(b, plan, Event::kClear, calibrate(b, plan, sweeps.back().label), offsets(-4, 8), sweeps.back());
  }
  summary(sweeps);
}

// One to four new beats taken while Z 16 loads, which hold up to three boundaries. After old
// superframe 3 the old payload ends on a beat. After old superframe 2 it ends at bit 64 of beat 8,
// which holds the first new boundary and takes one of the four beats that the side can hold.
template <Event kEvent>
void loaded_beats(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile new_profile = make_profile(16, 4, 8, 2, b.data_rng);
  print_switch(old_profile, new_profile, "");
  std::vector<Sweep> sweeps;
  for (int after : {4, 3}) {
    for (long loaded = 1; loaded <= (after == 4 ? 4 : 3); ++loaded) {
      Plan plan{&old_profile, &new_profile, framer_with_len(32), Feed::kWaiting, after, loaded};
      sweeps.push_back(Sweep{"after old superframe " + std::to_string(after - 1) + ", " + std::to_string(loaded) +
                             " loaded"});
      sweep(b, plan, kEvent, calibrate(b, plan, sweeps.back().label), offsets(-2, 8), sweeps.back());
    }
  }
  summary(sweeps);
}

// Set on a stopped side while its switch is pending, payload waiting
void start_while_pending(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile short_profile = make_profile(16, 4, 8, 2, b.data_rng);
  czf::Profile long_profile = make_profile(22, 4, 8, 2, b.data_rng);
  std::printf("  old %s, AW_LEN 32, stopped after old superframe 3\n", describe(old_profile).c_str());
  std::vector<Sweep> sweeps;
  for (const czf::Profile* next : {&short_profile, &long_profile}) {
    std::printf("  new %s\n", describe(*next).c_str());
    Plan plan{&old_profile, next, framer_with_len(32), Feed::kStopped, 4};
    sweeps.push_back(Sweep{"z" + std::to_string(next->z)});
    sweep(b, plan, Event::kClear, calibrate(b, plan, sweeps.back().label), offsets(0, 8), sweeps.back());
  }
  summary(sweeps);
}

// Line held from the last old line beat until some cycles after D, payload every cycle
void line_stalled(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile new_profile = make_profile(16, 4, 8, 2, b.data_rng);
  print_switch(old_profile, new_profile, ", payload every cycle");
  std::vector<Sweep> sweeps;
  for (long hold : {0L, 4L, 50L, 200L}) {
    Plan plan{&old_profile, &new_profile, framer_with_len(32), Feed::kFlowing, 4, 0, hold};
    std::vector<long> list = offsets(-2, 8);
    if (hold > 8)
      for (long offset = hold - 2; offset <= hold + 8; ++offset) list.push_back(offset);
    sweeps.push_back(Sweep{"held to D+" + std::to_string(hold)});
    sweep(b, plan, Event::kClear, calibrate(b, plan, sweeps.back().label), list, sweeps.back());
  }
  summary(sweeps);
}

// Clear while the new profile loads

// What the line shows after a clear in the load and a set after it: the side goes on with no gap
// (stopped -1), or stops after stopped new superframes and starts a new run at the next line beat
struct LoadOutcome {
  bool fits = false;
  int stopped = -1;
};

LoadOutcome load_outcome(Bench& b, const Plan& plan, const Resume& where, int most, bool set) {
  const czf::Profile& old_profile = *plan.old_profile;
  const czf::Profile& new_profile = *plan.new_profile;
  if (set) {
    RunWant on{std::vector<const czf::Profile*>(where.switched, &old_profile), &new_profile, 1};
    if (compare_runs(b, plan.framer, {0}, {on}).empty()) return {true, -1};
  }
  for (int count = 0; count <= most; ++count) {
    RunWant first{std::vector<const czf::Profile*>(where.switched, &old_profile)};
    first.superframes.insert(first.superframes.end(), count, &new_profile);
    const long end = round_up(where.new_line + count * 8L * new_profile.n());
    const bool fits = set ? compare_runs(b, plan.framer, {0, end}, {first, RunWant{{}, &new_profile, 1}}).empty()
                          : compare_runs(b, plan.framer, {0}, {first}).empty();
    if (fits) return {true, count};
  }
  return {};
}

std::string outcome_text(const LoadOutcome& outcome) {
  if (!outcome.fits) return "a line that fits no outcome";
  if (outcome.stopped < 0) return "no stop";
  return "a stop after " + std::to_string(outcome.stopped) + " new superframes";
}

// Clear offset cycles from D, inside the load, then a set set_after cycles after the clear, or none
// when set_after is negative. The clear may act at any boundary from the switch boundary up to the
// one that the transfer rule gives. A set before D must cancel it when the clear completes after
// the transfer of the last payload bit before the switch boundary, and otherwise when the set
// completes no later than the transfer of the last payload bit before the boundary of the clear.
// Without a cancel the side stops and starts a new run at the next line beat.
void load_sweep(Bench& b, const Plan& plan, const Calibration& calibration, const std::vector<long>& offsets,
                long set_after, Sweep& result) {
  const czf::Profile& new_profile = *plan.new_profile;
  const long new_payload = payload_per_superframe(new_profile, plan.framer);
  const bool set = set_after >= 0;
  for (long offset : offsets) {
    Trial trial = run_trial(b, plan, Event::kClear, calibration.switch_done, offset, set_after);
    const long d = trial.switch_done;
    const long c = trial.event_done;
    const long s = trial.late_set_done;
    const Resume where = locate(b, plan, trial);
    const long last_old = b.txc.cycles.at(static_cast<size_t>(where.new_line / kLine - 1));
    std::string inputs = result.label + ": clear at " + signed_offset(c - d);
    if (set) inputs += ", set at " + signed_offset(s - d);
    inputs += " (last old line beat at " + signed_offset(last_old - d) + ", D " + std::to_string(d) + ")";
    b.require(c > last_old, inputs + ": the clear completes before the load");
    b.require(!set || s < d, inputs + ": the set completes after the switch");

    // Find the outcome that the transfer rule gives without the window
    const int rule = rule_boundary(b, where.new_base, new_payload, c, false) + 1;
    const bool must_resume = set && c > transfer_cycle(b, where.new_base - 1);
    const bool cancels = must_resume || (rule > 0 && s <= transfer_cycle(b, where.new_base + rule * new_payload - 1));
    const LoadOutcome by_rule{true, set && cancels ? -1 : rule};

    // Judge the line
    const LoadOutcome seen = load_outcome(b, plan, where, rule + 8, set);
    bool ok = seen.fits && (seen.stopped < 0 || seen.stopped <= rule);
    if (ok && set && seen.stopped > 0)
      ok = !must_resume && s > transfer_cycle(b, where.new_base + seen.stopped * new_payload - 1);
    const bool deviates = !seen.fits || seen.stopped != by_rule.stopped;
    result.add(ok, deviates, c - d);
    std::printf("  %s: rule %s, seen %s%s\n", inputs.c_str(), outcome_text(by_rule).c_str(), outcome_text(seen).c_str(),
                ok ? (deviates ? ", inside the window" : "") : ", which breaks the rule");
    const std::string allowed = must_resume ? std::string("no stop")
                                : set       ? "no stop, or a stop after at most " + std::to_string(rule) +
                                            " new superframes that the set does not cancel"
                                            : "a stop after at most " + std::to_string(rule) + " new superframes";
    b.check(ok, inputs + ": expected " + allowed + ", seen " + outcome_text(seen));
  }
  result.report();
}

// Payload every cycle, Z 23 to Z 16, the switch after old superframe 2, whose payload ends at bit
// 64 of beat 8 and whose line ends at bit 64 of line beat 17, so a stop at the switch boundary
// differs on the line from no stop. Clears from the first cycle after the last old line beat up
// to D-1, alone or with a set two or six cycles later and before D.
void clear_set_during_load(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile new_profile = make_profile(16, 4, 8, 2, b.data_rng);
  print_switch(old_profile, new_profile, ", payload every cycle");
  Plan plan{&old_profile, &new_profile, framer_with_len(32), Feed::kFlowing, 3};
  const Calibration calibration = calibrate(b, plan, "load");
  std::vector<Sweep> sweeps;
  for (long set_after : {-1L, 2L, 6L}) {
    const long last = set_after < 0 ? -1 : -1 - set_after;
    sweeps.push_back(Sweep{set_after < 0 ? std::string("clear alone")
                                         : "set " + std::to_string(set_after) + " cycles after the clear"});
    load_sweep(b, plan, calibration, offsets(calibration.last_old_beat + 1, last), set_after, sweeps.back());
  }
  summary(sweeps);
}

// The side stops after old superframe 3 with whole payload beats left from its stop, the select
// and a set at once complete while it is stopped, and payload comes every cycle from the set. The
// clear is swept from S+2 to D+3.
void pending_with_queued_beats(Bench& b, const Options&) {
  czf::Profile old_profile = make_profile(23, 4, 8, 2, b.data_rng);
  czf::Profile new_profile = make_profile(16, 4, 8, 2, b.data_rng);
  print_switch(old_profile, new_profile, ", stopped after old superframe 3");
  std::vector<Sweep> sweeps;
  for (long extra : {2L, 4L}) {
    Plan plan{&old_profile, &new_profile, framer_with_len(32), Feed::kLeftover, 4};
    plan.extra = extra;
    sweeps.push_back(Sweep{std::to_string(extra) + " extra beats offered at the stop"});
    const Calibration calibration = calibrate(b, plan, sweeps.back().label);
    sweep(b, plan, Event::kClear, calibration, offsets(2 - calibration.switch_done, 3), sweeps.back());
  }
  summary(sweeps);
}

}  // namespace

const std::vector<TestCase>& tx_resume_tests() {
  static const std::vector<TestCase> tests = {
      {"tx_resume_clear_z23_to_z22", clear_z23_to_z22, true, 400000, Build::kLayout},
      {"tx_resume_clear_loaded_beats", loaded_beats<Event::kClear>, true, 1000000, Build::kLayout},
      {"tx_resume_select_loaded_beats", loaded_beats<Event::kSelect>, true, 1000000, Build::kLayout},
      {"tx_resume_start_while_pending", start_while_pending, true, 400000, Build::kLayout},
      {"tx_resume_line_stalled", line_stalled, true, 1000000, Build::kLayout},
      {"tx_resume_clear_set_during_load", clear_set_during_load, true, 2000000, Build::kLayout},
      {"tx_resume_pending_with_queued_beats", pending_with_queued_beats, true, 2000000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
