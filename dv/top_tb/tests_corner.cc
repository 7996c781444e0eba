// Final check corner cases

#include <algorithm>
#include <cstdio>
#include <utility>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

// Codeword outcomes at the top level
enum Outcome { kEarly, kLimitCorrected, kLimitUncorrectable, kOutcomes };
const char* const kOutcomeNames[kOutcomes] = {"early stop", "limit, checks hold", "limit, uncorrectable"};

Outcome outcome_of(const czf::DecodeResult& result) {
  if (result.stop_position >= 0) return kEarly;
  return result.uncorrectable ? kLimitUncorrectable : kLimitCorrected;
}

// Width of a layer: most column blocks of the layer on one lane
int layer_width(const czf::Profile& profile, int row) {
  int lanes[8] = {};
  for (int e = 0; e < profile.weight[row]; ++e) ++lanes[profile.entry[row][e].column % 8];
  return *std::max_element(lanes, lanes + 8);
}

int total_width(const czf::Profile& profile) {
  int total = 0;
  for (int r = 0; r < profile.mb; ++r) total += layer_width(profile, r);
  return total;
}

// Profile whose layers each take every column of one lane, so the final check is as long as the
// shape allows. Row r takes the systematic columns of lane r mod 8, then the remaining columns, then
// random columns up to the row weight.
czf::Profile wide_lane_profile(int z, int mb, int nb, int row_weight, int iter_limit, czf::Rng& rng) {
  czf::Profile profile = blank_profile(z, mb, nb, iter_limit);
  const int kb = nb - mb;
  const int column_limit = std::min(8, mb);
  std::vector<std::vector<int>> rows(mb);
  std::vector<int> column_weight(nb, 0);
  auto place = [&](int row, int column) {
    rows[row].push_back(column);
    ++column_weight[column];
  };
  auto holds = [&](int row, int column) {
    return std::find(rows[row].begin(), rows[row].end(), column) != rows[row].end();
  };

  // Dual-diagonal parity part
  const int x = mb / 2;
  place(0, kb);
  place(x, kb);
  place(mb - 1, kb);
  for (int j = 0; j <= mb - 2; ++j) {
    place(j, kb + 1 + j);
    place(j + 1, kb + 1 + j);
  }

  // One whole lane per row
  for (int r = 0; r < mb; ++r)
    for (int column = r % 8; column < kb; column += 8)
      if (column_weight[column] < column_limit) place(r, column);

  // Every systematic column at least once, in the lightest row
  for (int column = 0; column < kb; ++column) {
    if (column_weight[column] > 0) continue;
    int best = 0;
    for (int r = 1; r < mb; ++r)
      if (rows[r].size() < rows[best].size()) best = r;
    place(best, column);
  }

  // Fill each row up to the row weight with random columns
  for (int r = 0; r < mb; ++r) {
    for (int tries = 0; static_cast<int>(rows[r].size()) < row_weight && tries < 4000; ++tries) {
      int column = static_cast<int>(rng.next() % static_cast<uint64_t>(kb));
      if (!holds(r, column) && column_weight[column] < column_limit) place(r, column);
    }
  }

  // Shifts, entry order and processing order
  const int a = 1 + static_cast<int>(rng.next() % static_cast<uint64_t>(z - 1));
  for (int r = 0; r < mb; ++r) {
    auto& list = rows[r];
    shuffle(list, rng);
    profile.weight[r] = static_cast<int>(list.size());
    for (size_t e = 0; e < list.size() && e < 32; ++e) {
      int column = list[e];
      int shift = static_cast<int>(rng.next() % static_cast<uint64_t>(z));
      if (column > kb) shift = 0;
      if (column == kb) shift = r == x ? 0 : a;
      profile.entry[r][e] = {column, shift};
    }
  }
  std::vector<int> order = shuffled_indices(mb, rng);
  for (int i = 0; i < mb; ++i) profile.order[i] = order[i];
  return profile;
}

