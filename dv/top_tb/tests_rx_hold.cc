// Receive holds at a late check

#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace top_tb {
namespace {

constexpr int kAwLen = 32;
constexpr int kLateBits = 16;
constexpr long kWordStart = kLine - kLateBits;
constexpr int kLastGap = 20;
constexpr int kOldSuperframes = 4;
constexpr int kActiveSlot = 1;
constexpr int kOtherSlot = 2;
constexpr int kNoGap = -1;
constexpr int kAfterSwitch = 1000;

// Take every fourth time of the loss and presync sweeps on the full-size build, which simulates
// several times slower
constexpr int kStep = kLayoutBuild ? 1 : 4;

uint64_t below(czf::Rng& rng, uint64_t limit) { return rng.next() % limit; }

// From first to last by step, ending on last
std::vector<int> sweep(int first, int last, int step) {
  std::vector<int> values;
  for (int value = first; value < last; value += step) values.push_back(value);
  values.push_back(last);
  return values;
}

void load(Bench& b, int slot, const czf::Profile& profile) {
  b.require(czf::validate(profile) == czf::kValid, "profile " + std::to_string(slot) + " invalid in the model");
  b.write_profile(slot, profile);
  int code = b.commit_profile(slot);
  b.require(code == czf::kValid, "profile " + std::to_string(slot) + " not valid in the RTL, code " + std::to_string(code));
}

czf::FramerSettings hold_framer(int loss, czf::Rng& rng) {
  czf::FramerSettings framer = czf::default_framer_settings();
  for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  framer.aw_len = kAwLen;
  framer.tolerance = 1;
  framer.presync = 1;
  framer.loss = loss;
  return framer;
}

// Receive line with a chosen number of word errors per superframe

struct Line {
  Llrs llr;
};

// Word errors placed at word bits from first_error on
void add_superframe(Line& line, const czf::Profile& profile, const czf::FramerSettings& framer, int errors,
                    int first_error, czf::Rng& rng) {
  Bits payload(8L * profile.k() - framer.aw_len);
  for (auto& bit : payload) bit = static_cast<uint8_t>(rng.bit());
  Llrs llr = line_llrs(czf::tx_superframe(profile, framer, payload), awgn(5.0),
                       static_cast<double>(profile.k()) / profile.n(), rng);
  for (int i = 0; i < framer.aw_len; ++i) llr[i] = framer.aw[i] ? -12 : 12;
  std::vector<int> positions = shuffled_indices(framer.aw_len - first_error, rng);
  for (int e = 0; e < errors; ++e) llr[first_error + positions[e]] = -llr[first_error + positions[e]];
  line.llr.insert(line.llr.end(), llr.begin(), llr.end());
}

// Pad the last beat with the start of one more superframe, which must hold less than a word
std::vector<Llrs> finish(Bench& b, Line& line, const czf::Profile& last, const czf::FramerSettings& framer) {
  const long tail = static_cast<long>(line.llr.size());
  Line next;
  add_superframe(next, last, framer, 0, 0, b.data_rng);
  long whole = (tail + kLine - 1) / kLine * kLine;
  b.require(whole - tail < framer.aw_len, "setup: the last beat would hold the word after the last superframe");
  line.llr.insert(line.llr.end(), next.llr.begin(), next.llr.begin() + (whole - tail));
  return to_beats(line.llr, b.data_rng);
}

// Model expectations

struct Want {
  std::vector<Expected> packets;
  czf::Stats stats;
  long locks = 0;
  long losses = 0;
};

Want expect_beats(Bench& b, const std::vector<const czf::Profile*>& profiles, const czf::FramerSettings& framer,
                  const std::vector<Llrs>& beats, size_t switch_beat = 0, const czf::Profile* to = nullptr) {
  czf::RxFramer model(*profiles.front(), framer);
  for (size_t i = 0; i < beats.size(); ++i) {
    if (to && i == switch_beat) model.switch_profile(*to);
    model.push_beat(beats[i]);
  }
  Want want;
  int index = 0;
  for (const czf::RxSuperframe& sf : model.delivered()) {
    const czf::Profile* profile = nullptr;
    for (const czf::Profile* candidate : profiles)
      if (8L * candidate->n() == static_cast<long>(sf.llr.size())) profile = candidate;
    b.require(profile != nullptr, "model delivered a superframe of no known length");
    expect_superframe(*profile, framer.aw_len, sf.llr, index++, want.packets, want.stats);
    ++want.stats.superframes;
    want.stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
  }
  want.locks = model.lock_count();
  want.losses = model.loss_count();
  want.stats.lock_losses = static_cast<uint64_t>(want.losses);
  return want;
}

void wait_released(Bench& b, size_t count, long limit, const std::string& label) {
  bool done = b.wait_for([&] { return b.pay.packets.size() >= count; }, limit);
  b.check(done, label + ": " + std::to_string(b.pay.packets.size()) + " of " + std::to_string(count) +
                    " packets released within " + std::to_string(limit) + " cycles");
  b.run(400);
}

void check_causes(Bench& b, uint32_t want, const std::string& label) {
  const uint32_t mask = kIrqLockGained | kIrqLockLost | kIrqRxSwitchDone;
  uint32_t causes = b.read(kRegIrqStatus) & mask;
  b.check(causes == want, label + ": IRQ_STATUS lock and switch causes " + hex(causes) + ", expected " + hex(want));
}

// Common start: hunt and presync or lock on the old superframes, stop the input in the beat where the
// next word starts and wait until every delivered codeword has left

struct Held {
  czf::Profile from;
  czf::FramerSettings framer;
  Line line;
  int old_count = 0;
  long boundary = 0;
  size_t late_beat = 0;
  Want before;
};

void park(Bench& b, Held& held, const std::vector<Llrs>& beats, const std::string& label) {
  const bool locked = held.old_count > 1;
  std::vector<Llrs> head(beats.begin(), beats.begin() + static_cast<long>(held.late_beat));
  held.before = expect_beats(b, {&held.from}, held.framer, head);
  b.require(held.before.locks == (locked ? 1 : 0) && held.before.losses == 0 &&
                held.before.packets.size() == 8u * (held.old_count - 1),
            "setup: the model is not in the planned state at the late check");

  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegCmd, 2);
  b.write(kRegCtrl, 2);
  b.llr.queue.assign(head.begin(), head.end());
  b.llr.on = true;
  b.require(b.wait_for([&] { return b.llr.queue.empty() && !b.llr.valid; }, 40000), label + ": old beats not taken");
  wait_released(b, held.before.packets.size(), 40000, label + " before the select");
  uint32_t status = b.read(kRegStatus);
  b.require(rx_state_of(status) == (locked ? 3 : 2),
            label + ": not in " + (locked ? "lock" : "presync") + " at the late check, STATUS " + hex(status));
  b.write(kRegIrqStatus, kIrqAll);
}

