// Receive framer testbench

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "framer_bench.h"

namespace framer_tb {
namespace {

struct Tally {
  int passed = 0;
  int failed = 0;
};

void report(Tally& tally, Bench& bench, const std::string& name, bool ok, const std::string& detail) {
  // A failed assertion prints its own message and fails the case
  bool assertion = Verilated::threadContextp()->gotError();
  Verilated::threadContextp()->gotError(false);
  ok = ok && bench.errors().empty() && !bench.watchdog() && !assertion;
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  for (const auto& error : bench.errors()) std::printf("  %s\n", error.c_str());
  if (assertion) std::printf("  assertion failed in the RTL\n");
  if (bench.watchdog()) std::printf("  cycle watchdog expired after %ld cycles\n", kWatchdogCycles);
  std::fflush(stdout);
  (ok ? tally.passed : tally.failed)++;
  bench.clear_errors();
}

czf::FramerSettings settings(int aw_len, int tolerance, int presync, int loss, uint64_t seed) {
  czf::FramerSettings framer = czf::default_framer_settings();
  framer.aw_len = aw_len;
  framer.tolerance = tolerance;
  framer.presync = presync;
  framer.loss = loss;
  if (seed != 0) {
    czf::Rng rng(seed);
    for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  }
  return framer;
}

// Configure, then start a line of random seed at a random bit offset below max_skip
std::unique_ptr<Line> start_random_line(Bench& bench, const czf::Profile& profile, const czf::FramerSettings& framer,
                                        czf::Rng& rng, int max_skip) {
  bench.configure(profile, framer);
  auto line = std::make_unique<Line>(profile, framer, rng.next());
  line->skip_bits(static_cast<int>(rng.next() % max_skip));
  bench.set_stall(0.3);
  bench.start(line.get());
  return line;
}

// Drop the enable, which must turn the framer off in one cycle and leave it idle 20 cycles later
bool disable_now(Bench& bench) {
  bench.dut()->rx_enable = 0;
  bench.tick();
  bool off = bench.dut()->rx_state == kOff;
  bench.run(20);
  return off && bench.dut()->rx_idle;
}

// Start the same line again, lock from scratch and stop
bool relock_from_scratch(Bench& bench, Line& line) {
  bench.start(&line);
  bool relock = bench.run_until([&] { return bench.model_superframes() >= 2; }, 40000) && bench.drain();
  return bench.stop() && relock;
}

// Compare the lock and loss counts with the model's, and fail the case on a difference or when
// the model's counts are not the ones the case needs
bool counts_match(Bench& bench, bool wanted) {
  long locks = bench.model()->lock_count();
  long losses = bench.model()->loss_count();
  bool counts = bench.rtl_locks() == locks && bench.rtl_losses() == losses && wanted;
  if (!counts) {
    bench.fail("locks " + std::to_string(bench.rtl_locks()) + "/" + std::to_string(locks) + ", losses " +
               std::to_string(bench.rtl_losses()) + "/" + std::to_string(losses));
  }
  return counts;
}

// Lock from every bit offset, with the word straddling the beat boundary at the high offsets
void case_offsets(Bench& bench, Tally& tally, int aw_len, const czf::Profile& profile) {
  std::string name = "offsets_aw" + std::to_string(aw_len);
  czf::FramerSettings framer = settings(aw_len, aw_len == 32 ? 2 : 8, 2, 4, seed_of("seed_" + name + "_word"));
  czf::Rng rng(seed_of("seed_" + name));
  int bad = 0;
  long superframes = 0;
  for (int offset = 0; offset < kBeat; offset++) {
    bench.configure(profile, framer);
    Line line(profile, framer, rng.next());
    line.skip_bits(offset + kBeat * static_cast<int>(rng.next() % 2));
    bench.set_stall(offset % 4 == 0 ? 0.0 : 0.3);
    bench.set_gap(offset % 8 == 1 ? 0.2 : 0.0);
    bench.start(&line);
    bool ok = bench.run_until([&] { return bench.model_superframes() >= 3; }, 20000);
    ok = ok && bench.drain();
    superframes += bench.delivered();
    ok = ok && bench.delivered() >= 3 && bench.rtl_locks() == 1;
    ok = bench.stop() && ok;
    if (!ok || !bench.errors().empty()) {
      if (bad++ == 0) bench.fail("first failure at offset " + std::to_string(offset));
    }
  }
  bench.set_gap(0);
  bench.set_stall(0);
  report(tally, bench, name, bad == 0,
         std::to_string(kBeat - bad) + " of 256 offsets locked and matched the model, " + std::to_string(superframes) +
             " superframes");
}

// Superframe length not a multiple of the beat, long run with stalls and errors
void case_z17(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(17, 4, 12);
  czf::FramerSettings framer = settings(64, 8, 2, 4, 0);
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_z17"));
  line.skip_bits(77);
  line.set_error_rate(1e-2);
  bench.set_stall(0.25);
  bench.set_gap(0.05);
  bench.start(&line);
  bool ok = bench.run_until([&] { return bench.model_superframes() >= 200; }, 400000);
  ok = ok && bench.drain();
  long delivered = bench.delivered();
  ok = bench.stop() && ok;
  bench.set_stall(0);
  bench.set_gap(0);
  report(tally, bench, "z17_stream", ok && delivered >= 200,
         std::to_string(delivered) + " superframes of 8 x 204 bits matched the model");
}

// Misses, losses, presync misses and false hunt matches at a high sign error rate
void case_stress(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(40, 4, 16);
  czf::FramerSettings framer = settings(64, 8, 2, 3, 0);
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_stress"));
  line.skip_bits(500);
  line.set_error_rate(0.12);
  bench.set_stall(0.2);
  bench.set_gap(0.1);
  bench.start(&line);
  bool ok = bench.run_until([&] { return line.superframes() >= 400; }, 1000000);
  ok = ok && bench.drain();
  long locks = bench.model()->lock_count();
  long losses = bench.model()->loss_count();
  bool counts = counts_match(bench, losses >= 3);
  long delivered = bench.delivered();
  ok = bench.stop() && ok;
  bench.set_stall(0);
  bench.set_gap(0);
  report(tally, bench, "stress_ber_12e-2", ok && counts,
         std::to_string(locks) + " locks, " + std::to_string(losses) + " losses, " + std::to_string(delivered) +
             " superframes matched");
}

// Loss after the programmed misses, presync miss, and re-hunt
void case_loss(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(40, 4, 16);
  czf::FramerSettings framer = settings(48, 4, 3, 3, seed_of("seed_framer_loss_word"));
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_loss"));
  line.skip_bits(131);
  // Two misses stay in lock, three lose it, and a presync miss returns to hunt
  for (long s : {6L, 7L, 12L, 13L, 14L, 18L}) line.corrupt(s);
  bench.set_stall(0.2);
  bench.start(&line);
  bool ok = bench.run_until([&] { return line.superframes() >= 30; }, 400000);
  ok = ok && bench.drain();
  long locks = bench.model()->lock_count();
  long losses = bench.model()->loss_count();
  bool counts = counts_match(bench, losses == 1 && locks >= 2);
  long delivered = bench.delivered();
  ok = bench.stop() && ok;
  bench.set_stall(0);
  report(tally, bench, "loss_rehunt", ok && counts,
         std::to_string(locks) + " locks, " + std::to_string(losses) + " loss, " + std::to_string(delivered) +
             " superframes matched");
}

// Lock time and lock holding at a sign error rate of 2e-2 on the default code's geometry
void case_ber(Bench& bench, Tally& tally, int hold_superframes) {
  czf::Profile profile = geometry(256, 8, 40);
  czf::FramerSettings framer = czf::default_framer_settings();
  double rate = 2e-2;
  czf::Rng rng(seed_of("seed_framer_ber_offsets"));

  // Lock from random offsets
  double worst = 0;
  bool ok = true;
  int trials = 16;
  for (int trial = 0; trial < trials && ok; trial++) {
    bench.configure(profile, framer);
    Line line(profile, framer, rng.next());
    int skip = static_cast<int>(rng.next() % (8 * profile.n()));
    line.skip_bits(skip);
    line.set_error_rate(rate);
    bench.start(&line);
    ok = bench.run_until([&] { return bench.rtl_locks() > 0; }, 8 * 320 * 8);
    // Beats taken since the start, which includes the few still in the pipeline at lock
    double superframes = static_cast<double>(bench.lock_beats()) * kBeat / (8.0 * profile.n());
    worst = std::max(worst, superframes);
    ok = bench.stop() && ok;
  }
  bool met = ok && worst <= 4.0;
  std::printf("TARGET framer_lock_time: measured %.2f superframes (requirement 4) %s\n", worst, met ? "PASS" : "MISS");
  report(tally, bench, "lock_ber_2e-2", met,
         "worst of " + std::to_string(trials) + " random offsets, line counted from the first beat taken");

  // Hold lock
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_ber_hold"));
  line.skip_bits(1000);
  line.set_error_rate(rate);
  bench.set_stall(0.1);
  bench.start(&line);
  bool held = bench.run_until([&] { return bench.model_superframes() >= hold_superframes; },
                              static_cast<long>(hold_superframes + 8) * 400);
  held = held && bench.drain();
  long losses = bench.rtl_losses();
  long delivered = bench.delivered();
  held = bench.stop() && held;
  bench.set_stall(0);
  bool kept = held && losses == 0 && bench.model()->loss_count() == 0;
  // Fewer than 1,000 superframes does not meet the requirement, whatever the loss count
  bool kept_long = kept && delivered >= 1000;
  std::printf("TARGET framer_false_loss: measured %ld losses in %ld superframes (requirement 0 in 1000) %s\n", losses,
              delivered, kept_long ? "PASS" : "MISS");
  report(tally, bench, "hold_ber_2e-2", kept_long, std::to_string(delivered) + " superframes matched, no loss");
}

// Disable in lock stops at a superframe boundary, in hunt at once
void case_disable(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(64, 4, 10);
  czf::FramerSettings framer = settings(64, 6, 2, 4, 0);
  czf::Rng rng(seed_of("seed_framer_disable"));
  bool ok = true;
  for (int trial = 0; trial < 20 && ok; trial++) {
    auto line = start_random_line(bench, profile, framer, rng, 4000);
    ok = bench.run_until([&] { return bench.dut()->rx_state == kLock; }, 20000);
    bench.run(static_cast<long>(rng.next() % 200));
    // Stop, with every superframe delivered whole and matched
    ok = bench.stop() && ok;
    ok = ok && bench.dut()->rx_state == kOff && !bench.dut()->beat_valid;
    bench.run(20);
    ok = ok && bench.dut()->rx_idle && !bench.dut()->beat_valid;
  }
  report(tally, bench, "disable_lock", ok, "20 stops in lock, every delivered superframe whole and matched");

  // Go off on the next cycle in hunt
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_disable_hunt"));
  bench.start(&line);
  bench.run(3);
  bool hunting = bench.dut()->rx_state == kHunt;
  bool off = disable_now(bench) && bench.dut()->s_axis_llr_tready;
  bool relock = relock_from_scratch(bench, line);
  report(tally, bench, "disable_hunt", hunting && off && relock, "off in one cycle, idle, then relocked");
}

// Leave presync by a disable and by a hold
void case_presync_exits(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(64, 4, 10);
  czf::FramerSettings framer = settings(64, 6, 8, 4, 0);

  // Go off on the next cycle in presync, then lock again from scratch
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_presync_disable"));
  line.skip_bits(300);
  bench.start(&line);
  bool presync = bench.run_until([&] { return bench.dut()->rx_state == kPresync; }, 20000);
  bool off = disable_now(bench) && bench.rtl_locks() == 0;
  bool relock = relock_from_scratch(bench, line);
  report(tally, bench, "disable_presync", presync && off && relock, "off in one cycle from presync, then relocked");

  // A hold sends presync back to hunt, and no lock is gained while held
  bench.configure(profile, framer);
  Line hold_line(profile, framer, seed_of("seed_framer_presync_hold"));
  hold_line.skip_bits(300);
  bench.set_compare(false);
  bench.start(&hold_line);
  presync = bench.run_until([&] { return bench.dut()->rx_state == kPresync; }, 20000);
  bench.dut()->rx_hold = 1;
  bench.tick();
  bool hunting = bench.dut()->rx_state == kHunt;
  bench.run(2000);
  hunting = hunting && bench.dut()->rx_state == kHunt && bench.rtl_locks() == 0;
  bench.dut()->rx_hold = 0;
  relock = bench.run_until([&] { return bench.rtl_locks() > 0; }, 20000);
  relock = bench.stop() && relock;
  bench.set_compare(true);
  report(tally, bench, "hold_presync", presync && hunting && relock, "back to hunt on a hold, no lock while held, then relocked");
}

// Hold at a boundary and resume with nothing lost
void case_hold(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(48, 4, 8);
  czf::FramerSettings framer = settings(40, 5, 1, 2, 0);
  czf::Rng rng(seed_of("seed_framer_hold"));
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_framer_hold_line"));
  line.skip_bits(200);
  bench.set_stall(0.2);
  bench.start(&line);
  bool ok = bench.run_until([&] { return bench.dut()->rx_state == kLock; }, 20000);
  int holds = 0;
  for (int i = 0; i < 10 && ok; i++) {
    bench.run(static_cast<long>(rng.next() % 300));
    bench.dut()->rx_hold = 1;
    ok = bench.run_until([&] { return bench.dut()->rx_held; }, 5000);
    ok = ok && bench.dut()->rx_state == kLock;
    bench.run(static_cast<long>(rng.next() % 50));
    ok = ok && bench.dut()->rx_held && !bench.dut()->beat_valid;
    bench.dut()->rx_hold = 0;
    bench.tick();
    bench.tick();
    ok = ok && !bench.dut()->rx_held;
    holds++;
  }
  ok = ok && bench.run_until([&] { return bench.model_superframes() >= 40; }, 100000) && bench.drain();
  long delivered = bench.delivered();
  ok = bench.stop() && ok;

  // Hold in hunt, with no lock while held
  bench.configure(profile, framer);
  Line hunt_line(profile, framer, seed_of("seed_framer_hold_hunt"));
  bench.start(&hunt_line);
  bench.set_compare(false);
  bench.run(4);
  bench.dut()->rx_hold = 1;
  bool hunt_held = bench.run_until([&] { return bench.dut()->rx_held; }, 100);
  long locks = bench.rtl_locks();
  bench.run(2000);
  hunt_held = hunt_held && bench.rtl_locks() == locks && bench.dut()->rx_state == kHunt;
  // The model would have hunted through the hold, so only the lock is checked here
  bench.dut()->rx_hold = 0;
  bool relocked = bench.run_until([&] { return bench.rtl_locks() > locks; }, 20000);
  bench.set_stall(0);
  relocked = bench.stop() && relocked;
  bench.set_compare(true);
  report(tally, bench, "hold_switch", ok && hunt_held && relocked,
         std::to_string(holds) + " holds in lock, " + std::to_string(delivered) +
             " superframes matched; hold in hunt kept hunting");
}

// Feed exactly this many beats, then keep the input idle
bool feed_beats(Bench& bench, Line& line, long count) {
  long target = line.bits_sent() + count * kBeat;
  long taken = bench.taken_total() + count;
  bench.set_feed(true);
  bool ok = bench.run_until([&] { return line.bits_sent() >= target; }, 20 * count + 100);
  bench.set_feed(false);
  return bench.run_until([&] { return bench.taken_total() >= taken; }, 20 * count + 100) && ok;
}

// A hold in hunt, as for a receive switch, with a copy of the word in the last beat taken before the
// hold is released. Hunting must start again at the first beat after the release, as the model does.
void case_hold_hunt_restart(Bench& bench, Tally& tally, const std::string& name, long held_beats) {
  czf::Profile profile = geometry(64, 4, 10);
  czf::FramerSettings framer = settings(48, 4, 3, 2, seed_of("seed_" + name + "_word"));
  const long word_at = 168;
  const long fresh_offset = 70;
  const long superframes = 6;

  // Junk, one word copy at bit 168 of the last beat before the release, then the line
  bench.configure(profile, framer);
  Line line(profile, framer, seed_of("seed_" + name + "_line"));
  line.skip_bits(static_cast<int>((3 + held_beats) * kBeat + word_at));
  line.add_word();
  line.skip_bits(static_cast<int>(kBeat - word_at - framer.aw_len + fresh_offset));

  // Hunt over the beats before the hold
  bench.set_gap(0);
  bench.set_stall(0);
  bench.set_feed(false);
  bench.start(&line);
  bool ok = bench.run_until([&] { return bench.dut()->rx_state == kHunt; }, 100);
  ok = feed_beats(bench, line, 4) && ok;
  bench.run(2);

  // Hold, with input taken and dropped while held
  bench.dut()->rx_hold = 1;
  bench.tick();
  ok = ok && bench.dut()->rx_state == kHunt;
  if (held_beats > 0) ok = feed_beats(bench, line, held_beats) && ok;
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 100) && ok;
  bench.run(200);
  ok = ok && bench.rtl_locks() == 0 && bench.dut()->rx_state == kHunt;