// Codeword through AWGN or with small random LLRs, and the outcome the model gives it
struct Candidate {
  Llrs llr;
  Outcome outcome = kEarly;
};

Candidate draw_codeword(const czf::Profile& profile, const czf::FramerSettings& framer, bool head, czf::Rng& rng) {
  Bits info(profile.k());
  for (auto& bit : info) bit = static_cast<uint8_t>(rng.bit());
  if (head)
    for (int i = 0; i < framer.aw_len; ++i) info[i] = framer.aw[i];
  Bits codeword = czf::encode(profile, info);
  Candidate out;
  int kind = static_cast<int>(rng.next() % 3);
  if (kind == 0) {
    out.llr = random_llrs(profile.n(), 2, rng);
  } else {
    LineParams params;
    params.kind = LineParams::kAwgn;
    params.ebn0_db = 1.0 + 4.0 * rng.uniform();
    out.llr = line_llrs(codeword, params, static_cast<double>(profile.k()) / profile.n(), rng);
  }

  // Keep the alignment word readable, as the framer pins it anyway
  if (head)
    for (int i = 0; i < framer.aw_len; ++i) out.llr[i] = framer.aw[i] ? -15 : 15;
  out.outcome = outcome_of(czf::decode(profile, out.llr));
  return out;
}

// Receive stream of superframes whose codewords follow an outcome pattern
struct MixedStream {
  std::vector<Llrs> beats;
  int counts[kOutcomes] = {};
};

MixedStream mixed_stream(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer, int superframes,
                         const std::vector<Outcome>& pattern) {
  const long superframe_bits = 8L * profile.n();
  long offset = end_offset(superframe_bits * superframes, framer.aw_len, b.rng);
  Llrs all = random_llrs(offset, 9, b.data_rng);
  MixedStream out;
  size_t next = 0;
  for (int s = 0; s <= superframes; ++s) {
    for (int c = 0; c < 8; ++c) {
      Outcome want = pattern[next++ % pattern.size()];
      Candidate pick;
      int tries = 0;
      do {
        pick = draw_codeword(profile, framer, c == 0, b.data_rng);
        b.require(++tries < 20000, std::string("model found no codeword with outcome: ") + kOutcomeNames[want]);
      } while (pick.outcome != want);
      if (s < superframes) ++out.counts[want];
      all.insert(all.end(), pick.llr.begin(), pick.llr.end());
    }
  }
  out.beats = whole_beats(std::move(all), offset + superframe_bits * superframes, b.data_rng);
  return out;
}

void compare_codeword_stats(Bench& b, const RegStats& want, const RegStats& seen, const std::string& label) {
  RegStats expected = want;
  expected.superframes = seen.superframes;
  expected.aw_errors = seen.aw_errors;
  expected.lock_losses = seen.lock_losses;
  b.compare_stats(expected, seen, label);
}

void wait_released(Bench& b, size_t count, long limit, const std::string& label) {
  bool done = b.wait_for([&] { return b.pay.packets.size() >= count; }, limit);
  b.check(done, label + ": " + std::to_string(b.pay.packets.size()) + " of " + std::to_string(count) +
                    " packets released within " + std::to_string(limit) + " cycles");
  b.run(500);
}

// Cycles a packet spent between its first and last beat beyond one per beat
long held_cycles(const Packet& packet) { return packet.last_cycle - packet.first_cycle - (packet.beats - 1); }

void report_mix(const MixedStream& stream, const std::string& label) {
  std::printf("  %s: codewords sent: %d early stop, %d at the limit with every check holding, %d uncorrectable\n",
              label.c_str(), stream.counts[kEarly], stream.counts[kLimitCorrected],
              stream.counts[kLimitUncorrectable]);
}

// Uncorrectable tlast beat held by the sink