void start_run(Bench& b, Held& held, int loss, int old_count) {
  b.reset_and_wait_ready();
  b.clear_records();
  b.port_rules = true;
  held.framer = hold_framer(loss, b.data_rng);
  held.from = make_profile(16, 4, 16, 3, b.data_rng);
  b.write_framer(held.framer);
  load(b, kActiveSlot, held.from);
  b.select(false, kActiveSlot);

  // Every word starts 16 bits before the end of a beat
  held.line = Line();
  held.line.llr = random_llrs(2 * kLine + kWordStart, 9, b.data_rng);
  held.old_count = old_count;
  for (int s = 0; s < old_count; ++s)
    add_superframe(held.line, held.from, held.framer, static_cast<int>(below(b.data_rng, 2)), 0, b.data_rng);
  held.boundary = static_cast<long>(held.line.llr.size());
  held.late_beat = static_cast<size_t>(held.boundary / kLine + 1);
  b.require(held.boundary % kLine == kWordStart, "setup: the word after the old superframes is not split");
}

// Select of the active profile at the late check, then a disable while the profile loads. The rest of
// the line is sent while the side is off, and again after a new enable.

void disable_in_broadcast(Bench& b, int old_count, int step) {
  long switch_cycles = 0;
  std::vector<int> gaps = sweep(0, kLastGap, step);
  gaps.insert(gaps.begin(), kNoGap);
  for (int gap : gaps) {
    const std::string label = gap == kNoGap ? "no disable" : "disable " + std::to_string(gap) + " cycles after the select";
    std::printf("  %s\n", label.c_str());
    Held held;
    start_run(b, held, 4, old_count);
    const bool locked = old_count > 1;
    for (int s = 0; s < 6; ++s)
      add_superframe(held.line, held.from, held.framer, static_cast<int>(below(b.data_rng, 2)), 0, b.data_rng);
    std::vector<Llrs> beats = finish(b, held.line, held.from, held.framer);
    std::vector<Llrs> rest(beats.begin() + static_cast<long>(held.late_beat), beats.end());
    park(b, held, beats, label);

    // Reference run: the switch alone, timed by polling STATUS. Out of lock the hunt starts again at
    // the first beat after the switch.
    if (gap == kNoGap) {
      long start = b.cycle;
      b.write(kRegRxSelect, kActiveSlot);
      b.wait_status(kStRxSwitchPending, 0, 20000, "switch at the late check");
      switch_cycles = b.cycle - start;
      std::printf("  switch done %ld cycles after the select started\n", switch_cycles);
      b.require(switch_cycles >= kLastGap + 16, "setup: the switch ends too soon after the last disable");
      b.llr.queue.assign(rest.begin(), rest.end());
      Want whole = locked ? expect_beats(b, {&held.from}, held.framer, beats, held.late_beat, &held.from)
                          : expect_beats(b, {&held.from}, held.framer, rest);
      wait_released(b, whole.packets.size(), 100000, label);
      compare_packets(b, whole.packets, b.pay.packets, label);
      b.compare_stats(reg_stats_of(whole.stats), b.read_stats(), label);
      check_causes(b, kIrqRxSwitchDone | (whole.locks > held.before.locks ? kIrqLockGained : 0), label);
      uint32_t status = b.read(kRegStatus);
      b.check(rx_state_of(status) == 3, label + ": not in lock after the switch, STATUS " + hex(status));
      continue;
    }

    // Select, then the disable while the profile loads
    b.write(kRegRxSelect, kActiveSlot);
    long select_done = b.cycle;
    b.run(gap);
    b.write(kRegCtrl, 0);
    std::printf("  select done at cycle %ld, CTRL written at cycle %ld\n", select_done, b.cycle);
    b.llr.queue.assign(rest.begin(), rest.end());
    b.wait_status(kStRxSwitchPending, 0, 20000, label + ": switch");
    b.wait_status(kStRxIdle, kStRxIdle, 20000, label + ": RX_IDLE");
    b.require(b.wait_for([&] { return b.llr.queue.empty() && !b.llr.valid; }, 20000),
              label + ": input not taken while off");
    b.run(400);

    // Nothing after the old superframes while off
    compare_packets(b, held.before.packets, b.pay.packets, label + ", off");
    b.compare_stats(reg_stats_of(held.before.stats), b.read_stats(), label + ", off");
    check_causes(b, kIrqRxSwitchDone, label + ", off");
    uint32_t status = b.read(kRegStatus);
    b.check(rx_state_of(status) == 0 && (status & kStRxIdle) && !(status & kStRxSwitchPending) &&
                rx_active_of(status) == kActiveSlot,
            label + ": STATUS " + hex(status) + " after the disable");
    b.check(b.read(kRegRxSelect) == kActiveSlot, label + ": RX_SELECT after the switch");
    b.check(b.read(kRegSelectStatus) == 0, label + ": SELECT_STATUS after the select");

    // New enable on the rest of the line, counted from position 0
    Want after = expect_beats(b, {&held.from}, held.framer, rest);
    b.require(after.locks == 1 && after.losses == 0 && !after.packets.empty(), "setup: model did not lock on the rest");
    b.clear_records();
    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.write(kRegCtrl, 2);
    b.llr.queue.assign(rest.begin(), rest.end());
    wait_released(b, after.packets.size(), 100000, label + ", enabled again");
    compare_packets(b, after.packets, b.pay.packets, label + ", enabled again");
    b.compare_stats(reg_stats_of(after.stats), b.read_stats(), label + ", enabled again");
    check_causes(b, kIrqLockGained, label + ", enabled again");
    status = b.read(kRegStatus);
    b.check(rx_state_of(status) == 3, label + ": not in lock after the new enable, STATUS " + hex(status));
  }
}