  // Release and hunt the line from its next beat, which the model does after a switch
  bench.model()->switch_profile(profile);
  bench.dut()->rx_hold = 0;
  bench.set_feed(true);
  bench.set_stall(0.2);
  ok = bench.run_until([&] { return bench.model_superframes() >= superframes; }, 100000) && ok;
  bench.set_feed(false);
  ok = bench.drain() && ok;
  long delivered = bench.delivered();
  long expected = bench.model_superframes();
  long locks = bench.rtl_locks();
  bench.set_stall(0);
  bench.set_feed(true);
  ok = bench.stop() && ok;
  ok = ok && locks == 1 && delivered == expected;
  report(tally, bench, name, ok,
         std::to_string(delivered) + " of " + std::to_string(expected) +
             " model superframes delivered after the release, " + std::to_string(locks) +
             " lock, word copy in the last beat taken " + (held_beats > 0 ? "while held" : "before the hold"));
}

// Superframes of four beats at Z = 16, with every 32-bit word starting 16 bits before the end of a beat
czf::Profile parked_profile() { return geometry(16, 4, 8); }
constexpr int kParkedSkip = kBeat - 16;
constexpr long kParkedBeats = 17;

// Lock, then stop the input inside the beat where the word of superframe 4 starts. That check
// waits for the next beat, so the framer parks for the late check once superframes 1 to 3 are out.
bool park_for_late_check(Bench& bench, Line& line, const czf::FramerSettings& framer) {
  bench.configure(parked_profile(), framer);
  bench.set_gap(0);
  bench.set_stall(0);
  bench.set_feed(false);
  bench.start(&line);
  bool ok = feed_beats(bench, line, kParkedBeats);
  ok = bench.run_until([&] { return bench.delivered() >= 3; }, 1000) && ok;
  bench.run(50);
  return ok && bench.dut()->rx_state == kLock && bench.model_superframes() == 3 && bench.delivered() == 3;
}

// A hold at a boundary parked for the late check and a disable 0 to 20 cycles later, as when a
// receive switch meets a disable. The framer must go off at that boundary with rx_held high from
// its rise to the release. The rest of the line comes after the disable, or with the hold.
void case_hold_disable_parked(Bench& bench, Tally& tally, const std::string& name, bool input_held) {
  czf::FramerSettings framer = settings(32, 1, 1, 4, seed_of("seed_" + name + "_word"));
  czf::Rng rng(seed_of("seed_" + name));
  int bad = 0;
  for (int delay = 0; delay <= 20; delay++) {
    Line line(parked_profile(), framer, rng.next());
    line.skip_bits(kParkedSkip);
    long failures = bench.failures();
    bool ok = park_for_late_check(bench, line, framer);
    long before = bench.model_superframes();

    // Hold, then disable
    bench.dut()->rx_hold = 1;
    if (input_held) bench.set_feed(true);
    bench.run(delay);
    bench.dut()->rx_enable = 0;
    ok = bench.run_until([&] { return bench.dut()->rx_held; }, 20) && ok;
    bench.run(40);
    ok = ok && bench.dut()->rx_held && bench.dut()->rx_state == kOff;

    // Release, then take and drop the rest of the line while off
    bench.dut()->rx_hold = 0;
    bench.run(2);
    ok = ok && !bench.dut()->rx_held;
    bench.set_feed(true);
    bench.run(100);
    ok = ok && bench.dut()->rx_state == kOff && bench.dut()->rx_idle && bench.delivered() == before;
    ok = bench.stop() && ok;
    if (!ok || bench.failures() != failures) {
      if (bad++ == 0) bench.fail("first failure with the disable " + std::to_string(delay) + " cycles after the hold");
    }
  }
  report(tally, bench, name, bad == 0,
         std::to_string(21 - bad) + " of 21 disables 0 to 20 cycles after the hold went off at the parked boundary, "
         "held throughout, rest of the line " + (input_held ? "during the hold" : "after the disable"));
}

// A hold at a boundary parked for the late check, released back into lock or, with the parked word
// inverted and LOSS 1, into a loss of lock. The line after the boundary, including the beats held
// behind it, must then be delivered or hunted as the model does after a switch in lock.
void case_hold_release_parked(Bench& bench, Tally& tally, const std::string& name, bool loss, bool input_held) {
  czf::FramerSettings framer = settings(32, 1, 1, loss ? 1 : 4, seed_of("seed_" + name + "_word"));
  Line line(parked_profile(), framer, seed_of("seed_" + name + "_line"));
  line.skip_bits(kParkedSkip);
  if (loss) line.corrupt(4);
  bool ok = park_for_late_check(bench, line, framer);

  // Hold, with the model switched before the beat that completes the parked word
  bench.dut()->rx_hold = 1;
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 20) && ok;
  bench.model()->switch_profile(parked_profile());
  if (input_held) bench.set_feed(true);
  bench.run(100);
  ok = ok && bench.dut()->rx_held && bench.dut()->rx_state == kLock;
  if (input_held) ok = ok && !bench.dut()->s_axis_llr_tready;