void tlast_stall_uncorrectable(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = wide_lane_profile(16, 4, 64, 32, 3, b.data_rng);
  czf::FramerSettings framer = czf::default_framer_settings();
  use_profile(b, 1, profile, false, true);
  std::printf("  profile Z 16, mb 4, nb 64, W_total %d, iteration limit %d, %d beats per packet\n",
              total_width(profile), profile.iter_limit, (profile.k() + kLine - 1) / kLine);

  // Build the stream and its expected packets
  const std::vector<Outcome> pattern = {kLimitUncorrectable, kEarly, kLimitCorrected, kLimitUncorrectable,
                                        kLimitUncorrectable, kEarly, kLimitCorrected, kEarly};
  MixedStream stream = mixed_stream(b, profile, framer, 6, pattern);
  report_mix(stream, "tlast stall");
  ModelStream want = model_stream(profile, framer, stream.beats);
  b.require(want.packets.size() >= 24, "model delivered only " + std::to_string(want.packets.size()) + " codewords");

  // Start the input with the uncorrectable cause enabled
  b.clear_records();
  b.write(kRegIrqEnable, kIrqUncorrectable);
  start_input(b, stream.beats);
  b.pay.stall = 0.1;

  // Hold the tlast beat of every uncorrectable codeword, up to eight of them
  const long hold = 400;
  int holds = 0;
  long end = b.cycle + 40L * static_cast<long>(stream.beats.size()) + 20000;
  while (b.pay.packets.size() < want.packets.size() && b.cycle < end) {
    Vtop* top = b.top();
    size_t index = b.pay.packets.size();
    bool at_tlast = top->m_axis_pay_tvalid && top->m_axis_pay_tlast;
    b.check(!(top->m_axis_pay_tvalid && !top->m_axis_pay_tlast && tuser_uncorrectable(top->m_axis_pay_tuser)),
            "packet " + std::to_string(index) + ": uncorrectable bit set before the tlast beat");
    if (!at_tlast || index >= want.packets.size() || !want.packets[index].uncorrectable || holds >= 8) {
      b.tick();
      continue;
    }
    ++holds;
    std::string label = "held packet " + std::to_string(index);
    b.pay.hold = true;
    b.check(tuser_uncorrectable(top->m_axis_pay_tuser), label + ": uncorrectable bit clear on the tlast beat");

    // Clear the cause while the beat waits, a few cycles after the previous packet's own event
    b.run(8);
    b.write(kRegIrqStatus, kIrqUncorrectable);
    b.run(hold);
    b.check(b.top()->m_axis_pay_tvalid && b.top()->m_axis_pay_tlast, label + ": tlast beat withdrawn while held");
    uint32_t status = b.read(kRegIrqStatus);
    b.check((status & kIrqUncorrectable) == 0, label + ": UNCORRECTABLE set before the tlast transfer, IRQ_STATUS " +
                                                   hex(status));
    b.check(b.top()->irq == 0, label + ": irq high before the tlast transfer");
    RegStats before = b.read_stats();
    compare_codeword_stats(b, packet_stats(profile, want.packets, 0, index), before, label + " before the transfer");

    // Let exactly this beat through, then hold again
    b.pay.hold = false;
    bool moved = b.wait_for([&] { return b.pay.packets.size() > index; }, 50);
    b.pay.hold = true;
    b.require(moved, label + ": tlast beat not taken with tready high");
    b.run(4);
    status = b.read(kRegIrqStatus);
    b.check((status & kIrqUncorrectable) != 0, label + ": UNCORRECTABLE not set after the tlast transfer, IRQ_STATUS " +
                                                   hex(status));
    b.check(b.top()->irq == 1, label + ": irq low after the tlast transfer");
    RegStats after = b.read_stats();
    compare_codeword_stats(b, packet_stats(profile, want.packets, 0, index + 1), after, label + " after the transfer");
    b.pay.hold = false;
  }
  b.check(holds >= 4, "only " + std::to_string(holds) + " uncorrectable tlast beats were held");
  wait_released(b, want.packets.size(), 20000, "tlast stall");
  compare_packets(b, want.packets, b.pay.packets, "tlast stall");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "tlast stall");
  std::printf("  %d uncorrectable tlast beats held for %ld cycles each, %zu packets compared\n", holds, hold,
              b.pay.packets.size());
}