void disable_in_broadcast_lock(Bench& b, const Options&) { disable_in_broadcast(b, kOldSuperframes, 1); }

// The same in presync, where the select holds the framer in hunt
void disable_in_broadcast_presync(Bench& b, const Options&) { disable_in_broadcast(b, 1, kStep); }

// Select of another profile at the late check. The split word misses in its late bits, so with LOSS 1
// lock is lost where the framer resumes and the hunt finds the new profile's superframes.

struct LossRun {
  Held held;
  czf::Profile to;
  std::vector<Llrs> rest;
  Want whole;
};

void park_before_loss(Bench& b, LossRun& run, const std::string& label) {
  Held& held = run.held;
  start_run(b, held, 1, kOldSuperframes);
  run.to = make_profile(17, 4, 16, 3, b.data_rng);
  load(b, kOtherSlot, run.to);

  // Eight new superframes bring the words back to the same beat offset
  add_superframe(held.line, run.to, held.framer, 2 + static_cast<int>(below(b.data_rng, 3)), kAwLen - kLateBits,
                 b.data_rng);
  for (int s = 1; s < 8; ++s)
    add_superframe(held.line, run.to, held.framer, static_cast<int>(below(b.data_rng, 2)), 0, b.data_rng);
  std::vector<Llrs> beats = finish(b, held.line, run.to, held.framer);
  run.rest.assign(beats.begin() + static_cast<long>(held.late_beat), beats.end());
  run.whole = expect_beats(b, {&held.from, &run.to}, held.framer, beats, held.late_beat, &run.to);
  park(b, held, beats, label);
  b.require(run.whole.locks == 2 && run.whole.losses == 1 && run.whole.packets.size() > held.before.packets.size(),
            "setup: model did not lose lock at the late check and lock again");
}