  // Release and run on
  bench.dut()->rx_hold = 0;
  bench.run(2);
  ok = ok && !bench.dut()->rx_held;
  bench.set_feed(true);
  ok = bench.run_until([&] { return bench.model_superframes() >= 8; }, 20000) && ok;
  bench.set_feed(false);
  ok = bench.drain() && ok;
  bool counts = counts_match(bench, bench.model()->lock_count() == (loss ? 2 : 1) &&
                                        bench.model()->loss_count() == (loss ? 1 : 0));
  long delivered = bench.delivered();
  long expected = bench.model_superframes();
  bench.set_feed(true);
  ok = bench.stop() && ok && counts && delivered == expected;
  report(tally, bench, name, ok,
         std::to_string(delivered) + " of " + std::to_string(expected) + " model superframes delivered, " +
             (loss ? "lock lost at the release and gained again" : "lock kept at the release") +
             ", rest of the line " + (input_held ? "during the hold" : "after the release"));
}

// A release that loses the lock at the parked boundary, and a new hold in the first cycle in hunt,
// while the parked beat is still being dropped. rx_held must rise and stay high through the hold,
// and the hunt must start again at the first beat after the second release.
void case_hold_after_release_loss(Bench& bench, Tally& tally) {
  const std::string name = "hold_after_release_loss";
  czf::FramerSettings framer = settings(32, 1, 1, 1, seed_of("seed_" + name + "_word"));
  Line line(parked_profile(), framer, seed_of("seed_" + name + "_line"));
  line.skip_bits(kParkedSkip);
  line.corrupt(4);
  bool ok = park_for_late_check(bench, line, framer);

  // Hold first, with the rest of the line behind the boundary
  bench.dut()->rx_hold = 1;
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 20) && ok;
  bench.model()->switch_profile(parked_profile());
  bench.set_feed(true);
  bench.run(100);
  bench.set_feed(false);

  // Release into the loss, and hold again at once
  bench.dut()->rx_hold = 0;
  bool lost = bench.run_until([&] { return bench.dut()->ev_lock_lost != 0; }, 20);
  bench.dut()->rx_hold = 1;
  long locks = bench.rtl_locks();
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 20) && ok;
  bench.run(200);
  ok = ok && lost && bench.dut()->rx_held && bench.dut()->rx_state == kHunt && bench.rtl_locks() == locks;

  // Release and hunt from the next beat, as the model does after a switch out of lock
  bench.model()->switch_profile(parked_profile());
  bench.dut()->rx_hold = 0;
  bench.set_feed(true);
  ok = bench.run_until([&] { return bench.model_superframes() >= 8; }, 20000) && ok;
  bench.set_feed(false);
  ok = bench.drain() && ok;
  bool counts = counts_match(bench, bench.model()->lock_count() == 2 && bench.model()->loss_count() == 1);
  long delivered = bench.delivered();
  long expected = bench.model_superframes();
  bench.set_feed(true);
  ok = bench.stop() && ok && counts && delivered == expected;
  report(tally, bench, name, ok,
         std::to_string(delivered) + " of " + std::to_string(expected) +
             " model superframes delivered, held in hunt from the cycle after the loss, then locked again");
}

