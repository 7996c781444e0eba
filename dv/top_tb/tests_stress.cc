// Stress tests

#include <algorithm>
#include <cstdlib>
#include <cstdio>
#include <functional>
#include <initializer_list>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

using Profiles = std::vector<const czf::Profile*>;

uint64_t below(czf::Rng& rng, uint64_t limit) { return limit ? rng.next() % limit : 0; }

// Random backpressure

struct Pressure {
  bool on = false;
  bool transmit = false;
  long next_change = 0;
  int holds = 0;
};

void calm(Bench& b) {
  b.pay.stall = 0.0;
  b.pay.hold = false;
  b.txc.stall = 0.0;
  b.txc.hold = false;
  b.llr.gap = 0.0;
  b.llr.pace_period = 0;
  b.llr.pace_active = 0;
  b.txp.gap = 0.0;
}

void shape(Bench& b, Pressure& pressure) {
  if (!pressure.on || b.cycle < pressure.next_change) return;
  czf::Rng& rng = b.rng;
  calm(b);

  // Pick a payload sink mode, long holds included
  switch (below(rng, 6)) {
    case 0:
      break;
    case 1:
      b.pay.stall = 0.2;
      break;
    case 2:
      b.pay.stall = 0.6;
      break;
    case 3:
      b.pay.stall = 0.95;
      break;
    case 4:
      b.pay.hold = true;
      ++pressure.holds;
      break;
    default:
      b.pay.stall = 0.05;
  }

  // Pick an input pattern: steady, gaps or bursts
  switch (below(rng, 4)) {
    case 0:
      break;
    case 1:
      b.llr.gap = 0.3;
      break;
    case 2:
      b.llr.gap = 0.8;
      break;
    default:
      b.llr.pace_period = 16 + static_cast<long>(below(rng, 200));
      b.llr.pace_active = 1 + static_cast<long>(below(rng, static_cast<uint64_t>(b.llr.pace_period)));
  }

  // Pick a coded line sink and a payload source
  if (pressure.transmit) {
    switch (below(rng, 5)) {
      case 0:
        break;
      case 1:
        b.txc.stall = 0.3;
        break;
      case 2:
        b.txc.stall = 0.8;
        break;
      case 3:
        b.txc.hold = true;
        ++pressure.holds;
        break;
      default:
        b.txc.stall = 0.05;
    }
    b.txp.gap = below(rng, 3) == 0 ? 0.5 : 0.05 * static_cast<double>(below(rng, 2));
  }
  bool held = b.pay.hold || b.txc.hold;
  pressure.next_change = b.cycle + (held ? 100 + static_cast<long>(below(rng, 2500)) : 50 + static_cast<long>(below(rng, 1500)));
}

void release(Bench& b, Pressure& pressure) {
  pressure.on = false;
  calm(b);
}

bool run_until(Bench& b, Pressure& pressure, const std::function<bool()>& done, long limit,
               const std::function<void()>& during = nullptr) {
  long end = b.cycle + limit;
  while (!done()) {
    if (b.cycle >= end) return false;
    shape(b, pressure);
    if (during) during();
    b.tick();
  }
  return true;
}

void run_for(Bench& b, Pressure& pressure, long cycles) {
  long end = b.cycle + cycles;
  run_until(b, pressure, [&] { return b.cycle >= end; }, cycles + 1);
}

// Wait until no packet has left for a while
void wait_quiet(Bench& b, long quiet, long limit, const std::string& label) {
  long end = b.cycle + limit;
  size_t count = b.pay.packets.size();
  int beats = b.pay.current.beats;
  long last_change = b.cycle;
  while (b.cycle - last_change < quiet) {
    b.require(b.cycle < end, label + ": payload output never went quiet (" + b.describe() + ")");
    b.tick();
    if (b.pay.packets.size() != count || b.pay.current.beats != beats) {
      count = b.pay.packets.size();
      beats = b.pay.current.beats;
      last_change = b.cycle;
    }
  }
}

void stop_input(Bench& b) {
  b.llr.on = false;
  b.llr.queue.clear();
  b.require(b.wait_for([&] { return !b.llr.valid; }, 200000), "LLR beat never taken");
}

// Random profiles and framer settings

czf::Profile random_profile(czf::Rng& rng, int min_k, long min_n, long max_n) {
  for (int tries = 0; tries < 4000; ++tries) {
    int z = 16 + static_cast<int>(below(rng, kZMax - 15));
    int mb = below(rng, 4) == 0 ? 4 + static_cast<int>(below(rng, 13)) : 4 + static_cast<int>(below(rng, 5));
    int nb = 2 * mb + static_cast<int>(below(rng, static_cast<uint64_t>(65 - 2 * mb)));
    int heaviest = below(rng, 4) == 0 ? 8 : 4;
    int column_weight = 1 + static_cast<int>(below(rng, static_cast<uint64_t>(std::min(heaviest, mb))));
    int iter_limit = 1 + static_cast<int>(below(rng, 16));
    if (static_cast<long>(z) * nb < min_n || static_cast<long>(z) * nb > max_n) continue;
    czf::Profile profile = make_profile(z, mb, nb, column_weight, rng, iter_limit);
    profile.offset = static_cast<int>(below(rng, 5));
    if (profile.k() <= min_k || czf::validate(profile) != czf::kValid) continue;
    return profile;
  }
  throw Failure("no random profile fits the limits");
}

czf::FramerSettings random_framer(czf::Rng& rng, int k_limit) {
  czf::FramerSettings framer = czf::default_framer_settings();
  for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  int longest = std::min(128, k_limit - 1);
  framer.aw_len = 32 + static_cast<int>(below(rng, static_cast<uint64_t>(longest - 31)));

  // Keep false hunt matches on random data rare, so the runs spend their time in lock
  framer.tolerance = static_cast<int>(below(rng, static_cast<uint64_t>(3 + (framer.aw_len - 32) / 8)));
  framer.presync = 1 + static_cast<int>(below(rng, 4));
  framer.loss = 1 + static_cast<int>(below(rng, 5));
  return framer;
}

std::string describe(const czf::Profile& profile) {
  char text[160];
  std::snprintf(text, sizeof text, "Z %d, mb %d, nb %d, n %d, iterations %d, offset %d", profile.z, profile.mb,
                profile.nb, profile.n(), profile.iter_limit, profile.offset);
  return text;
}

std::string describe(const czf::FramerSettings& framer) {
  char text[120];
  std::snprintf(text, sizeof text, "AW_LEN %d, TOLERANCE %d, PRESYNC %d, LOSS %d", framer.aw_len, framer.tolerance,
                framer.presync, framer.loss);
  return text;
}

void load(Bench& b, int slot, const czf::Profile& profile) {
  b.write_profile(slot, profile);
  int code = b.commit_profile(slot);
  b.require(code == czf::kValid, "profile " + std::to_string(slot) + " not valid in the RTL, code " + std::to_string(code));
}

// Receive line construction

enum class Piece { kAwgn, kNoiseless, kSmall, kMissedWord };

struct Line {
  Llrs llr;
  std::vector<long> starts;
};

void add_superframe(Line& line, const czf::Profile& profile, const czf::FramerSettings& framer, Piece piece,
                    double ebn0_db, czf::Rng& rng) {
  Bits payload(8L * profile.k() - framer.aw_len);
  for (auto& bit : payload) bit = static_cast<uint8_t>(rng.bit());
  Bits bits = czf::tx_superframe(profile, framer, payload);
  LineParams params;
  if (piece == Piece::kAwgn) {
    params.kind = LineParams::kAwgn;
    params.ebn0_db = ebn0_db;
  } else if (piece == Piece::kSmall) {
    params.kind = LineParams::kRandomSmall;
    params.magnitude = 1 + static_cast<int>(below(rng, 3));
  }
  Llrs llr = line_llrs(bits, params, static_cast<double>(profile.k()) / profile.n(), rng);

  // Keep the word readable on small LLRs, or turn every bit of it over for a miss
  if (piece == Piece::kSmall)
    for (int i = 0; i < framer.aw_len; ++i) llr[i] = framer.aw[i] ? -params.magnitude : params.magnitude;
  if (piece == Piece::kMissedWord)
    for (int i = 0; i < framer.aw_len; ++i) llr[i] = framer.aw[i] ? 9 : -9;
  line.starts.push_back(static_cast<long>(line.llr.size()));
  line.llr.insert(line.llr.end(), llr.begin(), llr.end());
}

// Give the word of the last superframe exactly the given number of sign errors
void set_word_errors(Line& line, const czf::FramerSettings& framer, int errors, czf::Rng& rng) {
  long start = line.starts.back();
  for (int i = 0; i < framer.aw_len; ++i) {
    int magnitude = std::max(1, std::min(15, std::abs(line.llr[start + i])));
    line.llr[start + i] = framer.aw[i] ? -magnitude : magnitude;
  }
  for (int flipped = 0; flipped < errors;) {
    long at = start + static_cast<long>(below(rng, static_cast<uint64_t>(framer.aw_len)));
    if ((line.llr[at] < 0) != (framer.aw[at - start] != 0)) continue;
    line.llr[at] = -line.llr[at];
    ++flipped;
  }
}

void add_junk(Line& line, long count, czf::Rng& rng) {
  Llrs junk = random_llrs(count, 1 + static_cast<int>(below(rng, 15)), rng);
  line.llr.insert(line.llr.end(), junk.begin(), junk.end());
}

Piece random_piece(czf::Rng& rng) {
  uint64_t draw = below(rng, 20);
  if (draw < 12) return Piece::kAwgn;
  if (draw < 15) return Piece::kSmall;
  if (draw < 17) return Piece::kNoiseless;
  return Piece::kMissedWord;
}

// Model expectations

// Line position of a delivered superframe, found from its LLRs past the pinned word
long locate_start(const Llrs& line, const czf::RxSuperframe& sf, int aw_len) {
  long base = sf.first_beat * kLine;
  size_t span = std::min<size_t>(sf.llr.size() - static_cast<size_t>(aw_len), 128);
  for (long o = 0; o < kLine; ++o) {
    long at = base + o;
    if (at + static_cast<long>(sf.llr.size()) > static_cast<long>(line.size())) break;
    bool same = true;
    for (size_t i = static_cast<size_t>(aw_len); i < aw_len + span && same; ++i)
      same = sf.llr[i] == std::max(line[at + static_cast<long>(i)], -15);
    if (same) return at;
  }
  return -1;
}

struct Switch {
  size_t beat;
  const czf::Profile* profile;
};

struct Want {
  std::vector<Expected> packets;
  std::vector<const czf::Profile*> profile_of;
  std::vector<int> aw_errors;
  size_t early = 0;
  long locks = 0;
  long losses = 0;
  czf::Stats stats;
  size_t optional_from = SIZE_MAX;
  size_t early_required = 0;
};

const czf::Profile* profile_by_length(const Profiles& profiles, size_t length) {
  const czf::Profile* found = nullptr;
  for (const czf::Profile* profile : profiles)
    if (8L * profile->n() == static_cast<long>(length)) found = profile;
  return found;
}

