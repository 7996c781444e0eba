// Transmit stops with a slow payload source

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <numeric>
#include <sstream>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

uint64_t below(czf::Rng& rng, uint64_t limit) { return limit ? rng.next() % limit : 0; }
long round_up(long bits) { return (bits + kLine - 1) / kLine * kLine; }

// The source raises a new beat in 30% of the cycles, and a stalled line is ready in 60%
constexpr double kSourceGap = 0.7;
constexpr double kLineStall = 0.4;

// Where the clear of TX_ENABLE falls
enum StopPoint { kRandomCycle, kPayloadEnd, kLineMark, kDrySource, kStopPoints };
const char* const kPointNames[kStopPoints] = {"random cycle", "payload end", "superframe start on the line",
                                              "dry source at a boundary"};

// Random alignment word with a length below k
czf::FramerSettings stop_framer(czf::Rng& rng, int k) {
  czf::FramerSettings framer = czf::default_framer_settings();
  for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  framer.aw_len = 32 + static_cast<int>(below(rng, static_cast<uint64_t>(std::min(128, k - 1) - 31)));
  return framer;
}

// Cycles a stop may take after the clear, for the payload beats and line beats the side still has
// to handle before the boundary that the clear acts at. The bound is twice the mean time the source
// and the line take for those, one after the other, plus 200 cycles for the pipeline and the
// STATUS reads.
long stop_bound(long pay_beats, long line_beats, bool stalled) {
  double source = static_cast<double>(pay_beats) / (1.0 - kSourceGap);
  double line = static_cast<double>(line_beats) / (stalled ? 1.0 - kLineStall : 1.0);
  return 200 + static_cast<long>(2.0 * (source + line));
}

// Poll STATUS until TX_IDLE, with the cycle watchdog moved to the bound
long wait_tx_idle(Bench& b, long bound) {
  long saved = b.deadline;
  long start = b.cycle;
  b.deadline = std::min(saved, b.cycle + bound);
  while (!(b.read(kRegStatus) & kStTxIdle)) continue;
  b.deadline = saved;
  return b.cycle - start;
}

// Same wait without failing, for checks on a dry source
bool idle_within(Bench& b, long limit) {
  long end = b.cycle + limit;
  while (b.cycle < end)
    if (b.read(kRegStatus) & kStTxIdle) return true;
  return false;
}

long marks_from(const Bench& b, long line_bit) {
  return static_cast<long>(std::count_if(b.txc.marks.begin(), b.txc.marks.end(),
                                         [&](long mark) { return mark >= line_bit; }));
}

// Write a register and return the cycle in which the access phase completed, in the numbering of
// the stream records
long write_done(Bench& b, uint16_t addr, uint32_t data) {
  b.write(addr, data);
  return b.cycle - 1;
}