// Reset while held at a boundary parked for the late check, with the registers reset as well.
// The framer is off after the reset and must be held at once while the hold stays up.
void case_hold_reset_parked(Bench& bench, Tally& tally) {
  const std::string name = "hold_reset_parked";
  czf::FramerSettings framer = settings(32, 1, 1, 4, seed_of("seed_" + name + "_word"));
  Line line(parked_profile(), framer, seed_of("seed_" + name + "_line"));
  line.skip_bits(kParkedSkip);
  bool ok = park_for_late_check(bench, line, framer);
  bench.dut()->rx_hold = 1;
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 20) && ok;
  bench.run(10);

  // Reset with the hold up, and the enable cleared as CTRL is
  bench.dut()->rx_enable = 0;
  bench.pulse_reset(3);
  ok = bench.run_until([&] { return bench.dut()->rx_held; }, 10) && ok;
  bench.run(40);
  ok = ok && bench.dut()->rx_held && bench.dut()->rx_state == kOff && bench.dut()->rx_idle;
  bench.dut()->rx_hold = 0;
  bench.run(2);
  ok = ok && !bench.dut()->rx_held;

  // Lock again from scratch
  Line fresh(parked_profile(), framer, seed_of("seed_" + name + "_fresh"));
  fresh.skip_bits(kParkedSkip);
  bench.set_feed(true);
  bench.start(&fresh);
  ok = bench.run_until([&] { return bench.model_superframes() >= 4; }, 20000) && bench.drain() && ok;
  ok = bench.stop() && ok;
  report(tally, bench, name, ok, "reset while held at a parked boundary, held again after the reset, then relocked");
}