void check_loss_run(Bench& b, const LossRun& run, const std::string& label) {
  wait_released(b, run.whole.packets.size(), 100000, label);
  compare_packets(b, run.whole.packets, b.pay.packets, label);
  b.compare_stats(reg_stats_of(run.whole.stats), b.read_stats(), label);
  check_causes(b, kIrqLockGained | kIrqLockLost | kIrqRxSwitchDone, label);
  uint32_t status = b.read(kRegStatus);
  b.check(rx_state_of(status) == 3 && !(status & kStRxSwitchPending) && rx_active_of(status) == kOtherSlot,
          label + ": STATUS " + hex(status) + " at the end");
}

// The rest of the line offered from 0 to 20 cycles after the select, or once the switch is done
void loss_at_release(Bench& b, const Options&) {
  std::vector<int> gaps = sweep(0, kLastGap, kStep);
  gaps.push_back(kAfterSwitch);
  for (int gap : gaps) {
    const bool after_switch = gap == kAfterSwitch;
    const std::string label =
        after_switch ? "input after the switch" : "input " + std::to_string(gap) + " cycles after the select";
    std::printf("  %s\n", label.c_str());
    LossRun run;
    park_before_loss(b, run, label);
    b.write(kRegRxSelect, kOtherSlot);
    if (after_switch) {
      b.wait_status(kStRxSwitchPending, 0, 20000, label + ": switch");
      b.run(200);
      b.check(b.pay.packets.size() == run.held.before.packets.size(), label + ": packets released during the hold");
    } else {
      b.run(gap);
    }
    b.llr.queue.assign(run.rest.begin(), run.rest.end());
    b.wait_status(kStRxSwitchPending, 0, 20000, label + ": switch");
    check_loss_run(b, run, label);
  }
}