// Stop and restart the transmit side at chosen points while the source is slow
void tx_stops(Bench& b, const czf::Profile& profile, int stops, int aw_len = 0) {
  b.reset_and_wait_ready();
  czf::Rng& rng = b.rng;
  czf::FramerSettings framer = stop_framer(b.data_rng, profile.k());
  if (aw_len) framer.aw_len = aw_len;
  std::printf("  Z %d, mb %d, nb %d, n %d, AW_LEN %d\n", profile.z, profile.mb, profile.nb, profile.n(),
              framer.aw_len);
  b.write_framer(framer);
  use_profile(b, 1, profile, true, false);

  const long sf_bits = 8L * profile.n();
  const long payload_bits = 8L * profile.k() - framer.aw_len;
  const long pay_beats = (payload_bits + kLine - 1) / kLine + 1;
  const long line_beats = (sf_bits + kLine - 1) / kLine + 1;

  // Superframes from the start of a run to the first payload end on a beat boundary
  const long aligned_step = kLine / std::gcd(payload_bits, static_cast<long>(kLine));

  b.clear_records();
  const long offered_base = b.txp.offered;
  b.txp.gap = kSourceGap;
  b.txp.on = true;
  std::vector<long> starts;
  long payload_at = 0;
  double worst = 0;
  int at_once = 0;
  int waited = 0;
  for (int stop = 0; stop < stops; ++stop) {
    const bool stalled = stop % 2 == 1;
    const StopPoint point = static_cast<StopPoint>((stop / 2) % kStopPoints);
    const std::string label = "stop " + std::to_string(stop + 1);
    b.txc.stall = stalled ? kLineStall : 0.0;
    const long begin = static_cast<long>(b.txc.line.size());
    starts.push_back(begin);

    // Give a dry source exactly the payload of whole superframes, counted before the enable. Every
    // other dry stop runs on to a superframe whose payload ends on a beat boundary, because only
    // there can every payload bit of a superframe be taken while none of the next one is.
    long whole = static_cast<long>(below(rng, 3));
    long dry_beats = 0;
    if (point == kDrySource) {
      const bool aligned = (stop / (2 * kStopPoints) + stop % 2) % 2 == 0;
      const long step = aligned ? aligned_step : 1;
      whole = (whole + step) / step * step - 1;
      while (round_up(payload_at + (whole + 1) * payload_bits) < (b.txp.offered - offered_base) * kLine) whole += step;
      dry_beats = (payload_at + (whole + 1) * payload_bits + kLine - 1) / kLine;
      b.txp.limit = offered_base + dry_beats;
    }
    b.write(kRegCtrl, 1);
    b.run(8);
    b.check(!(b.read(kRegStatus) & kStTxIdle), "TX_IDLE high after the enable");

    // Run up to the chosen point
    const long sf_end = payload_at + (whole + 1) * payload_bits;
    std::string where;
    if (point == kRandomCycle) {
      long cycles = static_cast<long>(below(rng, static_cast<uint64_t>(3 * stop_bound(pay_beats, line_beats, stalled))));
      b.run(cycles);
      where = std::to_string(cycles) + " cycles in";
    } else if (point == kPayloadEnd) {
      long offset = (static_cast<long>(below(rng, 4)) - 2) * kLine + static_cast<long>(below(rng, kLine));
      long taken = std::max(sf_end + offset, payload_at);
      b.wait_for([&] { return static_cast<long>(b.txp.taken.size()) >= taken; }, 200000);
      where = std::to_string(offset) + " payload bits from the end of superframe " + std::to_string(whole);
    } else if (point == kLineMark) {
      long delay = static_cast<long>(below(rng, 6));
      b.wait_for([&] { return marks_from(b, begin) >= whole + 2; }, 200000);
      b.run(delay);
      where = std::to_string(delay) + " cycles after the start of superframe " + std::to_string(whole + 1);
    } else {
      b.wait_for([&] { return static_cast<long>(b.txp.taken.size()) >= dry_beats * kLine; }, 200000);
      long delay = static_cast<long>(below(rng, 200));
      b.run(delay);
      where = std::to_string(delay) + " cycles after the payload of superframe " + std::to_string(whole) + " ran out";
    }

    // Clear the enable
    const long clear_done = write_done(b, kRegCtrl, 0);
    const long start = b.cycle;

    // Find the boundary the clear acts at. A beat transferred in the clear's own cycle counts as
    // transferred after the clear.
    const long taken_before = static_cast<long>(
        std::lower_bound(b.txp.cycles.begin(), b.txp.cycles.end(), clear_done) - b.txp.cycles.begin());
    const long run_beats = taken_before - payload_at / kLine;
    const long ahead = taken_before * kLine - payload_at;
    const bool before_first = ahead <= 0;
    const long expected = before_first ? 0 : (ahead + payload_bits - 1) / payload_bits;
    const long payload_end = payload_at + expected * payload_bits;
    const long line_end = begin + round_up(expected * sf_bits);
    const long pay_left =
        std::max(0L, (payload_end + kLine - 1) / kLine - static_cast<long>(b.txp.cycles.size()));
    const long line_left = std::max(0L, line_end - static_cast<long>(b.txc.line.size())) / kLine;
    long bound = stop_bound(pay_left, line_left, stalled);

    // Wait for TX_IDLE within the bound
    if (point != kDrySource) {
      wait_tx_idle(b, bound);
    } else if (pay_left == 0) {
      // Check that a clear with the payload at a superframe end stops the side at once
      ++at_once;
      bool idle = idle_within(b, bound);
      b.check(idle, label + " waited for payload after every payload bit of superframe " +
                        std::to_string(expected - 1) + " was taken and none of the next");
      b.txp.limit = -1;
      if (!idle) wait_tx_idle(b, stop_bound(payload_bits / kLine + 1, line_left, stalled));
    } else {
      // Check that the side waits for the payload of the superframe it has begun, then let it in
      ++waited;
      long dry_wait = stop_bound(0, line_left, stalled);
      b.check(!idle_within(b, dry_wait), label + " stopped on a dry source before superframe " +
                                              std::to_string(expected - 1) + ", whose first payload bit was taken " +
                                              "before the clear");
      b.txp.limit = -1;
      wait_tx_idle(b, bound);
      bound += dry_wait;
    }
    long took = b.cycle - start;
    b.txp.limit = -1;
    worst = std::max(worst, static_cast<double>(took) / static_cast<double>(bound));
    long count = marks_from(b, begin);
    std::printf("  %s, %s, line %s: clear in cycle %ld after %ld payload beats, idle after %ld cycles (bound %ld), "
                "%ld superframes in the run (%ld by the boundary rule)\n",
                label.c_str(), (std::string(kPointNames[point]) + ", " + where).c_str(), stalled ? "stalled" : "ready",
                clear_done, run_beats, took, bound, count, expected);

    // Check that the run ends at the boundary the rule gives, the start of the run included
    b.check(count == expected, label + ": " + std::to_string(count) + " superframes in the run, the boundary " +
                                   "rule gives " + std::to_string(expected) + " (clear in cycle " +
                                   std::to_string(clear_done) + ", " + std::to_string(run_beats) +
                                   " payload beats of the run taken before it)");

    // Check that nothing leaves on the line while the side is stopped
    long line_bits = static_cast<long>(b.txc.line.size());
    b.run(static_cast<long>(below(rng, 300)));
    b.check(static_cast<long>(b.txc.line.size()) == line_bits, "line beat after TX_IDLE rose");
    payload_at = round_up(payload_at + count * payload_bits);
  }
  b.txp.on = false;
  b.run(100);

  // Check that some dry stop found the payload at a superframe end
  b.check(at_once > 0, "no dry-source stop came with every payload bit of a superframe taken and none of the next");

  size_t superframes = check_stopped_runs(b, {&profile}, framer, starts, "stops").size();
  std::printf("  %zu superframes in %zu runs match the model, %d dry-source stops at once and %d after the next "
              "superframe's payload, worst stop %.0f%% of its bound\n",
              superframes, starts.size(), at_once, waited, 100.0 * worst);
}