// Switch the profile in lock and go on in lock from the held boundary
void case_switch(Bench& bench, Tally& tally) {
  czf::Profile old_profile = geometry(64, 4, 16);
  czf::Profile new_profile = geometry(40, 4, 12);
  czf::FramerSettings framer = settings(64, 8, 2, 4, 0);
  const long boundary_index = 8;
  const long after = 24;
  long old_frame = 8L * old_profile.n();

  bench.configure(old_profile, framer);
  Line line(old_profile, framer, seed_of("seed_framer_switch"));
  line.skip_bits(300);
  line.switch_at(boundary_index, new_profile);
  line.prepare(boundary_index + after + 4);

  // Model the new profile, led in by superframes of its own
  czf::RxFramer model(new_profile, framer);
  Line lead_in(new_profile, framer, seed_of("seed_framer_switch_lead_in"));
  czf::Llrs stream;
  lead_in.prepare(framer.presync + 1);
  long lead_bits = (framer.presync + 1) * 8L * new_profile.n();
  while (static_cast<long>(stream.size()) < lead_bits) {
    czf::Llrs beat = lead_in.next_beat();
    stream.insert(stream.end(), beat.begin(), beat.end());
  }
  stream.resize(lead_bits);
  stream.insert(stream.end(), line.tail().begin(), line.tail().end());
  for (size_t at = 0; at + kBeat <= stream.size(); at += kBeat) {
    model.push_beat(czf::Llrs(stream.begin() + at, stream.begin() + at + kBeat));
  }
  std::deque<czf::RxSuperframe> expected(model.delivered().begin(), model.delivered().end());
  bool ok = expected.size() > static_cast<size_t>(after);
  if (ok) expected.pop_front();

  // Hold once the check before the boundary is well past
  bench.set_stall(0.2);
  bench.start(&line);
  long hold_bit = line.skipped() + (boundary_index - 1) * old_frame + 16 * kBeat;
  ok = ok && bench.run_until([&] { return line.bits_sent() >= hold_bit; }, 100000);
  ok = ok && bench.dut()->rx_state == kLock;
  bench.dut()->rx_hold = 1;
  ok = ok && bench.run_until([&] { return bench.dut()->rx_held; }, 20000);
  long before = bench.delivered();
  ok = ok && bench.dut()->rx_state == kLock;

  // Load the new profile and release
  bench.detach_model();
  bench.configure(new_profile, framer);
  bench.set_expected(expected);
  bench.run(10);
  bench.dut()->rx_hold = 0;
  ok = ok && bench.run_until([&] { return bench.delivered() >= before + after; }, 200000);
  long locks = bench.rtl_locks();
  long losses = bench.rtl_losses();
  ok = bench.stop() && ok;
  bench.set_stall(0);
  ok = ok && locks == 1 && losses == 0;
  report(tally, bench, "switch_in_lock", ok,
         std::to_string(before) + " superframes of 8 x 1024 bits, then " + std::to_string(after) +
             " of 8 x 480 bits from the held boundary, all matched, lock kept");
}