// Superframes whose word lies within the first sent beats, decoded by the model. The beats after
// them let the model finish the last of these superframes, which the RTL completes after a disable.
Want expect(Bench& b, const Profiles& profiles, const czf::FramerSettings& framer, const std::vector<Llrs>& beats,
            size_t sent, const std::vector<Switch>& switches = {}) {
  b.require(sent < beats.size(), "no beats after the sent part");
  czf::RxFramer model(*profiles.front(), framer);
  Llrs line;
  line.reserve(beats.size() * kLine);
  for (const Llrs& beat : beats) line.insert(line.end(), beat.begin(), beat.end());
  Want want;
  size_t next_switch = 0;
  long locks_before_last = 0;
  for (size_t i = 0; i < beats.size(); ++i) {
    while (next_switch < switches.size() && switches[next_switch].beat == i)
      model.switch_profile(*switches[next_switch++].profile);
    if (i + 1 == sent) locks_before_last = model.lock_count();
    if (i == sent) {
      want.locks = model.lock_count();
      want.losses = model.loss_count();
    }
    model.push_beat(beats[i]);
  }
  const long sent_bits = static_cast<long>(sent) * kLine;
  int index = 0;
  for (const czf::RxSuperframe& sf : model.delivered()) {
    const czf::Profile* profile = profile_by_length(profiles, sf.llr.size());
    b.require(profile != nullptr, "model delivered a superframe of no known length");
    long start = locate_start(line, sf, framer.aw_len);
    b.require(start >= 0, "delivered superframe not found on the line");
    if (start + framer.aw_len > sent_bits) break;

    // In presync the framer may wait for the beat after the last one sent before it checks a word
    // there, so a lock decided in the last beat may come too late for the disable
    bool optional = want.locks > locks_before_last && start + framer.aw_len > sent_bits - kLine;
    if (optional && want.optional_from == SIZE_MAX) want.optional_from = want.packets.size();
    expect_superframe(*profile, framer.aw_len, sf.llr, index++, want.packets, want.stats);
    ++want.stats.superframes;
    want.stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
    want.aw_errors.push_back(sf.aw_errors);
    for (int c = 0; c < 8; ++c) {
      want.profile_of.push_back(profile);
      if (start + static_cast<long>(c + 1) * profile->n() <= sent_bits) {
        ++want.early;
        want.early_required += !optional;
      }
    }
  }
  want.stats.lock_losses = static_cast<uint64_t>(want.losses);
  return want;
}

RegStats codeword_stats(const Want& want, size_t first, size_t count) {
  czf::Stats stats;
  for (size_t i = first; i < first + count && i < want.packets.size(); ++i) {
    const Expected& e = want.packets[i];
    czf::DecodeResult result;
    result.iterations = e.iterations;
    result.uncorrectable = e.uncorrectable;
    result.corrected = e.corrected;
    stats.add_codeword(*want.profile_of[i], result);
  }
  return reg_stats_of(stats);
}

// Drop the superframes of a lock that the framer could not decide before the disable
void drop_optional(Want& want) {
  size_t keep = want.optional_from;
  want.packets.resize(keep);
  want.profile_of.resize(keep);
  want.aw_errors.resize(keep / 8);
  --want.locks;
  czf::Stats stats;
  for (size_t i = 0; i < keep; ++i) {
    czf::DecodeResult result;
    result.iterations = want.packets[i].iterations;
    result.uncorrectable = want.packets[i].uncorrectable;
    result.corrected = want.packets[i].corrected;
    stats.add_codeword(*want.profile_of[i], result);
  }
  stats.superframes = want.aw_errors.size();
  for (int errors : want.aw_errors) stats.aw_errors += static_cast<uint64_t>(errors);
  stats.lock_losses = static_cast<uint64_t>(want.losses);
  want.stats = stats;
  want.early = want.early_required;
  want.optional_from = SIZE_MAX;
}

void check_irq(Bench& b, const Want& want, const std::string& label) {
  bool uncorrectable = false;
  for (const Expected& e : want.packets) uncorrectable = uncorrectable || e.uncorrectable;
  uint32_t status = b.read(kRegIrqStatus);
  b.check(((status & kIrqLockGained) != 0) == (want.locks > 0),
          label + ": LOCK_GAINED " + std::to_string((status & kIrqLockGained) != 0) + " after " +
              std::to_string(want.locks) + " locks in the model");
  b.check(((status & kIrqLockLost) != 0) == (want.losses > 0),
          label + ": LOCK_LOST " + std::to_string((status & kIrqLockLost) != 0) + " after " +
              std::to_string(want.losses) + " losses in the model");
  b.check(((status & kIrqUncorrectable) != 0) == uncorrectable,
          label + ": UNCORRECTABLE " + std::to_string((status & kIrqUncorrectable) != 0) + ", model " +
              std::to_string(uncorrectable));
}

// Receive round: send the first beats and check what must come out without more input, then
// clear RX_ENABLE, let the rest of the line in and check the whole superframes delivered

Want receive_round(Bench& b, Pressure& pressure, const Profiles& profiles, const czf::FramerSettings& framer,
                   const std::vector<Llrs>& beats, size_t sent, uint32_t ctrl, const std::string& label,
                   const std::vector<Switch>& switches = {}, const std::function<void()>& during = nullptr,
                   bool check_stats = true, const std::function<void()>& reconfigure = nullptr) {
  Want want = expect(b, profiles, framer, beats, sent, switches);
  std::printf("  %s: %zu beats sent, %zu codewords due at once, %zu in all, %ld locks, %ld losses\n", label.c_str(),
              sent, want.early, want.packets.size(), want.locks, want.losses);

  // Send the first part under backpressure
  size_t already = std::min(b.llr.taken.size(), sent);
  b.llr.queue.assign(beats.begin() + static_cast<long>(already), beats.begin() + static_cast<long>(sent));
  b.llr.on = true;
  long budget = 20000 + 60L * static_cast<long>(sent) + 600L * static_cast<long>(want.packets.size());
  pressure.on = true;
  b.require(run_until(b, pressure, [&] { return b.llr.queue.empty() && !b.llr.valid; }, budget, during),
            label + ": input not taken (" + b.describe() + ")");
  run_until(b, pressure, [&] { return b.pay.packets.size() >= want.early_required; }, budget);
  release(b, pressure);
  wait_quiet(b, 3000, budget, label);
  size_t released = b.pay.packets.size();
  b.check(released == want.early || released == want.early_required,
          label + ": " + std::to_string(released) + " packets released before more input, expected " +
              std::to_string(want.early));
  std::vector<Expected> early(want.packets.begin(),
                              want.packets.begin() + static_cast<long>(std::min(released, want.early)));
  compare_packets(b, early, b.pay.packets, label + " before more input");

  // Stop the side and complete the superframe in delivery
  b.write(kRegCtrl, ctrl & ~2u);
  b.llr.queue.assign(beats.begin() + static_cast<long>(sent), beats.end());
  b.llr.on = true;
  b.wait_status(kStRxIdle, kStRxIdle, 100000 + 40L * static_cast<long>(beats.size()), label + ": RX_IDLE");
  stop_input(b);

  // Change the settings while the last codewords wait in the block. The output is held only from
  // here, because a held output stalls the framer before it can finish the superframe.
  if (reconfigure) {
    b.pay.hold = true;
    reconfigure();
    b.run(static_cast<long>(below(b.rng, 3000)));
    b.pay.hold = false;
  }
  wait_quiet(b, 3000, budget, label);
  if (want.optional_from != SIZE_MAX && b.pay.packets.size() == want.optional_from) {
    std::printf("  %s: the lock decided in the last beat sent came after the disable\n", label.c_str());
    drop_optional(want);
  }
  compare_packets(b, want.packets, b.pay.packets, label);
  if (check_stats) {
    b.compare_stats(reg_stats_of(want.stats), b.read_stats(), label);
    check_irq(b, want, label);
  }
  return want;
}

// Beats of a line, with a random cut that leaves the last whole superframes and part of the
// next one in the sent part
size_t cut_point(Bench& b, const Line& line, int whole_after) {
  long last = line.starts[line.starts.size() - static_cast<size_t>(whole_after)];
  long length = line.starts.back() - line.starts[line.starts.size() - 2];
  long at = last + static_cast<long>(below(b.rng, static_cast<uint64_t>(length)));
  return static_cast<size_t>(std::max(1L, at / kLine));
}

// Superframes of random kinds with junk in between, then clean ones to end in lock
Line stress_line(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer) {
  Line line;
  double ebn0 = 1.0 + 5.0 * b.data_rng.uniform();
  add_junk(line, static_cast<long>(below(b.data_rng, 3 * kLine)), b.data_rng);
  long sf_beats = 8L * profile.n() / kLine;
  int superframes = static_cast<int>(std::max(6L, std::min(20L, 300 / std::max(1L, sf_beats))));
  for (int s = 0; s < superframes; ++s) {
    if (below(b.data_rng, 12) == 0) add_junk(line, 1 + static_cast<long>(below(b.data_rng, 4 * kLine)), b.data_rng);

    // Now and then enough missed words in a row to lose lock
    if (below(b.data_rng, 10) == 0)
      for (int miss = 0; miss < framer.loss; ++miss)
        add_superframe(line, profile, framer, Piece::kMissedWord, ebn0, b.data_rng);
    Piece piece = random_piece(b.data_rng);
    add_superframe(line, profile, framer, piece, ebn0, b.data_rng);
    if (piece == Piece::kAwgn)
      set_word_errors(line, framer, static_cast<int>(below(b.data_rng, static_cast<uint64_t>(framer.tolerance + 2))),
                      b.data_rng);
  }
  for (int s = 0; s < framer.presync + 6; ++s) add_superframe(line, profile, framer, Piece::kNoiseless, 0, b.data_rng);
  return line;
}

// Receive side against random profiles, framer settings, noise and backpressure

void rx_profiles(Bench& b, long min_n, long max_n) {
  b.reset_and_wait_ready();
  Pressure pressure;
  const czf::Profile* active = nullptr;
  std::vector<czf::Profile> keep(4);
  int slot = static_cast<int>(below(b.rng, 4));
  for (int round = 0; round < 4; ++round) {
    std::string label = "round " + std::to_string(round);
    czf::Profile profile = random_profile(b.data_rng, 40, min_n, max_n);
    int k_limit = profile.k();
    if (active) k_limit = std::min(k_limit, active->k());
    czf::FramerSettings framer = random_framer(b.data_rng, k_limit);
    std::printf("  %s: profile %d: %s, %s\n", label.c_str(), slot, describe(profile).c_str(), describe(framer).c_str());

    // Framer settings first, they must fit the profile still active
    b.write_framer(framer);
    keep[slot] = profile;
    load(b, slot, keep[slot]);
    b.select(false, slot);
    active = &keep[slot];

    Line line = stress_line(b, profile, framer);
    std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);
    size_t sent = cut_point(b, line, 3);

    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.clear_records();
    b.write(kRegCtrl, 2);
    receive_round(b, pressure, {active}, framer, beats, sent, 2, label);
    slot = (slot + 1 + static_cast<int>(below(b.rng, 3))) % 4;
  }
  std::printf("  %d long holds\n", pressure.holds);
}