void tx_stops_short(Bench& b, const Options&) {
  czf::Profile profile = make_profile(17, 4, 8, 2, b.data_rng);
  tx_stops(b, profile, 24);
}

// AW_LEN 80 gives 1144 payload bits a superframe, so a superframe's payload ends on a beat boundary
// only every 32 superframes and most dry-source stops leave a few payload bits of the next one
void tx_stops_n306(Bench& b, const Options&) {
  tx_stops(b, read_profile_file(b, "dv/tests/cases/profile_z17_n306.txt"), 24, 80);
}

void tx_stops_z64(Bench& b, const Options&) {
  czf::Profile profile = make_profile(64, 5, 16, 3, b.data_rng);
  tx_stops(b, profile, 24);
}

}  // namespace

// Check each run of the line: whole superframes from the line bit of its enable, zeros to the
// end of the last beat, every superframe equal to the model on the payload in order. A run
// drops the rest of its last partly used payload beat. Each superframe takes the candidate
// profile whose length reaches the next mark, or for the last one of a run the end of the run.
std::vector<StoppedSuperframe> check_stopped_runs(Bench& b, const std::vector<const czf::Profile*>& candidates,
                                                  const czf::FramerSettings& framer, const std::vector<long>& starts,
                                                  const std::string& label) {
  const Bits& line = b.txc.line;
  const Bits& payload = b.txp.taken;
  std::vector<StoppedSuperframe> found;
  long payload_at = 0;
  for (size_t r = 0; r < starts.size(); ++r) {
    const long begin = starts[r];
    const long end = r + 1 < starts.size() ? starts[r + 1] : static_cast<long>(line.size());
    std::string run = label + " run " + std::to_string(r);
    std::vector<long> marks;
    for (long mark : b.txc.marks)
      if (mark >= begin && mark < end) marks.push_back(mark);
    if (!marks.empty())
      b.check(marks.front() == begin, run + ": first superframe at line bit " + std::to_string(marks.front()) +
                                          ", expected " + std::to_string(begin));
    long at = begin;
    for (size_t s = 0; s < marks.size(); ++s) {
      std::string where = run + ": superframe " + std::to_string(s) + " at line bit " + std::to_string(marks[s]);
      if (marks[s] != at) {
        b.check(false, where + " does not follow the one before, expected line bit " + std::to_string(at));
        return found;
      }

      // Pick the fitting profile that the model matches best
      bool last = s + 1 == marks.size();
      int which = -1;
      long best = -1;
      for (size_t p = 0; p < candidates.size(); ++p) {
        const czf::Profile& profile = *candidates[p];
        long sf_bits = 8L * profile.n();
        long payload_bits = 8L * profile.k() - framer.aw_len;
        bool fits = last ? round_up(at + sf_bits - begin) + begin == end : at + sf_bits == marks[s + 1];
        if (!fits || payload_at + payload_bits > static_cast<long>(payload.size())) continue;
        Bits chunk(payload.begin() + payload_at, payload.begin() + payload_at + payload_bits);
        Bits want = czf::tx_superframe(profile, framer, chunk);
        long wrong = 0;
        for (long bit = 0; bit < sf_bits; ++bit) wrong += want[bit] != line[at + bit];
        if (best < 0 || wrong < best) {
          best = wrong;
          which = static_cast<int>(p);
        }
      }
      if (which < 0) {
        b.check(false, where + " fits no profile with the payload taken, or the run does not end with it");
        return found;
      }
      const czf::Profile& profile = *candidates[which];
      b.check(best == 0, where + " has " + std::to_string(best) + " wrong line bits");

      // Check every codeword's syndrome
      for (int c = 0; c < 8; ++c) {
        Bits codeword(line.begin() + at + static_cast<long>(c) * profile.n(),
                      line.begin() + at + static_cast<long>(c + 1) * profile.n());
        b.check(czf::syndrome_ok(profile, codeword), where + " codeword " + std::to_string(c) + " has a nonzero syndrome");
      }
      found.push_back({static_cast<int>(r), which, at});
      at += 8L * profile.n();
      payload_at += 8L * profile.k() - framer.aw_len;
    }
    if (marks.empty()) b.check(end == begin, run + ": line beats without a superframe");

    // Check the zeros after the last superframe of the run
    for (long bit = at; bit < end; ++bit)
      if (line[bit]) {
        b.check(false, run + ": nonzero line bit " + std::to_string(bit) + " after the last superframe");
        break;
      }
    payload_at = round_up(payload_at);
  }
  return found;
}