// Reset with traffic running and a transfer in the first cycle after
void case_reset(Bench& bench, Tally& tally) {
  czf::Profile profile = geometry(32, 4, 12);
  czf::FramerSettings framer = settings(64, 8, 2, 4, 0);
  czf::Rng rng(seed_of("seed_framer_reset"));
  bool ok = true;
  for (int trial = 0; trial < 8 && ok; trial++) {
    auto line = start_random_line(bench, profile, framer, rng, 3000);
    ok = bench.run_until([&] { return bench.delivered() >= 1; }, 40000);
    bench.run(static_cast<long>(rng.next() % 100));
    bench.pulse_reset(3);
    bench.clear_errors();

    // Take a beat in the first cycle after reset
    bench.dut()->clk = 0;
    bench.dut()->eval();
    ok = ok && bench.dut()->s_axis_llr_tready && bench.dut()->rx_state == kOff && !bench.dut()->beat_valid;
    Line fresh(profile, framer, rng.next());
    fresh.skip_bits(static_cast<int>(rng.next() % 3000));
    bench.start(&fresh);
    long taken = bench.taken_total();
    bench.tick();
    ok = ok && bench.taken_total() == taken + 1;
    ok = ok && bench.run_until([&] { return bench.model_superframes() >= 3; }, 40000) && bench.drain();
    ok = bench.stop() && ok;
  }
  bench.set_stall(0);
  report(tally, bench, "reset_traffic", ok, "8 resets in lock, transfer in the first cycle after, relocked");
}