// New framer settings and a receive switch while the last codewords of a round are held at the output

void rx_reconfigure_held_output(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  std::vector<czf::Profile> keep(4);
  int slot = static_cast<int>(below(b.rng, 4));
  keep[slot] = random_profile(b.data_rng, 40, 128, 2048);
  czf::FramerSettings framer = random_framer(b.data_rng, keep[slot].k());
  b.write_framer(framer);
  load(b, slot, keep[slot]);
  b.select(false, slot);
  for (int round = 0; round < 4; ++round) {
    std::string label = "round " + std::to_string(round);
    const czf::Profile& profile = keep[slot];
    std::printf("  %s: profile %d: %s, %s\n", label.c_str(), slot, describe(profile).c_str(), describe(framer).c_str());
    Line line = stress_line(b, profile, framer);
    std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);
    size_t sent = cut_point(b, line, 3);

    // The next round's profile and framer settings, written while the output is held
    int next_slot = (slot + 1 + static_cast<int>(below(b.rng, 3))) % 4;
    czf::FramerSettings next_framer = framer;
    auto reconfigure = [&] {
      keep[next_slot] = random_profile(b.data_rng, 40, 128, 2048);
      next_framer = random_framer(b.data_rng, std::min(keep[next_slot].k(), profile.k()));
      uint32_t status = b.read(kRegStatus);
      std::printf("  %s: output held with %zu packets out, STATUS %s\n", label.c_str(), b.pay.packets.size(),
                  hex(status).c_str());
      b.write_framer(next_framer);
      load(b, next_slot, keep[next_slot]);
      b.write(kRegRxSelect, static_cast<uint32_t>(next_slot));
    };
    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.clear_records();
    b.write(kRegCtrl, 2);
    receive_round(b, pressure, {&profile}, framer, beats, sent, 2, label, {}, nullptr, true,
                  round < 3 ? std::function<void()>(reconfigure) : nullptr);
    if (round < 3) {
      b.wait_status(kStRxSwitchPending, 0, 100000, label + ": receive switch");
      b.check(rx_active_of(b.read(kRegStatus)) == next_slot, label + ": RX_ACTIVE after the switch");
      slot = next_slot;
      framer = next_framer;
    }
  }
  std::printf("  %d long holds\n", pressure.holds);
}

// Transmit to receive through the line model, with a new profile and framer settings each round

void loopback(Bench& b, long min_n, long max_n, bool early_enable = false) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = true;
  std::vector<czf::Profile> keep(4);
  const czf::Profile* active = nullptr;
  int slot = static_cast<int>(below(b.rng, 4));
  long payload_start = 0;
  b.clear_records();
  for (int round = 0; round < 3; ++round) {
    std::string label = "round " + std::to_string(round);
    czf::Profile profile = random_profile(b.data_rng, 40, min_n, max_n);
    int k_limit = profile.k();
    if (active) k_limit = std::min(k_limit, active->k());
    czf::FramerSettings framer = random_framer(b.data_rng, k_limit);
    framer.tolerance = std::max(framer.tolerance, framer.aw_len / 10);
    LineParams params;
    params.kind = LineParams::kAwgn;
    params.ebn0_db = 3.0 + 4.0 * b.data_rng.uniform();
    std::printf("  %s: profile %d: %s, %s, %.2f dB\n", label.c_str(), slot, describe(profile).c_str(),
                describe(framer).c_str(), params.ebn0_db);
    b.write_framer(framer);
    keep[slot] = profile;
    load(b, slot, keep[slot]);
    if (!early_enable) {
      b.select(true, slot);
      b.select(false, slot);
    }
    active = &keep[slot];

    // Feed the coded line back after a random lead, up to a cut in one of the last superframes.
    // The payload and line records run on over the rounds, because a stopped transmit side keeps
    // the whole payload beats it took and did not use.
    const long sf_bits = 8L * profile.n();
    const int superframes = static_cast<int>(std::max(5L, std::min(12L, 200L * kLine / sf_bits)));
    const long line_start = static_cast<long>(b.txc.line.size());
    b.llr.taken.clear();
    b.llr.cycles.clear();
    b.pay.packets.clear();
    b.pay.current = Packet();
    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.loop.params = params;
    b.loop.rate = static_cast<double>(profile.k()) / profile.n();
    b.loop.used = static_cast<size_t>(line_start);
    b.loop.pending = random_llrs(static_cast<long>(below(b.rng, 2 * kLine)), 9, b.data_rng);
    const long lead = static_cast<long>(b.loop.pending.size());
    long cut = lead + (superframes - 2) * sf_bits + static_cast<long>(below(b.rng, static_cast<uint64_t>(2 * sf_bits)));
    const size_t sent = static_cast<size_t>(cut / kLine);
    b.loop.limit = line_start + static_cast<long>(sent) * kLine - lead;
    b.loop.on = true;
    if (early_enable) {
      // Enable both sides while their switches are pending, and hold the input until the
      // receive side has started
      b.write(kRegTxSelect, static_cast<uint32_t>(slot));
      b.write(kRegRxSelect, static_cast<uint32_t>(slot));
      uint32_t status = b.read(kRegStatus);
      b.write(kRegCtrl, 3);
      std::printf("  %s: enabled with STATUS %s\n", label.c_str(), hex(status).c_str());
    } else {
      b.write(kRegCtrl, 3);
    }
    b.txp.limit = -1;
    b.txp.on = true;
    b.llr.on = !early_enable;
    pressure.on = true;
    long budget = 60000 + 60L * superframes * sf_bits / kLine;
    if (early_enable) {
      long end = b.cycle + 100000;
      while (b.read(kRegStatus) & kStRxSwitchPending) {
        b.require(b.cycle < end, label + ": receive switch never completed");
        run_for(b, pressure, 20);
      }
      b.llr.on = true;
    }
    b.require(run_until(b, pressure,
                        [&] {
                          return b.loop.used >= static_cast<size_t>(b.loop.limit) && b.llr.queue.empty() &&
                                 !b.llr.valid && b.txc.line.size() >= b.loop.used + 3 * static_cast<size_t>(sf_bits);
                        },
                        budget),
              label + ": line not fed back (" + b.describe() + ")");
    b.loop.on = false;

    // Continue the line through the same channel for the model and for the completing beats
    std::vector<Llrs> beats = b.llr.taken;
    Bits tail(b.txc.line.begin() + static_cast<long>(b.loop.used), b.txc.line.end());
    Llrs rest = line_llrs(tail, params, b.loop.rate, b.data_rng);
    for (size_t at = 0; at + kLine <= rest.size(); at += kLine)
      beats.emplace_back(rest.begin() + static_cast<long>(at), rest.begin() + static_cast<long>(at + kLine));

    // Stop the transmit side at its next boundary with payload still offered
    release(b, pressure);
    b.write(kRegCtrl, 2);
    b.wait_status(kStTxIdle, kStTxIdle, 200000, label + ": TX_IDLE");
    b.txp.on = false;
    b.run(200);
    b.check(!b.txc.marks.empty() && std::find(b.txc.marks.begin(), b.txc.marks.end(), line_start) != b.txc.marks.end(),
            label + ": no superframe starts at line bit " + std::to_string(line_start));
    TxCheck tx = check_tx_line(b, {active}, framer, b.txp.taken, payload_start, b.txc.line, b.txc.marks, line_start,
                               static_cast<long>(b.txc.line.size()), label + " tx");
    payload_start = (payload_start + tx.payload_used + kLine - 1) / kLine * kLine;
    long end_bit = b.txc.marks.empty() ? 0 : b.txc.marks.back() + sf_bits;
    b.check(static_cast<long>(b.txc.line.size()) == (end_bit + kLine - 1) / kLine * kLine,
            label + ": line stopped at bit " + std::to_string(b.txc.line.size()) + ", last superframe ends at " +
                std::to_string(end_bit));
    std::printf("  %s: %d superframes on the line\n", label.c_str(), tx.superframes);

    // Receive side, every sent beat already taken
    receive_round(b, pressure, {active}, framer, beats, sent, 2, label);
    slot = (slot + 1 + static_cast<int>(below(b.rng, 3))) % 4;
  }
  std::printf("  %d long holds\n", pressure.holds);
}

void rx_profiles_backpressure(Bench& b, const Options&) { rx_profiles(b, 128, 2048); }
void rx_short_codewords(Bench& b, const Options&) { rx_profiles(b, 128, 512); }
void loopback_profiles(Bench& b, const Options&) { loopback(b, 256, 2048); }
void loopback_short_codewords(Bench& b, const Options&) { loopback(b, 128, 320); }
void loopback_enable_pending(Bench& b, const Options&) { loopback(b, 256, 2048, true); }

// Transmit line runs: each run starts at a new line beat after an enable
struct TxSuperframe {
  long start = 0;
  int profile = -1;
  long payload = 0;
};

struct TxLine {
  std::vector<TxSuperframe> superframes;
  std::vector<long> restarts;
};