// Read a profile written as key lines and one row line of column:shift pairs per base row
czf::Profile read_profile_file(Bench& b, const std::string& path) {
  std::ifstream file(path);
  b.require(file.good(), "cannot open " + path);
  czf::Profile profile;
  int row = 0;
  std::string text;
  while (std::getline(file, text)) {
    if (text.empty() || text[0] == '#') continue;
    std::istringstream line(text);
    std::string key;
    line >> key;
    if (key == "z") line >> profile.z;
    else if (key == "mb") line >> profile.mb;
    else if (key == "nb") line >> profile.nb;
    else if (key == "iterations") line >> profile.iter_limit;
    else if (key == "offset") line >> profile.offset;
    else if (key == "order")
      for (int i = 0; i < 16 && line >> profile.order[i]; ++i) {
      }
    else if (key == "row") {
      b.require(row < 16, path + ": more than 16 rows");
      int column = 0;
      int shift = 0;
      char colon = 0;
      int used = 0;
      while (line >> column >> colon >> shift) {
        b.require(colon == ':' && used < 32, path + ": bad entry in row " + std::to_string(row));
        profile.entry[row][used++] = {column, shift};
      }
      profile.weight[row++] = used;
    } else {
      b.require(false, path + ": unknown line: " + text);
    }
    b.require(!line.fail() || line.eof(), path + ": unreadable line: " + text);
  }
  b.require(row == profile.mb, path + ": " + std::to_string(row) + " rows for mb " + std::to_string(profile.mb));
  int code = czf::validate(profile);
  b.require(code == czf::kValid, path + ": profile invalid in the model, code " + std::to_string(code));
  return profile;
}

const std::vector<TestCase>& tx_stop_tests() {
  static const std::vector<TestCase> tests = {
      {"tx_stops_short_n136", tx_stops_short, true, 400000, Build::kLayout},
      {"tx_stops_z17_n306", tx_stops_n306, true, 400000, Build::kLayout},
      {"tx_stops_z64_n1024", tx_stops_z64, true, 400000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