// Stop the input right after a superframe, which must still come out
void case_flush(Bench& bench, Tally& tally) {
  czf::Rng rng(seed_of("seed_framer_flush"));
  bool ok = true;
  int stuck = 0;
  int crossing = 0;
  int trials = 0;
  for (int z : {64, 17, 40}) {
    czf::Profile profile = geometry(z, 4, 16);
    czf::FramerSettings framer = settings(64, 8, 2, 4, 0);
    for (int trial = 0; trial < 8 && ok; trial++) {
      bench.configure(profile, framer);
      Line line(profile, framer, rng.next());
      line.skip_bits(z == 64 ? 0 : static_cast<int>(rng.next() % 256));
      bench.set_stall(0.2);
      bench.start(&line);
      // Stop right after the beat that holds the end of a delivered superframe
      long frame = 8L * profile.n();
      long end = line.skipped() + (framer.presync + 2 + trial % 3) * frame;
      ok = bench.run_until([&] { return line.bits_sent() >= end; }, 100000);
      bench.set_feed(false);
      bench.run(300);
      long want = bench.model_superframes();

      // Count the stops where the next alignment word crosses into the missing beat
      long start_bit = (bench.last_first_beat() + bench.dropped_at_start()) * kBeat;
      long index = (start_bit + kBeat - 1 - line.skipped()) / frame;
      long boundary = line.skipped() + (index + 1) * frame;
      if (boundary >= line.bits_sent() - kBeat && boundary % kBeat + framer.aw_len > kBeat) crossing++;
      if (bench.delivered() != want) {
        stuck++;
        bench.fail("Z = " + std::to_string(z) + ": " + std::to_string(bench.delivered()) + " superframes out of " +
                   std::to_string(want) + " after the input stopped");
      }
      bench.set_feed(true);
      ok = ok && bench.drain() && bench.stop();
      trials++;
    }
  }
  bench.set_stall(0);
  report(tally, bench, "flush_tail", ok && stuck == 0,
         std::to_string(trials) + " stops of the input in lock, every superframe out without more input, " +
             std::to_string(crossing) + " with the next alignment word cut off");
}

// Framer into the dispatcher, every committed codeword against the model
void case_dispatch(Bench& bench, Tally& tally, const std::string& name, const czf::Profile& profile, long spread,
                   long free_spread, long codewords, double min_rate, int skip = 99) {
  czf::FramerSettings framer = settings(64, 8, 2, 4, 0);
  bench.configure(profile, framer);
  bench.set_dispatch(true, spread, free_spread);
  Line line(profile, framer, seed_of("seed_" + name));
  line.skip_bits(skip);
  bench.start(&line);
  bool ok = bench.run_until([&] { return bench.dut()->rx_state == kLock; }, 400000);
  if (!ok) bench.fail("no lock");
  long cycles_start = bench.cycles();
  long beats_start = bench.beats_taken();
  ok = ok && bench.run_until([&] { return bench.committed() >= codewords; }, 2000000);
  if (bench.committed() < codewords) bench.fail(std::to_string(bench.committed()) + " codewords committed");
  double rate = static_cast<double>(bench.beats_taken() - beats_start) / static_cast<double>(bench.cycles() - cycles_start);
  long matched = bench.matched();
  ok = ok && matched >= codewords - 8;
  if (!bench.stop()) {
    bench.fail("framer not idle after the stop");
    ok = false;
  }

  // The dispatcher drains the codewords left in its window once cores take them. With two
  // cores the last codeword can wait for two decodes of the slow stubs.
  long drain_limit = kCores >= 6 ? 200 : 200 + 2 * (spread + free_spread);
  long stopped = bench.cycles();
  bool idle = bench.run_until([&] { return bench.dut()->dispatch_idle != 0; }, drain_limit + 1);
  long drain = bench.cycles() - stopped;
  if (!idle || drain > drain_limit) {
    bench.fail("dispatcher idle " + std::to_string(drain) + " cycles after the framer, more than " +
               std::to_string(drain_limit));
    ok = false;
  }
  char detail[200];
  std::snprintf(detail, sizeof detail,
                "%ld codewords of Z = %d, nb = %d matched, %ld core choices checked, %.4f line beats per cycle", matched,
                profile.z, profile.nb, bench.choices(), rate);
  bench.set_dispatch(false, 100, 20);
  // The line rate is a requirement of the full-size build. The layout build has two cores
  // in place of six, so it only reports the rate.
  if (min_rate > 0 && kCores < 6) {
    std::printf("MEASURED rx_input_%s: %.4f line beats per cycle with %d cores, requirement %.3f at full size\n",
                name.c_str(), rate, kCores, min_rate);
  } else if (min_rate > 0) {
    bool met = rate >= min_rate;
    std::printf("TARGET rx_input_%s: measured %.4f line beats per cycle (requirement %.3f) %s\n", name.c_str(), rate,
                min_rate, met ? "PASS" : "MISS");
    if (!met) bench.fail("line rate below " + std::to_string(min_rate));
  }
  report(tally, bench, name, ok, detail);
}