// Check every superframe on the line against the model. A superframe followed by zero bits up to
// the next beat and a new superframe there ends a run, and the next run takes its payload from the
// beat after the last one used. A run that ends exactly at a beat boundary shows no gap, so the
// restarts the test made are passed in.
TxLine check_tx_runs(Bench& b, const std::vector<czf::Profile>& profiles, const czf::FramerSettings& framer,
                     const std::string& label, const std::vector<long>& known_restarts = {}) {
  TxLine out;
  const Bits& line = b.txc.line;
  const Bits& payload = b.txp.taken;
  const std::vector<long>& marks = b.txc.marks;
  const long line_end = static_cast<long>(line.size());
  b.check(!marks.empty() && marks.front() == 0, label + ": the line does not start with a superframe");
  long payload_at = 0;
  for (size_t i = 0; i < marks.size(); ++i) {
    // Candidates: a profile whose superframe spans the gap to the next mark, or one that ends a run
    // there after zero bits up to a beat boundary, or for the last mark any profile that fits
    std::vector<std::pair<int, bool>> candidates;
    bool last = i + 1 == marks.size();
    if (!last) {
      long gap = marks[i + 1] - marks[i];
      bool known = std::find(known_restarts.begin(), known_restarts.end(), marks[i + 1]) != known_restarts.end();
      for (size_t p = 0; p < profiles.size(); ++p)
        if (8L * profiles[p].n() == gap) candidates.push_back({static_cast<int>(p), known});
      if (marks[i + 1] % kLine == 0)
        for (size_t p = 0; p < profiles.size(); ++p)
          if (8L * profiles[p].n() != gap &&
              (marks[i] + 8L * profiles[p].n() + kLine - 1) / kLine * kLine == marks[i + 1])
            candidates.push_back({static_cast<int>(p), true});
      if (candidates.empty()) {
        b.check(false, label + ": superframe at line bit " + std::to_string(marks[i]) + " is " +
                           std::to_string(gap) + " bits long, which fits no profile");
        return out;
      }
    } else {
      for (size_t p = 0; p < profiles.size(); ++p)
        if (marks[i] + 8L * profiles[p].n() <= line_end) candidates.push_back({static_cast<int>(p), false});
      if (candidates.empty()) break;
    }

    // Take the candidate the line matches best. A run that ended exactly at a beat boundary leaves no
    // gap, so a superframe there may also start a new run with the payload of the next beat.
    int which = -1;
    bool ends_run = false;
    bool restarted = false;
    long best = -1;
    long aligned = (payload_at + kLine - 1) / kLine * kLine;
    bool may_restart = !out.superframes.empty() && marks[i] % kLine == 0 && aligned != payload_at;
    for (int restart = 0; restart <= (may_restart ? 1 : 0); ++restart)
      for (const auto& candidate : candidates) {
        long from = restart ? aligned : payload_at;
        long need = 8L * profiles[candidate.first].k() - framer.aw_len;
        if (from + need > static_cast<long>(payload.size())) continue;
        Bits chunk(payload.begin() + from, payload.begin() + from + need);
        Bits want = czf::tx_superframe(profiles[candidate.first], framer, chunk);
        long wrong = 0;
        for (size_t bit = 0; bit < want.size(); ++bit) wrong += want[bit] != line[marks[i] + static_cast<long>(bit)];
        if (best < 0 || wrong < best) {
          best = wrong;
          which = candidate.first;
          ends_run = candidate.second;
          restarted = restart != 0;
        }
      }
    if (which < 0) {
      b.check(last, label + ": superframe at line bit " + std::to_string(marks[i]) + " needs payload not taken");
      break;
    }
    if (restarted) {
      out.restarts.push_back(marks[i]);
      payload_at = aligned;
    }
    const czf::Profile& profile = profiles[which];
    long need = 8L * profile.k() - framer.aw_len;
    Bits chunk(payload.begin() + payload_at, payload.begin() + payload_at + need);
    Bits want = czf::tx_superframe(profile, framer, chunk);
    long wrong = 0;
    long first_wrong = -1;
    for (size_t bit = 0; bit < want.size(); ++bit)
      if (want[bit] != line[marks[i] + static_cast<long>(bit)]) {
        if (first_wrong < 0) first_wrong = static_cast<long>(bit);
        ++wrong;
      }
    b.check(wrong == 0, label + ": superframe at line bit " + std::to_string(marks[i]) + " (profile " +
                            std::to_string(which) + ") has " + std::to_string(wrong) + " wrong bits, first at " +
                            std::to_string(first_wrong));
    out.superframes.push_back({marks[i], which, payload_at});
    payload_at += need;

    // Line bits after the last superframe of a run are zero
    long end = marks[i] + static_cast<long>(want.size());
    long stop = ends_run ? marks[i + 1] : (i + 1 == marks.size() ? (end + kLine - 1) / kLine * kLine : end);
    for (long bit = end; bit < stop && bit < line_end; ++bit)
      if (line[bit]) {
        b.check(false, label + ": nonzero line bit " + std::to_string(bit) + " after the superframe that ends a run");
        break;
      }
    if (ends_run) {
      out.restarts.push_back(marks[i + 1]);
      payload_at = (payload_at + kLine - 1) / kLine * kLine;
    }
  }
  return out;
}

// Transmit switch requests with the line position before the select write and the payload taken
// once it completed
struct TxRequest {
  long line_bits;
  long payload_bits;
  int from;
  int to;
  bool stopped;
};

// Each switch of a running side lands at a boundary no earlier than the line position at its
// request, and no later than the end of the superframe that holds the payload bit four beats
// past the payload taken at it. The four beats allow for the cycles the request takes to reach the
// transmit unit, because a superframe of a short profile passes in a few cycles.
void check_tx_switches(Bench& b, const std::vector<czf::Profile>& profiles, const czf::FramerSettings& framer,
                       const std::vector<TxSuperframe>& found, const std::vector<TxRequest>& requests) {
  for (const TxRequest& request : requests) {
    if (request.stopped || request.from == request.to) continue;
    long change = -1;
    for (size_t i = 1; i < found.size() && change < 0; ++i)
      if (found[i].start >= request.line_bits && found[i].profile == request.to && found[i - 1].profile == request.from)
        change = found[i].start;
    long latest = -1;
    for (size_t i = 0; i + 1 < found.size(); ++i) {
      long need = 8L * profiles[found[i].profile].k() - framer.aw_len;
      long due = request.payload_bits + 4 * kLine;
      if (found[i].payload <= due && due < found[i].payload + need) latest = found[i + 1].start;
    }
    std::string what = "switch from profile " + std::to_string(request.from) + " to " + std::to_string(request.to) +
                       " requested at line bit " + std::to_string(request.line_bits) + " with " +
                       std::to_string(request.payload_bits) + " payload bits taken";
    b.check(change >= 0, what + ": not seen on the line");
    if (change >= 0 && latest >= 0)
      b.check(change <= latest, what + ": new profile starts at line bit " + std::to_string(change) +
                                    ", the boundary was due by line bit " + std::to_string(latest));
  }
}

// Cycles after a payload transfer in which a clear or a set may count either way at the boundary
// that the transfer decides
constexpr long kDecisionWindow = 0;

// Clear of TX_ENABLE followed by a set, with the cycles at which the two writes completed
struct TxCancel {
  long clear_done = 0;
  long set_done = 0;
};

// Write a register and return the cycle whose edge completed the access phase, in the numbering
// of the stream records
long write_done(Bench& b, uint16_t addr, uint32_t data) {
  b.write(addr, data);
  return b.cycle - 1;
}

long round_up(long bits) { return (bits + kLine - 1) / kLine * kLine; }

// Clear TX_ENABLE and set it again 0 to 8 cycles later
TxCancel cancel_stop(Bench& b, Pressure& pressure) {
  TxCancel cancel;
  cancel.clear_done = write_done(b, kRegCtrl, 0);
  run_for(b, pressure, static_cast<long>(below(b.rng, 9)));
  cancel.set_done = write_done(b, kRegCtrl, 1);
  return cancel;
}

// Run until no line beat has left for a while, with the sinks ready
void wait_line_quiet(Bench& b, long quiet, long limit) {
  long end = b.cycle + limit;
  size_t length = b.txc.line.size();
  long since = b.cycle;
  while (b.cycle - since < quiet) {
    b.require(b.cycle < end, "transmit line never went quiet (" + b.describe() + ")");
    b.tick();
    if (b.txc.line.size() != length) {
      length = b.txc.line.size();
      since = b.cycle;
    }
  }
}

// Starve the side of payload, then hand it one payload beat at a time. Each beat is either handed
// over and followed by a cancel while the side waits for the next, or handed over between the clear
// and the set, so that some cancel lands in every piece of a superframe and some spans the transfer
// of a superframe's last payload bit.
void cancel_walk(Bench& b, Pressure& pressure, long beats, std::vector<TxCancel>& cancels) {
  release(b, pressure);
  b.txp.limit = b.txp.offered;
  wait_line_quiet(b, 40, 400000);
  auto taken = [&] { return !b.txp.valid && b.txp.offered == b.txp.limit; };
  for (long beat = 0; beat < beats; ++beat) {
    if (below(b.rng, 2) == 0) {
      b.txp.limit = b.txp.offered + 1;
      b.require(b.wait_for(taken, 400000), "payload beat never taken during the cancel walk");
      wait_line_quiet(b, 40, 400000);
      cancels.push_back(cancel_stop(b, pressure));
    } else {
      // Hand the beat over inside the cancel, which a stopping side may hold back until the set
      TxCancel cancel;
      cancel.clear_done = write_done(b, kRegCtrl, 0);
      b.txp.limit = b.txp.offered + 1;
      b.wait_for(taken, 40);
      b.run(static_cast<long>(below(b.rng, 9)));
      cancel.set_done = write_done(b, kRegCtrl, 1);
      cancels.push_back(cancel);
      b.require(b.wait_for(taken, 400000), "payload beat never taken during the cancel walk");
      wait_line_quiet(b, 40, 400000);
    }
    b.run(static_cast<long>(below(b.rng, 30)));
  }
  b.txp.limit = -1;
  pressure.on = true;
}

// Transmit superframe boundary as the payload transfers decide it
struct TxBoundary {
  int profile = 0;
  long line_bit = 0;
  long last_bit = 0;
  long end = 0;
  long last_taken = 0;
  long first_taken = 0;
  bool restart = false;
  bool visible = false;
};