// Final check longer than the packet

void check_outlasts(Bench& b, int mb, int nb, int row_weight, int iter_limit, double stall, const std::string& label) {
  b.reset_and_wait_ready();
  czf::Profile profile = wide_lane_profile(16, mb, nb, row_weight, iter_limit, b.data_rng);
  czf::FramerSettings framer = czf::default_framer_settings();
  use_profile(b, 2, profile, false, true);
  int widest = 0;
  for (int r = 0; r < mb; ++r) widest = std::max(widest, profile.weight[r]);
  std::printf("  profile Z 16, mb %d, nb %d, largest row weight %d, W_total %d, iteration limit %d, %d beats per packet\n",
              mb, nb, widest, total_width(profile), iter_limit, (profile.k() + kLine - 1) / kLine);

  // Mostly codewords at the limit, back to back
  const std::vector<Outcome> pattern = {kLimitUncorrectable, kLimitUncorrectable, kLimitCorrected, kEarly,
                                        kLimitUncorrectable, kLimitCorrected, kLimitUncorrectable, kLimitUncorrectable};
  MixedStream stream = mixed_stream(b, profile, framer, 8, pattern);
  report_mix(stream, label);
  ModelStream want = model_stream(profile, framer, stream.beats);
  b.require(want.packets.size() >= 40, "model delivered only " + std::to_string(want.packets.size()) + " codewords");

  // Run the stream
  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  start_input(b, stream.beats);
  b.pay.stall = stall;
  wait_released(b, want.packets.size(), 40L * static_cast<long>(stream.beats.size()) + 20000, label);
  compare_packets(b, want.packets, b.pay.packets, label);
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), label);

  // Uncorrectable cause follows the model
  bool any = std::any_of(want.packets.begin(), want.packets.end(), [](const Expected& e) { return e.uncorrectable; });
  uint32_t status = b.read(kRegIrqStatus);
  b.check(((status & kIrqUncorrectable) != 0) == any, label + ": IRQ_STATUS " + hex(status) + " with " +
                                                          (any ? "" : "no ") + "uncorrectable codeword");

  // Report how long tlast waited inside the packets
  long most = 0;
  for (const Packet& packet : b.pay.packets) most = std::max(most, held_cycles(packet));
  std::printf("  %zu packets compared, longest wait inside a packet %ld cycles\n", b.pay.packets.size(), most);
}

void check_outlasts_mb4(Bench& b, const Options&) { check_outlasts(b, 4, 64, 32, 4, 0.0, "mb 4, row weight 32"); }
void check_outlasts_mb16(Bench& b, const Options&) { check_outlasts(b, 16, 64, 24, 3, 0.0, "mb 16, nb 64"); }
void check_outlasts_one_beat(Bench& b, const Options&) { check_outlasts(b, 16, 32, 9, 2, 0.0, "mb 16, one beat"); }
void check_outlasts_stalled(Bench& b, const Options&) { check_outlasts(b, 16, 32, 9, 2, 0.3, "one beat, stalled"); }

}  // namespace

const std::vector<TestCase>& corner_tests() {
  static const std::vector<TestCase> tests = {
      {"corner_tlast_stall_uncorrectable", tlast_stall_uncorrectable, true, 80000, Build::kLayout},
      {"corner_check_outlasts_mb4", check_outlasts_mb4, true, 60000, Build::kLayout},
      {"corner_check_outlasts_mb16", check_outlasts_mb16, true, 80000, Build::kLayout},
      {"corner_check_outlasts_one_beat", check_outlasts_one_beat, true, 60000, Build::kLayout},
      {"corner_check_outlasts_stalled", check_outlasts_stalled, true, 60000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