// Codewords of eight blocks, so that a run can start and end a codeword in one write
void case_dispatch_nb8(Bench& bench, Tally& tally) {
  for (int skip : {0, 40, 100}) {
    case_dispatch(bench, tally, "dispatch_nb8_skip" + std::to_string(skip), geometry(17, 4, 8), 300, 30, 200, 0, skip);
  }
}

}  // namespace
}  // namespace framer_tb

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->fatalOnError(false);

  const char* only = std::getenv("FRAMER_TB_CASE");
  const bool stop_first = std::getenv("FRAMER_TB_STOP_FIRST") != nullptr;

  using namespace framer_tb;
  Bench bench;
  Tally tally;
  // Each case with the largest Z it uses
  struct Case {
    const char* name;
    int z;
    std::function<void()> run;
  };
  const std::vector<Case> cases = {
      {"offsets_aw32", 17, [&] { case_offsets(bench, tally, 32, geometry(17, 4, 8)); }},
      {"offsets_aw128", 20, [&] { case_offsets(bench, tally, 128, geometry(20, 4, 12)); }},
      {"z17_stream", 17, [&] { case_z17(bench, tally); }},
      {"loss_rehunt", 40, [&] { case_loss(bench, tally); }},
      {"stress_ber_12e-2", 40, [&] { case_stress(bench, tally); }},
      {"disable", 64, [&] { case_disable(bench, tally); }},
      {"hold_switch", 48, [&] { case_hold(bench, tally); }},
      {"presync_exits", 64, [&] { case_presync_exits(bench, tally); }},
      {"switch_in_lock", 64, [&] { case_switch(bench, tally); }},
      {"hold_hunt_word_last_held", 64, [&] { case_hold_hunt_restart(bench, tally, "hold_hunt_word_last_held", 4); }},
      {"hold_hunt_word_before_hold", 64, [&] { case_hold_hunt_restart(bench, tally, "hold_hunt_word_before_hold", 0); }},
      {"hold_disable_parked", 16, [&] { case_hold_disable_parked(bench, tally, "hold_disable_parked", false); }},
      {"hold_disable_parked_input_held", 16,
       [&] { case_hold_disable_parked(bench, tally, "hold_disable_parked_input_held", true); }},
      {"hold_release_lock_input_after", 16,
       [&] { case_hold_release_parked(bench, tally, "hold_release_lock_input_after", false, false); }},
      {"hold_release_lock_input_held", 16,
       [&] { case_hold_release_parked(bench, tally, "hold_release_lock_input_held", false, true); }},
      {"hold_release_loss_input_after", 16,
       [&] { case_hold_release_parked(bench, tally, "hold_release_loss_input_after", true, false); }},
      {"hold_release_loss_input_held", 16,
       [&] { case_hold_release_parked(bench, tally, "hold_release_loss_input_held", true, true); }},
      {"hold_after_release_loss", 16, [&] { case_hold_after_release_loss(bench, tally); }},
      {"hold_reset_parked", 16, [&] { case_hold_reset_parked(bench, tally); }},
      {"reset_traffic", 32, [&] { case_reset(bench, tally); }},
      {"flush_tail", 64, [&] { case_flush(bench, tally); }},
      // Slow cores push back into the framer
      {"dispatch", 256, [&] { case_dispatch(bench, tally, "dispatch_z256", geometry(256, 8, 40), 150, 20, 200, 0); }},
      {"dispatch", 100, [&] { case_dispatch(bench, tally, "dispatch_z100", geometry(100, 6, 20), 100, 20, 300, 0); }},
      {"dispatch", 64, [&] { case_dispatch(bench, tally, "dispatch_z64", geometry(64, 4, 16), 60, 20, 400, 0); }},
      {"dispatch", 17, [&] { case_dispatch(bench, tally, "dispatch_z17", geometry(17, 4, 12), 400, 40, 400, 0); }},
      {"dispatch", 17, [&] { case_dispatch(bench, tally, "dispatch_z17_tail", geometry(17, 4, 16), 300, 30, 400, 0); }},
      // Fast cores leave the rate to the receive path
      {"dispatch", 128, [&] { case_dispatch(bench, tally, "rate_z128", geometry(128, 4, 16), 4, 4, 400, 1.0); }},
      {"dispatch", 64, [&] { case_dispatch(bench, tally, "rate_z64", geometry(64, 4, 16), 4, 4, 400, 1.0); }},
      {"dispatch", 32, [&] { case_dispatch(bench, tally, "rate_z32", geometry(32, 4, 24), 4, 4, 400, 1.0); }},
      {"dispatch", 100, [&] { case_dispatch(bench, tally, "rate_z100", geometry(100, 6, 20), 4, 4, 400, 1.0); }},
      {"dispatch", 60, [&] { case_dispatch(bench, tally, "rate_z60_tail", geometry(60, 4, 13), 4, 4, 400, 1.0); }},
      // Measured only, the two-beat window costs a cycle per superframe at this offset
      {"dispatch", 40, [&] { case_dispatch(bench, tally, "rate_z40_window", geometry(40, 4, 20), 4, 4, 400, 0.0, 96); }},
      {"dispatch", 17, [&] { case_dispatch(bench, tally, "rate_z17", geometry(17, 4, 12), 4, 4, 400, 0.0); }},
      {"dispatch", 17, [&] { case_dispatch_nb8(bench, tally); }},
      {"ber", 256, [&] { case_ber(bench, tally, 1000); }},
  };

  // Run the selected cases, ending at the first failure when asked to
  int not_run = 0;
  int too_large = 0;
  for (const auto& [name, z, run] : cases) {
    if (only != nullptr && std::strcmp(only, name) != 0) continue;
    if (z > kZmax) {
      std::printf("SKIP %s: needs Z = %d, above Z_MAX %d of this build\n", name, z, kZmax);
      too_large++;
      continue;
    }
    if (stop_first && tally.failed > 0) {
      not_run++;
      continue;
    }
    run();
  }
  if (not_run > 0) std::printf("framer: stopped at the first failure, %d cases not run\n", not_run);
  std::printf("framer: %ld cycles simulated\n", bench.cycles());
  if (too_large > 0) std::printf("framer: %d cases need a larger Z_MAX and are left to the full-size build\n", too_large);
  std::printf("framer: %d passed, %d failed, %d not run\n", tally.passed, tally.failed, not_run);
  return tally.failed == 0 ? 0 : 1;
}