// A clear acts at a boundary when it completes no later than the transfer of the next
// superframe's first payload bit, and a set cancels that stop when it completes no later than the
// transfer of the last payload bit before the boundary. A cancel may stop the side only where both
// allow it, and must stop where both hold outside the decision window and the clear came after the
// boundary before. A stop restarts at bit 0 of the next line beat with the next payload beat. A
// stop where the line and the payload both end on a beat boundary leaves no trace and is not
// required.
void check_tx_cancels(Bench& b, const std::vector<czf::Profile>& profiles, const czf::FramerSettings& framer,
                        const TxLine& checked, const std::vector<long>& runs, const std::vector<TxCancel>& cancels) {
  const std::vector<TxSuperframe>& found = checked.superframes;
  const std::vector<long>& taken_at = b.txp.cycles;
  const long never = -1;
  auto transfer_of = [&](long bit) {
    size_t beat = static_cast<size_t>(bit / kLine);
    return beat < taken_at.size() ? taken_at[beat] : never;
  };
  auto listed = [](const std::vector<long>& items, long item) {
    return std::find(items.begin(), items.end(), item) != items.end();
  };

  // Find each boundary's two deciding transfers
  std::vector<TxBoundary> boundaries;
  for (size_t i = 1; i < found.size(); ++i) {
    const czf::Profile& profile = profiles[found[i - 1].profile];
    TxBoundary boundary;
    boundary.profile = found[i - 1].profile;
    boundary.line_bit = found[i].start;
    boundary.last_bit = found[i - 1].payload + 8L * profile.k() - framer.aw_len - 1;
    boundary.end = found[i - 1].start + 8L * profile.n();
    boundary.last_taken = transfer_of(boundary.last_bit);
    boundary.first_taken = transfer_of(boundary.last_bit + 1);
    boundary.restart = listed(checked.restarts, found[i].start);
    boundary.visible = boundary.end % kLine != 0 || (boundary.last_bit + 1) % kLine != 0;
    boundaries.push_back(boundary);
  }
  auto describe_boundary = [&](const TxBoundary& boundary) {
    return "the boundary at line bit " + std::to_string(boundary.end) + " (profile " +
           std::to_string(boundary.profile) + ", last payload bit " +
           std::to_string(boundary.last_bit) + " taken in cycle " + std::to_string(boundary.last_taken) +
           ", next one in cycle " +
           (boundary.first_taken == never ? std::string("never") : std::to_string(boundary.first_taken)) + ")";
  };
  auto describe_cancel = [](const TxCancel& cancel) {
    return "cancel cleared in cycle " + std::to_string(cancel.clear_done) + " and set in cycle " +
           std::to_string(cancel.set_done);
  };

  // Check that every cancel set after a boundary it was clear for stopped there
  int required = 0;
  for (const TxCancel& cancel : cancels)
    for (size_t i = 1; i < boundaries.size(); ++i) {
      const TxBoundary& boundary = boundaries[i];
      const TxBoundary& before = boundaries[i - 1];
      if (!boundary.visible || before.restart || boundary.first_taken == never ||
          found[i - 1].profile != found[i].profile || found[i].profile != found[i + 1].profile)
        continue;
      if (cancel.clear_done < boundary.first_taken && cancel.set_done > boundary.last_taken + kDecisionWindow &&
          cancel.clear_done > before.first_taken + kDecisionWindow) {
        ++required;
        b.check(boundary.restart, describe_cancel(cancel) + " did not stop the side at " + describe_boundary(boundary));
      }
    }

  // Match every restart beyond the test's own to the first unused cancel that may have caused it
  std::vector<bool> used(cancels.size(), false);
  int excused = 0;
  for (size_t i = 0; i < boundaries.size(); ++i) {
    const TxBoundary& boundary = boundaries[i];
    if (!boundary.restart || listed(runs, boundary.line_bit)) continue;
    int match = -1;
    for (size_t c = 0; c < cancels.size() && match < 0; ++c)
      if (!used[c] && cancels[c].set_done > boundary.last_taken &&
          (boundary.first_taken == never || cancels[c].clear_done <= boundary.first_taken + kDecisionWindow))
        match = static_cast<int>(c);
    std::string where = describe_boundary(boundary) + ", new run at line bit " + std::to_string(boundary.line_bit);
    if (match < 0) {
      std::string nearest;
      long distance = -1;
      for (const TxCancel& cancel : cancels) {
        long gap = std::labs(cancel.clear_done - boundary.last_taken);
        if (distance < 0 || gap < distance) {
          distance = gap;
          nearest = ", nearest " + describe_cancel(cancel);
        }
      }
      b.check(false, "stop at " + where + ": no cancel was in force while the side can have been there" + nearest);
      continue;
    }
    used[match] = true;
    ++excused;
    std::printf("  %s stopped the side at %s\n", describe_cancel(cancels[match]).c_str(), where.c_str());

    // Check the restart itself
    b.check(boundary.line_bit == round_up(boundary.end), "stop at " + where + ": the new run is not at the next beat");
    long resumed = found[i + 1].payload;
    b.check(resumed == round_up(boundary.last_bit + 1),
            "stop at " + where + ": the new run takes payload from bit " + std::to_string(resumed) + ", not from bit " +
                std::to_string(round_up(boundary.last_bit + 1)));
  }
  std::printf("  %d cancels stopped the side where they may, %d of %zu had to stop where a stop shows on the line\n",
              excused, required, cancels.size());
}

// Transmit profile switches and enable toggles under backpressure and payload gaps

void tx_switches(Bench& b, int min_k, long min_n, long max_n) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = true;
  std::vector<czf::Profile> profiles;
  while (profiles.size() < 3) {
    czf::Profile candidate = random_profile(b.data_rng, min_k, min_n, max_n);
    bool distinct = true;
    for (const czf::Profile& other : profiles) distinct = distinct && other.n() != candidate.n();
    if (distinct) profiles.push_back(candidate);
  }
  int k_limit = 1 << 20;
  for (const czf::Profile& profile : profiles) k_limit = std::min(k_limit, profile.k());
  czf::FramerSettings framer = random_framer(b.data_rng, k_limit);
  std::printf("  %s\n", describe(framer).c_str());
  b.write_framer(framer);
  for (int p = 0; p < 3; ++p) {
    std::printf("  profile %d: %s\n", p, describe(profiles[p]).c_str());
    load(b, p, profiles[p]);
  }
  b.select(true, 0);
  int current = 0;

  // Switch requests, run starts and cancelled stops
  std::vector<TxRequest> requests;
  std::vector<long> runs = {0};
  std::vector<TxCancel> cancels;
  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegCtrl, 1);
  b.txp.on = true;
  pressure.on = true;
  bool running = true;
  int stops = 0;
  for (int step = 0; step < 12; ++step) {
    run_for(b, pressure, 300 + static_cast<long>(below(b.rng, 3000)));
    uint64_t action = step == 0 ? 0 : below(b.rng, 6);
    if (running && action == 0) {
      // Cancel a stop with payload flowing, then again at every payload beat of six superframes
      cancels.push_back(cancel_stop(b, pressure));
      long payload_beats = 6 * ((8L * profiles[current].k() - framer.aw_len) / kLine + 1);
      cancel_walk(b, pressure, payload_beats, cancels);
      continue;
    }
    if (running && action == 1) {
      // Stop, wait for the boundary, restart after a pause
      b.write(kRegCtrl, 0);
      long end = b.cycle + 400000;
      while (!(b.read(kRegStatus) & kStTxIdle)) {
        b.require(b.cycle < end, "TX_IDLE never rose after the enable was cleared");
        run_for(b, pressure, 40);
      }
      running = false;
      ++stops;
      run_for(b, pressure, 50 + static_cast<long>(below(b.rng, 500)));
      continue;
    }
    if (!running && action <= 2) {
      // Wait until the last line beat is out before the new run starts
      release(b, pressure);
      b.run(200);
      b.require(!b.txc.pending, "coded line beat still held before the restart");
      runs.push_back(static_cast<long>(b.txc.line.size()));
      b.write(kRegCtrl, 1);
      pressure.on = true;
      running = true;
      continue;
    }

    // Switch, now and then to the profile already active
    int to = below(b.rng, 5) == 0 ? current : (current + 1 + static_cast<int>(below(b.rng, 2))) % 3;
    TxRequest request{static_cast<long>(b.txc.line.size()), 0, current, to, !running};
    b.write(kRegTxSelect, static_cast<uint32_t>(to));
    request.payload_bits = static_cast<long>(b.txp.taken.size());
    long end = b.cycle + 400000;
    while (b.read(kRegStatus) & kStTxSwitchPending) {
      b.require(b.cycle < end, "transmit switch never completed");
      run_for(b, pressure, 40);
    }
    uint32_t status = b.read(kRegStatus);
    b.check(tx_active_of(status) == to, "TX_ACTIVE " + std::to_string(tx_active_of(status)) + " after a switch to " +
                                            std::to_string(to));
    b.check(b.read(kRegIrqStatus) & kIrqTxSwitchDone, "TX_SWITCH_DONE not set after a switch");
    b.write(kRegIrqStatus, kIrqTxSwitchDone);
    requests.push_back(request);
    current = to;

    // Let two superframes of the new profile out before the next action
    long target = static_cast<long>(b.txc.line.size()) + 2 * 8L * profiles[to].n() + 2 * kLine;
    if (running)
      b.require(run_until(b, pressure, [&] { return static_cast<long>(b.txc.line.size()) >= target; }, 400000),
                "line stopped after a switch (" + b.describe() + ")");
  }

  // Stop at a boundary with payload still offered
  release(b, pressure);
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 400000, "TX_IDLE at the end");
  b.txp.on = false;
  b.run(200);

  std::vector<long> restarts(runs.begin() + 1, runs.end());
  TxLine checked = check_tx_runs(b, profiles, framer, "switch", restarts);
  const std::vector<TxSuperframe>& found = checked.superframes;
  for (size_t r = 1; r < runs.size(); ++r)
    b.check(std::find(checked.restarts.begin(), checked.restarts.end(), runs[r]) != checked.restarts.end(),
            "no new run at line bit " + std::to_string(runs[r]) + " after a restart");

  check_tx_cancels(b, profiles, framer, checked, runs, cancels);
  std::printf("  %zu superframes in %zu runs, %zu switches, %d stops, %zu cancelled stops, %d long holds\n",
              found.size(), runs.size(), requests.size(), stops, cancels.size(), pressure.holds);

  check_tx_switches(b, profiles, framer, found, requests);
}

void tx_switch_backpressure(Bench& b, const Options&) { tx_switches(b, 140, 128, 2048); }
void tx_switch_short_codewords(Bench& b, const Options&) { tx_switches(b, 40, 128, 320); }

// One short profile on the transmit side under payload gaps and line stalls. The profile
// (Z 27, nb 10, n 270) is one a random run found wrong parity on.

czf::Profile z27_n270_profile() {
  czf::Profile profile;
  profile.z = 27;
  profile.mb = 4;
  profile.nb = 10;
  profile.iter_limit = 8;
  profile.offset = 1;
  const int order[4] = {1, 0, 3, 2};
  const std::vector<std::vector<czf::Entry>> rows = {
      {{0, 19}, {6, 7}, {2, 19}, {5, 18}, {4, 24}, {1, 12}, {7, 0}, {3, 21}},
      {{5, 14}, {4, 22}, {0, 8}, {3, 14}, {7, 0}, {2, 14}, {1, 6}, {8, 0}},
      {{3, 2}, {9, 0}, {4, 24}, {8, 0}, {6, 0}, {1, 7}, {2, 11}, {0, 3}, {5, 6}},
      {{0, 20}, {4, 10}, {9, 0}, {1, 2}, {5, 20}, {6, 7}, {3, 13}, {2, 21}},
  };
  for (int r = 0; r < 4; ++r) {
    profile.order[r] = order[r];
    profile.weight[r] = static_cast<int>(rows[r].size());
    for (size_t e = 0; e < rows[r].size(); ++e) profile.entry[r][e] = rows[r][e];
  }
  return profile;
}

void tx_z27_n270(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = true;
  std::vector<czf::Profile> profiles = {z27_n270_profile()};
  b.require(czf::validate(profiles[0]) == czf::kValid, "Z 27 profile invalid in the model");
  czf::FramerSettings framer = czf::default_framer_settings();
  load(b, 2, profiles[0]);
  b.select(true, 2);
  b.clear_records();
  b.write(kRegCtrl, 1);
  b.txp.on = true;
  pressure.on = true;
  run_for(b, pressure, 25000);
  release(b, pressure);
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 400000, "TX_IDLE");
  b.txp.on = false;
  b.run(200);
  TxLine line = check_tx_runs(b, profiles, framer, "Z 27");
  b.check(line.restarts.empty(), "transmit side restarted without a stop");
  std::printf("  %zu superframes checked, %d long holds\n", line.superframes.size(), pressure.holds);
}

// Receive enable cleared at random times with the input running

// Line of superframes of one profile, mostly readable, with a few hard pieces
Line long_line(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer, long beats) {
  Line line;
  add_junk(line, static_cast<long>(below(b.data_rng, 2 * kLine)), b.data_rng);
  double ebn0 = 2.5 + 4.0 * b.data_rng.uniform();
  while (static_cast<long>(line.llr.size()) < beats * kLine) {
    Piece piece = random_piece(b.data_rng);
    if (piece == Piece::kMissedWord && below(b.data_rng, 2)) piece = Piece::kAwgn;
    add_superframe(line, profile, framer, piece, ebn0, b.data_rng);
  }
  return line;
}

