// Transmit stops with a slow payload source

#include <algorithm>
#include <cstdio>
#include <fstream>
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

// Cycles a stop may take after the clear. The side must finish at most the rest of one
// superframe, which needs up to pay_beats payload beats and line_beats line beats. The
// bound is twice the mean time the source and the line take for those, one after the
// other, plus 200 cycles for the pipeline and the STATUS reads.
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

// Same wait without failing, for a stop that may need payload the dry source holds back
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

  b.clear_records();
  const long offered_base = b.txp.offered;
  b.txp.gap = kSourceGap;
  b.txp.on = true;
  std::vector<long> starts;
  long payload_at = 0;
  double worst = 0;
  int at_once = 0;
  int required = 0;
  for (int stop = 0; stop < stops; ++stop) {
    const bool stalled = stop % 2 == 1;
    const StopPoint point = static_cast<StopPoint>((stop / 2) % kStopPoints);
    b.txc.stall = stalled ? kLineStall : 0.0;
    const long begin = static_cast<long>(b.txc.line.size());
    starts.push_back(begin);

    // Give a dry source exactly the payload of whole superframes, counted before the enable
    long whole = static_cast<long>(below(rng, 3));
    long dry_beats = 0;
    bool strict = false;
    if (point == kDrySource) {
      while (round_up(payload_at + (whole + 1) * payload_bits) < (b.txp.offered - offered_base) * kLine) ++whole;
      long sf_end = payload_at + (whole + 1) * payload_bits;
      dry_beats = (sf_end + kLine - 1) / kLine;
      b.txp.limit = offered_base + dry_beats;

      // The next superframe can form no line bits when the payload left over in the last beat
      // falls short of what its first line beat holds, unless that beat holds only alignment bits.
      // The stop must then come at once.
      long next_offset = (begin + (whole + 1) * sf_bits) % kLine;
      long first_beat_bits = kLine - next_offset;
      long first_beat_payload = 0;
      for (long bit = 0; bit < first_beat_bits; ++bit) {
        long in_codeword = bit % profile.n();
        bool alignment = bit < framer.aw_len;
        if (in_codeword < profile.k() && !alignment) ++first_beat_payload;
      }
      long left_over = dry_beats * kLine - sf_end;
      strict = next_offset + framer.aw_len < kLine && left_over < first_beat_payload;
      required += strict ? 1 : 0;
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

    // Clear the enable and wait for TX_IDLE within the bound
    b.write(kRegCtrl, 0);
    long bound = stop_bound(pay_beats, line_beats, stalled);
    long start = b.cycle;
    if (point == kDrySource) {
      // Let the payload in again when the stop waits for it
      long line_bound = stop_bound(0, line_beats, stalled);
      if (idle_within(b, line_bound)) {
        ++at_once;
        bound = line_bound;
      } else {
        b.check(!strict, "stop " + std::to_string(stop + 1) + " waited for payload of a superframe that had no line bits");
        b.txp.limit = -1;
        wait_tx_idle(b, bound);
        bound += line_bound;
      }
    } else {
      wait_tx_idle(b, bound);
    }
    long took = b.cycle - start;
    b.txp.limit = -1;
    worst = std::max(worst, static_cast<double>(took) / static_cast<double>(bound));
    long count = marks_from(b, begin);
    std::printf("  stop %d, %s, line %s: idle after %ld cycles (bound %ld), %ld superframes in the run\n", stop + 1,
                (std::string(kPointNames[point]) + ", " + where).c_str(), stalled ? "stalled" : "ready", took, bound,
                count);

    // Check that nothing leaves on the line while the side is stopped
    long line_bits = static_cast<long>(b.txc.line.size());
    b.run(static_cast<long>(below(rng, 300)));
    b.check(static_cast<long>(b.txc.line.size()) == line_bits, "line beat after TX_IDLE rose");
    payload_at = round_up(payload_at + count * payload_bits);
  }
  b.txp.on = false;
  b.run(100);

  size_t superframes = check_stopped_runs(b, {&profile}, framer, starts, "stops").size();
  std::printf("  %zu superframes in %zu runs match the model, %d stops at once on a dry source (%d required), worst stop "
              "%.0f%% of its bound\n",
              superframes, starts.size(), at_once, required, 100.0 * worst);
}

void tx_stops_short(Bench& b, const Options&) {
  czf::Profile profile = make_profile(17, 4, 8, 2, b.data_rng);
  tx_stops(b, profile, 24);
}

// AW_LEN 80 leaves less payload after two whole superframes than the first line beat of the
// third needs, so some of the stops on a dry source must come at once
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