// The beat that completes the split word offered from 4 cycles before the select starts to 62 cycles
// after it, past the end of the switch, and the rest once the switch is done. Whether the select holds the framer in lock before
// the miss or in hunt after it, the hunt finds nothing before the second new superframe, so the
// outcome is the same.
void select_at_late_beat(Bench& b, const Options&) {
  std::vector<int> offsets = sweep(-4, 14, kStep);
  for (int offset = 22; offset <= 62; offset += 8) offsets.push_back(offset);
  for (int offset : offsets) {
    const std::string label = "late beat " + std::to_string(offset) + " cycles from the select";
    std::printf("  %s\n", label.c_str());
    LossRun run;
    park_before_loss(b, run, label);

    // No start position in the late beat may match, so the hunt does not depend on the order
    const czf::FramerSettings& framer = run.held.framer;
    for (int position = 0; position < kLine; ++position) {
      int errors = 0;
      for (int i = 0; i < framer.aw_len; ++i) {
        int at = position + i;
        int llr = at < kLine ? run.rest[0][at] : run.rest[1][at - kLine];
        errors += (llr < 0) != (framer.aw[i] != 0);
      }
      b.require(errors > framer.tolerance, "setup: the late beat holds a word match at " + std::to_string(position));
    }

    std::vector<Llrs> late(run.rest.begin(), run.rest.begin() + 1);
    long select_start = 0;
    if (offset < 0) {
      b.llr.queue.assign(late.begin(), late.end());
      b.run(-offset);
      select_start = b.cycle;
      b.write(kRegRxSelect, kOtherSlot);
    } else {
      select_start = b.cycle;
      b.apb_start(true, kRegRxSelect, kOtherSlot);
      b.run(offset);
      b.llr.queue.assign(late.begin(), late.end());
      b.check(!b.apb_finish().error, label + ": select refused");
    }
    b.wait_status(kStRxSwitchPending, 0, 20000, label + ": switch");
    b.require(b.wait_for([&] { return b.llr.queue.empty() && !b.llr.valid; }, 2000), label + ": late beat not taken");
    std::printf("  select started at cycle %ld, late beat taken at cycle %ld\n", select_start, b.llr.cycles.back());
    b.llr.queue.assign(run.rest.begin() + 1, run.rest.end());
    check_loss_run(b, run, label);
  }
}

}  // namespace

const std::vector<TestCase>& rx_hold_tests() {
  static const std::vector<TestCase> tests = {
      {"rx_hold_disable_in_broadcast", disable_in_broadcast_lock, true, 600000, Build::kLayout},
      {"rx_hold_disable_in_presync_broadcast", disable_in_broadcast_presync, true, 600000, Build::kLayout},
      {"rx_hold_loss_at_release", loss_at_release, true, 600000, Build::kLayout},
      {"rx_hold_select_at_late_beat", select_at_late_beat, true, 600000, Build::kLayout},
      {"rx_hold_disable_in_broadcast", disable_in_broadcast_lock, true, 600000, Build::kFull},
      {"rx_hold_disable_in_presync_broadcast", disable_in_broadcast_presync, true, 600000, Build::kFull},
      {"rx_hold_loss_at_release", loss_at_release, true, 600000, Build::kFull},
      {"rx_hold_select_at_late_beat", select_at_late_beat, true, 600000, Build::kFull},
  };
  return tests;
}

}  // namespace top_tb