void rx_enable_toggles(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  czf::Profile profile = random_profile(b.data_rng, 140, 512, 2048);
  czf::FramerSettings framer = random_framer(b.data_rng, profile.k());
  std::printf("  %s, %s\n", describe(profile).c_str(), describe(framer).c_str());
  b.write_framer(framer);
  int slot = static_cast<int>(below(b.rng, 4));
  load(b, slot, profile);
  b.select(false, slot);
  const long sf_bits = 8L * profile.n();
  const long sf_beats = sf_bits / kLine;
  Line line = long_line(b, profile, framer, 120 * sf_beats / 4 + 2000);
  std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);

  size_t base = 0;
  int cancels = 0;
  for (int segment = 0; segment < 6; ++segment) {
    std::string label = "segment " + std::to_string(segment);
    if (base + 40 * static_cast<size_t>(sf_beats) + 400 > beats.size()) break;

    // Enable with the input idle, so the first beat taken after it is line position 0
    stop_input(b);
    b.clear_records();
    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.write(kRegCtrl, 2);
    b.llr.queue.assign(beats.begin() + static_cast<long>(base), beats.end());
    b.llr.on = true;
    pressure.on = true;
    long length = 100 + static_cast<long>(below(b.rng, static_cast<uint64_t>(8 * sf_beats + 400)));
    bool cancelled = false;
    run_until(b, pressure, [&] { return static_cast<long>(b.llr.taken.size()) >= length; }, 400000, [&] {
      // Clear and set again in lock, well away from any word the framer could be checking
      if (cancelled || b.llr.taken.size() < static_cast<size_t>(length) / 2) return;
      cancelled = true;
      long here = static_cast<long>(base + b.llr.taken.size()) * kLine;
      bool safe = false;
      for (size_t i = 0; i + 1 < line.starts.size(); ++i)
        if (line.starts[i] + framer.aw_len < here - 16L * kLine && line.starts[i + 1] > here + 12L * kLine) safe = true;
      if (!safe || rx_state_of(b.read(kRegStatus)) != 3) return;
      b.write(kRegCtrl, 0);
      b.write(kRegCtrl, 2);
      uint32_t status = b.read(kRegStatus);
      b.check(rx_state_of(status) == 3, label + ": lock left after a clear and set of RX_ENABLE: STATUS " + hex(status));
      ++cancels;
    });

    // Clear with the input running, then wait for the side to stop
    size_t before = b.llr.taken.size();
    b.write(kRegCtrl, 0);
    size_t after = b.llr.taken.size() + 2;
    long end = b.cycle + 400000;
    while (!(b.read(kRegStatus) & kStRxIdle)) {
      b.require(b.cycle < end, label + ": RX_IDLE never rose after the clear (" + b.describe() + ")");
      run_for(b, pressure, 40);
    }
    stop_input(b);
    release(b, pressure);
    wait_quiet(b, 3000, 400000, label);
    size_t taken = b.llr.taken.size();

    // Model over the beats of the segment and some more to complete the last superframe
    std::vector<Llrs> part(beats.begin() + static_cast<long>(base),
                           beats.begin() + static_cast<long>(std::min(beats.size(), base + taken + 2 * sf_beats + 4)));
    czf::RxFramer model(profile, framer);
    long losses_early = -1;
    long losses_late = -1;
    Llrs flat;
    for (size_t i = 0; i < part.size(); ++i) {
      if (i + 12 == before || (before < 12 && i == 0)) losses_early = model.loss_count();
      if (i == after) losses_late = model.loss_count();
      model.push_beat(part[i]);
      flat.insert(flat.end(), part[i].begin(), part[i].end());
    }
    if (losses_late < 0) losses_late = model.loss_count();
    size_t lowest = 0;
    size_t highest = 0;
    for (const czf::RxSuperframe& sf : model.delivered()) {
      long start = locate_start(flat, sf, framer.aw_len);
      b.require(start >= 0, label + ": delivered superframe not found on the line");
      if (start + framer.aw_len <= (static_cast<long>(before) - 12) * kLine) ++lowest;
      if (start + framer.aw_len <= static_cast<long>(after) * kLine) ++highest;
    }
    size_t released = b.pay.packets.size();
    std::printf("  %s: %zu beats taken, cleared at beat %zu, %zu codewords released, %zu to %zu superframes due\n",
                label.c_str(), taken, before, released, lowest, highest);
    b.check(released % 8 == 0, label + ": " + std::to_string(released) + " codewords released, not whole superframes");
    size_t whole = released / 8;
    b.check(whole >= lowest && whole <= highest, label + ": " + std::to_string(whole) +
                                                     " superframes released, " + std::to_string(lowest) + " to " +
                                                     std::to_string(highest) + " due");

    // Released superframes against the model's first ones
    Want want;
    size_t count = std::min(whole, model.delivered().size());
    for (size_t i = 0; i < count; ++i) {
      const czf::RxSuperframe& sf = model.delivered()[i];
      expect_superframe(profile, framer.aw_len, sf.llr, static_cast<int>(i), want.packets, want.stats);
      ++want.stats.superframes;
      want.stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
    }
    compare_packets(b, want.packets, b.pay.packets, label);
    RegStats seen = b.read_stats();
    RegStats expected = reg_stats_of(want.stats);
    b.check(seen.lock_losses >= losses_early && seen.lock_losses <= losses_late,
            label + ": STAT_LOCK_LOSSES " + std::to_string(seen.lock_losses) + ", model " +
                std::to_string(losses_early) + " to " + std::to_string(losses_late));
    expected.lock_losses = seen.lock_losses;
    b.compare_stats(expected, seen, label);
    base += taken;
  }
  std::printf("  %d cancelled clears, %d long holds\n", cancels, pressure.holds);
}

// Register traffic while both sides run

struct StatsRecord {
  bool clear = false;
  long cycle = 0;
  RegStats seen;
};

void regs_traffic(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = true;
  czf::Profile profile = random_profile(b.data_rng, 140, 256, 2048);
  czf::FramerSettings framer = random_framer(b.data_rng, profile.k());
  std::printf("  %s, %s\n", describe(profile).c_str(), describe(framer).c_str());
  b.write_framer(framer);
  const int slot = static_cast<int>(below(b.rng, 4));
  const int spare = (slot + 1) % 4;
  const int other = (slot + 2) % 4;
  load(b, slot, profile);
  b.select(true, slot);
  b.select(false, slot);
  czf::Profile next = random_profile(b.data_rng, framer.aw_len, 128, 2048);

  Line line = long_line(b, profile, framer, 700);
  for (int s = 0; s < framer.presync + 6; ++s) add_superframe(line, profile, framer, Piece::kNoiseless, 0, b.data_rng);
  std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);
  size_t sent = cut_point(b, line, 3);

  std::vector<StatsRecord> records;
  long irq_clear[3] = {-1, -1, -1};
  int accesses = 0;
  int refusals = 0;
  long next_access = 0;
  uint32_t irq_enable = 0;
  auto refused = [&](bool write_access, uint16_t addr, uint32_t data, uint8_t strb, const std::string& what) {
    ApbResult result = b.apb(write_access, addr, data, strb);
    b.check(result.error, what + " at " + hex(addr) + " not refused");
    if (!write_access) b.check(result.data == 0, what + " at " + hex(addr) + " read " + hex(result.data));
    ++refusals;
  };
  auto snapshot = [&](bool clear) {
    b.write(kRegCmd, clear ? 3u : 1u);
    StatsRecord record;
    record.clear = clear;
    record.cycle = b.cycle - 1;
    record.seen = b.read_stats(false);
    records.push_back(record);
  };

  auto during = [&] {
    if (b.cycle < next_access) return;
    next_access = b.cycle + 20 + static_cast<long>(below(b.rng, 300));
    ++accesses;
    static const uint16_t kUnmapped[] = {0x0024, 0x0028, 0x002C, 0x0034, 0x0050, 0x0124, 0x0180, 0x0200, 0x0FFC,
                                         0x5000, 0x8000, 0xFFFC, 0x100C, 0x1020, 0x1080, 0x1400};
    switch (below(b.rng, 18)) {
      case 0: {
        uint32_t status = b.read(kRegStatus);
        b.check((status & kStReady) && tx_active_of(status) == slot && rx_active_of(status) == slot &&
                    !(status & (kStTxSwitchPending | kStRxSwitchPending | (3u << 17))),
                "STATUS in traffic: " + hex(status));
        break;
      }
      case 1:
        b.check(b.read(static_cast<uint16_t>(kRegId | below(b.rng, 4))) == 0x435A4601u, "ID read in traffic");
        break;
      case 2:
        b.check(b.read(kRegCtrl) == 3, "CTRL read in traffic");
        break;
      case 3:
        snapshot(false);
        break;
      case 4:
        snapshot(true);
        break;
      case 5:
        refused(false, kUnmapped[below(b.rng, 16)], 0, 0xF, "unmapped read");
        break;
      case 6:
        refused(true, kUnmapped[below(b.rng, 16)], static_cast<uint32_t>(b.rng.next()), 0xF, "unmapped write");
        break;
      case 7: {
        static const uint16_t kReadOnly[] = {kRegId, kRegStatus, kRegSelectStatus, kRegStatDecoded,
                                             kRegStatSuperframes, kRegStatLockLosses, kRegStatIterHist0};
        refused(true, kReadOnly[below(b.rng, 7)], 0, 0xF, "write to a read-only register");
        break;
      }
      case 8:
        refused(true, kRegCtrl, 0, static_cast<uint8_t>(1 + below(b.rng, 14)), "CTRL write with a partial pstrb");
        b.check(b.read(kRegCtrl) == 3, "CTRL changed by a refused write");
        break;
      case 9:
        refused(true, kRegFramerCfg, 64 | (4 << 8) | (2 << 16) | (4 << 20), 0xF, "FRAMER_CFG write while enabled");
        refused(true, static_cast<uint16_t>(kRegAwWord0 + 4 * below(b.rng, 4)), 0, 0xF, "AW_WORD write while enabled");
        break;
      case 10:
        refused(true, profile_reg(slot, kProfZ), 16, 0xF, "write to the active profile");
        refused(true, profile_reg(slot, kProfCommit), 1, 0xF, "commit of the active profile");
        break;
      case 11: {
        int row = static_cast<int>(below(b.rng, static_cast<uint64_t>(profile.mb)));
        int entry = static_cast<int>(below(b.rng, static_cast<uint64_t>(profile.weight[row])));
        ApbResult result = b.apb(false, entry_reg(slot, row, entry), 0);
        const czf::Entry& want = profile.entry[row][entry];
        uint32_t expected = static_cast<uint32_t>(want.column | (want.shift << 16));
        b.check(!result.error && result.data == expected && result.waits == 1,
                "P_ENTRY read of the active profile: " + hex(result.data) + " with " + std::to_string(result.waits) +
                    " wait states, expected " + hex(expected));
        break;
      }
      case 12:
        b.check(b.apb(false, kRegCmd, 0).data == 0, "CMD read not zero");
        break;
      case 13:
        irq_enable = static_cast<uint32_t>(below(b.rng, 64));
        b.write(kRegIrqEnable, irq_enable);
        if (!irq_enable) {
          b.run(2);
          b.check(b.top()->irq == 0, "irq high with IRQ_ENABLE 0");
        } else {
          uint32_t status = b.read(kRegIrqStatus);
          b.run(1);
          if (status & irq_enable) b.check(b.top()->irq == 1, "irq low with " + hex(status & irq_enable) + " pending");
        }
        break;
      case 14: {
        uint32_t bits = static_cast<uint32_t>(below(b.rng, 64));
        b.write(kRegIrqStatus, bits);
        for (int i = 0; i < 3; ++i)
          if (bits & (1u << i)) irq_clear[i] = b.cycle - 1;
        break;
      }
      case 15:
        // An uncommitted spare slot must be refused by a select
        b.write(profile_reg(spare, kProfZ), 32);
        refused(true, kRegRxSelect, static_cast<uint32_t>(spare), 0xF, "select of an uncommitted profile");
        b.check(b.read(kRegSelectStatus) == 1, "SELECT_STATUS after a select of an uncommitted profile");
        break;
      case 16: {
        // Load another profile, and try its entries while it validates
        b.write_profile(other, next);
        b.write(profile_reg(other, kProfCommit), 1);
        ApbResult entry = b.apb(false, entry_reg(other, 0, 0), 0);
        uint32_t code = b.read(profile_reg(other, kProfStatus)) & 15;
        if (!entry.error)
          b.check(code != czf::kBusy, "P_ENTRY read accepted during a validation that was still running after it");
        else
          b.check(entry.data == 0 && entry.waits == 0, "refused P_ENTRY read with data or a wait state");
        long end = b.cycle + 600;
        while (code == czf::kBusy && b.cycle < end) code = b.read(profile_reg(other, kProfStatus)) & 15;
        b.check(code == czf::kValid, "spare profile validated in traffic gave code " + std::to_string(code));
        break;
      }
      default:
        b.check(b.read(static_cast<uint16_t>(kRegStatus | (1 + below(b.rng, 3)))) & kStReady, "STATUS with address bits 1:0 set");
    }
  };

  // Both sides on, the transmit side with its own payload
  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegCmd, 2);
  b.write(kRegCtrl, 3);
  b.txp.on = true;
  Want want = receive_round(b, pressure, {&profile}, framer, beats, sent, 3, "registers", {}, during, false);
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 400000, "TX_IDLE");
  b.txp.on = false;
  b.run(200);
  TxLine tx = check_tx_runs(b, {profile}, framer, "registers tx");
  b.check(tx.restarts.empty(), "transmit side restarted without a stop");
  snapshot(false);
  std::printf("  %d register accesses, %d refused, %zu snapshots, %zu superframes on the line\n", accesses, refusals,
              records.size(), tx.superframes.size());

  // Every snapshot against the model's codewords from the last clear on
  size_t base_packets = 0;
  size_t base_superframes = 0;
  uint64_t losses = 0;
  for (size_t r = 0; r < records.size(); ++r) {
    const StatsRecord& record = records[r];
    size_t lowest = 0;
    size_t highest = 0;
    for (const Packet& packet : b.pay.packets) {
      lowest += packet.last_cycle < record.cycle - 2;
      highest += packet.last_cycle <= record.cycle + 2;
    }
    size_t decoded = record.seen.decoded;
    std::string label = "snapshot " + std::to_string(r) + (record.clear ? " with clear" : "");
    b.check(base_packets + decoded >= lowest && base_packets + decoded <= highest,
            label + ": STAT_DECODED " + std::to_string(decoded) + " after " + std::to_string(base_packets) +
                " cleared, with " + std::to_string(lowest) + " to " + std::to_string(highest) + " released");
    RegStats expected = codeword_stats(want, base_packets, decoded);
    size_t superframes = record.seen.superframes;
    uint64_t aw = 0;
    for (size_t i = base_superframes; i < base_superframes + superframes && i < want.aw_errors.size(); ++i)
      aw += static_cast<uint64_t>(want.aw_errors[i]);
    b.check(base_superframes + superframes <= want.aw_errors.size(),
            label + ": STAT_SUPERFRAMES " + std::to_string(superframes) + " past the model's");
    expected.superframes = record.seen.superframes;
    expected.aw_errors = static_cast<uint32_t>(aw);
    expected.lock_losses = record.seen.lock_losses;
    b.compare_stats(expected, record.seen, label);
    if (record.clear || r + 1 == records.size()) {
      base_packets += decoded;
      base_superframes += superframes;
      losses += record.seen.lock_losses;
    }
  }
  b.check(base_packets == want.packets.size(), "codewords over every snapshot: " + std::to_string(base_packets) +
                                                   ", released " + std::to_string(want.packets.size()));
  b.check(base_superframes == want.aw_errors.size(), "superframes over every snapshot: " +
                                                         std::to_string(base_superframes) + ", model " +
                                                         std::to_string(want.aw_errors.size()));
  b.check(losses == static_cast<uint64_t>(want.losses), "lock losses over every snapshot: " + std::to_string(losses) +
                                                            ", model " + std::to_string(want.losses));

  // UNCORRECTABLE against the packets after its last clear
  bool set = false;
  bool close = false;
  for (const Packet& packet : b.pay.packets) {
    if (!tuser_uncorrectable(packet.tuser)) continue;
    set = set || packet.last_cycle > irq_clear[2] + 2;
    close = close || (packet.last_cycle >= irq_clear[2] - 2 && packet.last_cycle <= irq_clear[2] + 2);
  }
  uint32_t status = b.read(kRegIrqStatus);
  if (!close)
    b.check(((status & kIrqUncorrectable) != 0) == set, "UNCORRECTABLE " + std::to_string((status >> 2) & 1) +
                                                            " after the last clear, expected " + std::to_string(set));
  if (irq_clear[0] < 0) b.check(((status & kIrqLockGained) != 0) == (want.locks > 0), "LOCK_GAINED never cleared");
  if (irq_clear[1] < 0) b.check(((status & kIrqLockLost) != 0) == (want.losses > 0), "LOCK_LOST never cleared");
}

// Receive switches requested in the last superframe before a boundary, under backpressure, and
// with the transmit side switching at random times beside them

void switch_traffic(Bench& b, bool transmit) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = transmit;
  std::vector<czf::Profile> profiles;
  while (profiles.size() < 3) {
    czf::Profile candidate = random_profile(b.data_rng, 140, 1024, 4096);
    bool distinct = true;
    for (const czf::Profile& other : profiles) distinct = distinct && other.n() != candidate.n();
    if (distinct) profiles.push_back(candidate);
  }
  int k_limit = 1 << 20;
  for (const czf::Profile& profile : profiles) k_limit = std::min(k_limit, profile.k());
  czf::FramerSettings framer = random_framer(b.data_rng, k_limit);
  std::printf("  %s\n", describe(framer).c_str());
  b.write_framer(framer);
  for (int p = 0; p < 3; ++p) {
    std::printf("  profile %d: %s\n", p, describe(profiles[p]).c_str());
    load(b, p, profiles[p]);
  }
  b.select(false, 0);
  if (transmit) b.select(true, 0);

  // Segments of one profile each, the first profile again now and then
  std::vector<int> order = {0};
  for (int i = 0; i < 3; ++i) order.push_back(static_cast<int>(below(b.rng, 3)));
  Line line;
  add_junk(line, static_cast<long>(below(b.data_rng, 2 * kLine)), b.data_rng);
  std::vector<size_t> segment_end;
  double ebn0 = 3.0 + 3.0 * b.data_rng.uniform();
  for (size_t i = 0; i < order.size(); ++i) {
    int count = framer.presync + 2 + static_cast<int>(below(b.data_rng, 3));
    for (int s = 0; s < count; ++s) {
      Piece piece = below(b.data_rng, 4) == 0 ? Piece::kSmall : Piece::kAwgn;
      add_superframe(line, profiles[order[i]], framer, piece, ebn0, b.data_rng);

      // Keep every word readable, so the framer stays in lock across the switches
      for (int bit = 0; bit < framer.aw_len; ++bit)
        line.llr[line.starts.back() + bit] = framer.aw[bit] ? -12 : 12;
    }
    segment_end.push_back(line.starts.size());
  }
  std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);

  // Each switch lands at the first superframe of the next segment
  struct Request {
    long earliest;
    long latest;
    long target;
    int to;
    bool done;
  };
  std::vector<Request> requests;
  std::vector<Switch> switches;
  for (size_t i = 0; i + 1 < order.size(); ++i) {
    long last = line.starts[segment_end[i] - 1];
    long boundary = line.starts[segment_end[i]];
    long word_end = (boundary + framer.aw_len - 1) / kLine;
    Request request;
    request.earliest = (last + framer.aw_len - 1) / kLine + 14;
    request.latest = word_end - 3;
    b.require(request.latest - 6 > request.earliest, "superframe too short for a request window");
    request.target =
        request.earliest + static_cast<long>(below(b.rng, static_cast<uint64_t>(request.latest - 6 - request.earliest)));
    request.to = order[i + 1];
    request.done = false;
    requests.push_back(request);
    switches.push_back({static_cast<size_t>(word_end), &profiles[order[i + 1]]});
  }
  size_t sent = cut_point(b, line, 2);
  Profiles candidates = {&profiles[0], &profiles[1], &profiles[2]};

  int made = 0;
  std::vector<TxRequest> tx_requests;
  int tx_current = 0;
  long next_tx = 500;
  auto during = [&] {
    for (Request& request : requests) {
      if (request.done || static_cast<long>(b.llr.taken.size()) < request.target) continue;
      request.done = true;
      ApbResult result = b.apb(true, kRegRxSelect, static_cast<uint32_t>(request.to));
      b.check(!result.error, "receive select of profile " + std::to_string(request.to) + " refused, SELECT_STATUS " +
                                 std::to_string(b.read(kRegSelectStatus)));
      b.require(static_cast<long>(b.llr.taken.size()) <= request.latest,
                "request landed after beat " + std::to_string(request.latest));
      ++made;
    }

    // Transmit switch whenever none is pending
    if (transmit && b.cycle >= next_tx) {
      next_tx = b.cycle + 300 + static_cast<long>(below(b.rng, 3000));
      if (!(b.read(kRegStatus) & kStTxSwitchPending)) {
        int to = below(b.rng, 5) == 0 ? tx_current : (tx_current + 1 + static_cast<int>(below(b.rng, 2))) % 3;
        TxRequest request{static_cast<long>(b.txc.line.size()), 0, tx_current, to, false};
        b.write(kRegTxSelect, static_cast<uint32_t>(to));
        request.payload_bits = static_cast<long>(b.txp.taken.size());
        tx_requests.push_back(request);
        tx_current = to;
      }
    }
  };
  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegCmd, 2);
  const uint32_t ctrl = transmit ? 3 : 2;
  b.write(kRegCtrl, ctrl);
  b.txp.on = transmit;
  std::printf("  segments of profiles %d %d %d %d\n", order[0], order[1], order[2], order[3]);
  Want want = receive_round(b, pressure, candidates, framer, beats, sent, ctrl, "switches", switches, during);
  b.require(want.losses == 0 && want.locks == 1, "setup: the model did not stay in lock across the switches");
  b.check(made == static_cast<int>(requests.size()), std::to_string(made) + " switch requests made");
  uint32_t status = b.read(kRegStatus);
  b.check(rx_active_of(status) == order.back() && !(status & kStRxSwitchPending),
          "STATUS after the switches: " + hex(status));
  b.check(b.read(kRegIrqStatus) & kIrqRxSwitchDone, "RX_SWITCH_DONE not set");

  // Transmit line across its own switches
  if (transmit) {
    b.write(kRegCtrl, 0);
    b.wait_status(kStTxIdle | kStTxSwitchPending, kStTxIdle, 400000, "TX_IDLE at the end");
    b.txp.on = false;
    b.run(200);
    TxLine line_seen = check_tx_runs(b, profiles, framer, "transmit");
    b.check(line_seen.restarts.empty(), "transmit side stopped during the run");
    check_tx_switches(b, profiles, framer, line_seen.superframes, tx_requests);
    b.check(tx_active_of(b.read(kRegStatus)) == tx_current, "TX_ACTIVE after the transmit switches");
    std::printf("  %zu transmit switches over %zu superframes\n", tx_requests.size(), line_seen.superframes.size());
  }
  std::printf("  %d long holds\n", pressure.holds);
}

void rx_switch_traffic(Bench& b, const Options&) { switch_traffic(b, false); }
void switch_both_sides(Bench& b, const Options&) { switch_traffic(b, true); }

// Receive switch requested in hunt after a loss of lock, while the cores still decode

void rx_switch_hunt(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  czf::Profile first = random_profile(b.data_rng, 140, 512, 2048);
  first.iter_limit = 12 + static_cast<int>(below(b.data_rng, 5));
  czf::Profile second;
  do second = random_profile(b.data_rng, 140, 256, 2048);
  while (second.n() == first.n());
  czf::FramerSettings framer = random_framer(b.data_rng, std::min(first.k(), second.k()));
  std::printf("  first: %s\n  second: %s\n  %s\n", describe(first).c_str(), describe(second).c_str(),
              describe(framer).c_str());
  b.write_framer(framer);
  load(b, 1, first);
  load(b, 2, second);
  b.select(false, 1);

  for (int round = 0; round < 2; ++round) {
    const czf::Profile& from = round == 0 ? first : second;
    const czf::Profile& to = round == 0 ? second : first;
    std::string label = "round " + std::to_string(round);

    // Hard codewords in lock, enough missed words to lose it, then random data
    Line line;
    add_junk(line, static_cast<long>(below(b.data_rng, 2 * kLine)), b.data_rng);
    for (int s = 0; s < framer.presync + 3; ++s) {
      add_superframe(line, from, framer, below(b.data_rng, 2) ? Piece::kSmall : Piece::kAwgn, 1.0, b.data_rng);
      set_word_errors(line, framer, 0, b.data_rng);
    }
    for (int s = 0; s < framer.loss; ++s) add_superframe(line, from, framer, Piece::kMissedWord, 0, b.data_rng);
    long hunt_end = static_cast<long>(line.llr.size()) + framer.aw_len + 12L * kLine;
    add_junk(line, hunt_end - static_cast<long>(line.llr.size()) + static_cast<long>(below(b.data_rng, 8 * kLine)),
             b.data_rng);
    const size_t gate = line.llr.size() / kLine;
    line.llr.resize(gate * kLine);

    // The new profile's line from the beat after the switch
    add_junk(line, static_cast<long>(below(b.data_rng, 3 * kLine)), b.data_rng);
    for (int s = 0; s < framer.presync + 6; ++s) add_superframe(line, to, framer, Piece::kNoiseless, 0, b.data_rng);
    std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);
    size_t sent = cut_point(b, line, 3);

    // Old line up to the gate, then the switch with the input idle
    b.clear_records();
    b.write(kRegIrqStatus, kIrqAll);
    b.write(kRegCmd, 2);
    b.write(kRegCtrl, 2);
    b.llr.queue.assign(beats.begin(), beats.begin() + static_cast<long>(gate));
    b.llr.on = true;
    pressure.on = true;
    b.require(run_until(b, pressure, [&] { return b.llr.queue.empty() && !b.llr.valid; }, 400000),
              label + ": old line not taken");
    b.llr.on = false;
    uint32_t status = b.read(kRegStatus);
    std::printf("  %s: %zu beats taken, %zu packets out, STATUS %s at the request\n", label.c_str(),
                b.llr.taken.size(), b.pay.packets.size(), hex(status).c_str());
    b.check(rx_state_of(status) == 1, label + ": not in hunt at the request: STATUS " + hex(status));
    b.write(kRegRxSelect, round == 0 ? 2u : 1u);
    long end = b.cycle + 400000;
    while (b.read(kRegStatus) & kStRxSwitchPending) {
      b.require(b.cycle < end, label + ": receive switch never completed (" + b.describe() + ")");
      run_for(b, pressure, 40);
    }
    release(b, pressure);
    receive_round(b, pressure, {&from, &to}, framer, beats, sent, 2, label, {{gate, &to}});
  }
  std::printf("  %d long holds\n", pressure.holds);
}

// Reset at a random time of random traffic, then a clean run against the model

void reset_random(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  Pressure pressure;
  pressure.transmit = true;
  for (int round = 0; round < 3; ++round) {
    std::string label = "round " + std::to_string(round);
    czf::Profile profile = random_profile(b.data_rng, 140, 256, 2048);
    czf::FramerSettings framer = random_framer(b.data_rng, profile.k());
    int slot = static_cast<int>(below(b.rng, 4));
    std::printf("  %s: profile %d: %s, %s\n", label.c_str(), slot, describe(profile).c_str(), describe(framer).c_str());
    b.write_framer(framer);
    load(b, slot, profile);
    b.select(true, slot);
    b.select(false, slot);

    // Traffic on both sides, stopped by a reset at a random cycle
    Line line = stress_line(b, profile, framer);
    std::vector<Llrs> beats = to_beats(line.llr, b.data_rng);
    b.clear_records();
    b.write(kRegCtrl, 3);
    b.txp.on = true;
    b.llr.queue.assign(beats.begin(), beats.end());
    b.llr.on = true;
    pressure.on = true;
    long length = 200 + static_cast<long>(below(b.rng, 6000));
    int spare = (slot + 1) % 4;
    bool side_action = below(b.rng, 2) == 0;
    run_until(b, pressure, [&] { return length-- <= 0; }, 400000, [&] {
      // Start a validation just before the reset now and then
      if (side_action && length < 30) {
        side_action = false;
        b.write_profile(spare, profile);
        b.apb_start(true, profile_reg(spare, kProfCommit), 1);
      }
    });
    std::printf("  %s: reset at cycle %ld with %zu packets out and %zu beats taken\n", label.c_str(), b.cycle,
                b.pay.packets.size(), b.llr.taken.size());
    b.set_reset(true);
    b.run(1 + static_cast<long>(below(b.rng, 20)));
    release(b, pressure);
    b.stop_streams();
    b.clear_records();
    b.set_reset(false);
    b.wait_ready();

    // Every register back at its reset value
    uint32_t status = b.read(kRegStatus);
    b.check(status == 0x00060098u, label + ": STATUS after reset " + hex(status));
    b.check(b.read(kRegCtrl) == 0 && b.read(kRegIrqStatus) == 0 && b.read(kRegIrqEnable) == 0,
            label + ": CTRL or interrupt registers not cleared by reset");
    b.compare_stats(RegStats(), b.read_stats(), label + " after reset");
    b.check((b.read(profile_reg(0, kProfStatus)) & 15) == czf::kBadZ, label + ": profile 0 status after reset");
    for (int p = 1; p < 4; ++p) {
      b.check((b.read(profile_reg(p, kProfStatus)) & 15) == czf::kUncommitted,
              label + ": profile " + std::to_string(p) + " status after reset");
      b.check(b.read(profile_reg(p, kProfZ)) == 0, label + ": profile " + std::to_string(p) + " Z after reset");
    }
    b.write_refused(kRegRxSelect, static_cast<uint32_t>(slot));
    b.run(2000);
    b.check(b.pay.packets.empty() && b.txc.line.empty(), label + ": output after reset without input");

    // A clean receive round from scratch
    b.write_framer(framer);
    load(b, slot, profile);
    b.select(false, slot);
    Line clean = stress_line(b, profile, framer);
    std::vector<Llrs> clean_beats = to_beats(clean.llr, b.data_rng);
    size_t sent = cut_point(b, clean, 3);
    b.write(kRegCtrl, 2);
    pressure.transmit = false;
    receive_round(b, pressure, {&profile}, framer, clean_beats, sent, 2, label);
    pressure.transmit = true;
    b.set_reset(true);
    b.run(3);
    b.set_reset(false);
    b.wait_ready();
  }
}

}  // namespace

const std::vector<TestCase>& stress_tests() {
  static const std::vector<TestCase> tests = {
      {"stress_rx_profiles_backpressure", rx_profiles_backpressure, true, 1500000, Build::kLayout},
      {"stress_rx_short_codewords", rx_short_codewords, true, 1500000, Build::kLayout},
      {"stress_rx_reconfigure_held_output", rx_reconfigure_held_output, true, 1500000, Build::kLayout},
      {"stress_loopback_profiles", loopback_profiles, true, 1500000, Build::kLayout},
      {"stress_loopback_short_codewords", loopback_short_codewords, true, 1500000, Build::kLayout},
      {"stress_loopback_enable_pending", loopback_enable_pending, true, 1500000, Build::kLayout},
      {"stress_tx_switch_backpressure", tx_switch_backpressure, true, 1500000, Build::kLayout},
      {"stress_tx_switch_short_codewords", tx_switch_short_codewords, true, 1500000, Build::kLayout},
      {"stress_tx_z27_n270", tx_z27_n270, true, 1500000, Build::kLayout},
      {"stress_rx_enable_toggles", rx_enable_toggles, true, 1500000, Build::kLayout},
      {"stress_regs_traffic", regs_traffic, true, 1500000, Build::kLayout},
      {"stress_rx_switch_traffic", rx_switch_traffic, true, 1500000, Build::kLayout},
      {"stress_switch_both_sides", switch_both_sides, true, 1500000, Build::kLayout},
      {"stress_rx_switch_hunt", rx_switch_hunt, true, 1500000, Build::kLayout},
      {"stress_reset_random", reset_random, true, 1500000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
