// Long top-level runs

#include <algorithm>
#include <cstdio>
#include <deque>
#include <utility>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

// Feed a stream, wait for the model's packet count and compare
void run_stream(Bench& b, const std::vector<Llrs>& beats, size_t packets, long limit, const std::string& label) {
  b.require(b.wait_for([&] { return !b.llr.valid; }, 2000), label + ": LLR beat stuck before start");
  b.clear_records();
  start_input(b, beats);
  bool done = b.wait_for([&] { return b.pay.packets.size() >= packets; }, limit);
  b.check(done, label + ": " + std::to_string(b.pay.packets.size()) + " of " + std::to_string(packets) +
                    " packets released within " + std::to_string(limit) + " cycles");
  b.run(600);
}

// Alignment word at each of the 256 offsets in a beat

void aw_every_offset(Bench& b, int aw_len) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(32, 4, 10, 2, b.data_rng);
  czf::FramerSettings framer = framer_with_len(aw_len);

  // Tolerance 1 on the 32-bit word, because tolerance 8 lets random filler match it
  if (aw_len == 32) framer.tolerance = 1;
  b.write_framer(framer);
  use_profile(b, 1, profile, false, true);
  const long superframe_bits = 8L * profile.n();
  const int superframes = 5;
  std::printf("  AW_LEN %d, tolerance %d, Z 32, superframe of %ld bits, %d superframes per offset\n", aw_len,
              framer.tolerance, superframe_bits, superframes);

  int failed = 0;
  long packets = 0;
  for (int offset = 0; offset < kLine; ++offset) {
    int before = b.errors;
    std::string label = "AW_LEN " + std::to_string(aw_len) + " offset " + std::to_string(offset);
    Stream stream = make_stream(profile, framer, superframes, offset, LineParams(), b.data_rng);
    std::vector<Llrs> filler;
    for (int i = 0; i < 40; ++i) filler.push_back(random_llrs(kLine, 9, b.data_rng));

    // Expect every superframe whose word is complete in the stream, the last one ended by the filler
    const long stream_bits = static_cast<long>(stream.beats.size()) * kLine;
    czf::RxFramer model(profile, framer);
    for (const Llrs& beat : stream.beats) model.push_beat(beat);
    for (const Llrs& beat : filler) model.push_beat(beat);
    std::vector<Expected> want;
    czf::Stats stats;
    int located = 0;
    for (const czf::RxSuperframe& sf : model.delivered()) {
      long first_bit = sf.first_beat * kLine;
      long start = first_bit + ((offset - first_bit) % superframe_bits + superframe_bits) % superframe_bits;
      b.check(start < first_bit + kLine, label + ": model superframe starts in beat " + std::to_string(sf.first_beat));
      if (start + aw_len > stream_bits) continue;
      expect_superframe(profile, aw_len, sf.llr, located++, want, stats);
    }
    b.check(located >= superframes - framer.presync, label + ": model delivered " + std::to_string(located) +
                                                         " superframes");

    // Stream, then disable and send the filler
    b.require(b.wait_for([&] { return !b.llr.valid; }, 2000), label + ": LLR beat stuck before start");
    b.clear_records();
    start_input(b, stream.beats);
    b.wait_for([&] { return b.llr.queue.empty() && !b.llr.valid; }, 4L * static_cast<long>(stream.beats.size()) + 2000);
    b.run(200);
    b.write(kRegCtrl, 0);
    b.llr.queue.assign(filler.begin(), filler.end());
    b.wait_status(kStRxIdle, kStRxIdle, 5000, "RX_IDLE");
    b.llr.on = false;
    b.llr.queue.clear();
    b.wait_for([&] { return !b.llr.valid; }, 100);
    b.wait_for([&] { return b.pay.packets.size() >= want.size(); }, 4000);
    b.run(400);
    compare_packets(b, want, b.pay.packets, label);
    packets += static_cast<long>(b.pay.packets.size());
    failed += b.errors != before;
    if (offset % 32 == 31)
      std::printf("  offsets 0 to %d done, %d failed, %ld packets compared\n", offset, failed, packets);
  }
  target(b, "aw_offsets_failed_len" + std::to_string(aw_len), failed, "of 256 offsets", 0, false, 6);
}

void aw_every_offset_32(Bench& b, const Options&) { aw_every_offset(b, 32); }
void aw_every_offset_128(Bench& b, const Options&) { aw_every_offset(b, 128); }

// The accuracy run's own codewords, 84 from block 0 of each grid point. Slot 0 of every superframe
// carries the alignment word, so the accuracy codewords fill slots 1 to 7 and reach the decoders whole.

void accuracy_codewords(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  const int n = profile.n();
  const char* const points[] = {"2p90db", "3p00db", "3p10db", "3p20db"};
  const double decibels[] = {2.9, 3.0, 3.1, 3.2};
  const int per_point = 84;
  std::vector<Llrs> codewords;
  for (int p = 0; p < 4; ++p) {
    std::string seed = std::string("seed_accuracy_awgn_") + points[p] + "_block_0";
    std::vector<Llrs> block = czf::accuracy_channel_codewords(per_point, decibels[p], czf::seed_of(seed), nullptr);
    codewords.insert(codewords.end(), block.begin(), block.end());
  }
  const int measured = static_cast<int>(codewords.size()) / 7;
  b.require(measured * 7 == 336, "accuracy codeword count is not 336");

  // Two lead superframes for lock, the measured ones, and one more to fill the last beat
  const int lead = 2;
  const int superframes = lead + measured;
  long offset = end_offset(8L * n * superframes, framer.aw_len, b.rng);
  Llrs all = random_llrs(offset, 9, b.data_rng);
  for (int s = 0; s <= superframes; ++s) {
    std::string name = "seed_long_accuracy_superframe_" + std::to_string(s);
    Llrs head = czf::named_channel_codeword(name + "_head", 3.6, &framer);
    all.insert(all.end(), head.begin(), head.end());
    for (int c = 1; c < 8; ++c) {
      int index = (s - lead) * 7 + c - 1;
      Llrs filler;
      if (index < 0 || index >= 336) filler = czf::named_channel_codeword(name + "_" + std::to_string(c), 3.6, nullptr);
      const Llrs& cw = filler.empty() ? codewords[static_cast<size_t>(index)] : filler;
      all.insert(all.end(), cw.begin(), cw.end());
    }
  }
  std::vector<Llrs> beats = whole_beats(std::move(all), offset + 8L * n * superframes, b.data_rng);
  ModelStream want = model_stream(profile, framer, beats);

  // Every accuracy codeword must reach the model decoder unchanged apart from the -16 clamp
  b.require(want.superframes.size() >= static_cast<size_t>(measured),
            "model delivered only " + std::to_string(want.superframes.size()) + " superframes");
  int delivered = 0;
  int at_limit = 0;
  int uncorrectable = 0;
  for (size_t s = 0; s < want.superframes.size(); ++s) {
    long first_bit = want.superframes[s].first_beat * kLine;
    long start = first_bit + ((offset - first_bit) % (8L * n) + 8L * n) % (8L * n);
    int sf = static_cast<int>((start - offset) / (8L * n)) - lead;
    for (int c = 1; c < 8 && sf >= 0 && sf < measured; ++c) {
      Llrs source = codewords[static_cast<size_t>(sf * 7 + c - 1)];
      for (int& value : source) value = std::max(value, -15);
      Llrs seen(want.superframes[s].llr.begin() + static_cast<long>(c) * n,
                want.superframes[s].llr.begin() + static_cast<long>(c + 1) * n);
      b.check(seen == source, "accuracy codeword " + std::to_string(sf * 7 + c - 1) + " altered by the model framer");
      const Expected& e = want.packets[s * 8 + static_cast<size_t>(c)];
      ++delivered;
      at_limit += e.iterations == profile.iter_limit;
      uncorrectable += e.uncorrectable;
    }
  }
  b.require(delivered == 336, "model delivered " + std::to_string(delivered) + " of the 336 accuracy codewords");
  std::printf("  336 accuracy codewords in %zu delivered superframes, %d at the iteration limit, %d uncorrectable\n",
              want.superframes.size(), at_limit, uncorrectable);

  // Compare on the RTL with light backpressure
  b.llr.gap = 0.05;
  b.pay.stall = 0.1;
  run_stream(b, beats, want.packets.size(), 200000, "accuracy codewords");
  int bad = compare_packets(b, want.packets, b.pay.packets, "accuracy codewords");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "accuracy codewords");
  std::printf("  %zu packets compared bit for bit, %d differ\n", want.packets.size(), bad);
  target(b, "accuracy_codewords_differing", bad, "packets", 0, false, 6);
}

// A thousand superframes at a sign-bit error rate of 2e-2, compared as they stream

void no_false_loss(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  const int lead = framer.presync;
  const int measured = 1000;
  const int superframes = lead + measured;
  const long superframe_bits = 8L * profile.n();
  long offset = end_offset(superframe_bits * superframes, framer.aw_len, b.rng);
  LineParams params;
  params.sign_errors = 2e-2;
  std::printf("  default code, %d superframes after %d lead superframes, sign-bit error rate %g\n", measured, lead,
              params.sign_errors);

  // Stream without keeping the input, and compare packets as they leave
  czf::RxFramer model(profile, framer);
  czf::Stats stats;
  std::deque<Expected> expected;
  long compared = 0;
  int index = 0;
  b.llr.keep = false;
  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegCtrl, 2);
  b.llr.on = true;
  Llrs carry = random_llrs(offset, 9, b.data_rng);
  long sent_bits = 0;
  const long stream_bits = offset + superframe_bits * superframes;
  auto settle = [&]() {
    for (const czf::RxSuperframe& sf : model.delivered()) {
      std::vector<Expected> packets;
      expect_superframe(profile, framer.aw_len, sf.llr, index++, packets, stats);
      ++stats.superframes;
      stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
      expected.insert(expected.end(), packets.begin(), packets.end());
    }
    model.delivered().clear();
    size_t matched = 0;
    while (matched < b.pay.packets.size() && !expected.empty()) {
      compare_one(b, expected.front(), b.pay.packets[matched], "long run", static_cast<size_t>(compared++));
      expected.pop_front();
      ++matched;
    }
    b.pay.packets.erase(b.pay.packets.begin(), b.pay.packets.begin() + static_cast<long>(matched));
  };

  for (int s = 0; s <= superframes; ++s) {
    Bits payload(8L * profile.k() - framer.aw_len);
    for (auto& bit : payload) bit = static_cast<uint8_t>(b.data_rng.bit());
    Llrs llr = line_llrs(czf::tx_superframe(profile, framer, payload), params, 0.8, b.data_rng);
    carry.insert(carry.end(), llr.begin(), llr.end());

    // Send whole beats, and end the stream at the beat after the last measured superframe
    size_t whole = carry.size() / kLine * kLine;
    if (s == superframes) whole = static_cast<size_t>((stream_bits + kLine - 1) / kLine * kLine - sent_bits);
    for (size_t at = 0; at < whole; at += kLine) {
      Llrs beat(carry.begin() + static_cast<long>(at), carry.begin() + static_cast<long>(at + kLine));
      model.push_beat(beat);
      b.llr.queue.push_back(std::move(beat));
    }
    carry.erase(carry.begin(), carry.begin() + static_cast<long>(whole));
    sent_bits += static_cast<long>(whole);
    b.require(b.wait_for([&] { return b.llr.queue.size() < 64; }, 200000), "LLR input stopped at superframe " +
                                                                              std::to_string(s));
    settle();
    if (s % 100 == 0)
      std::printf("  superframe %d of %d sent, %ld codewords compared, cycle %ld\n", s, superframes, compared, b.cycle);
    std::fflush(stdout);
  }

  // Drain and compare the rest
  b.wait_for([&] { return b.llr.queue.empty() && !b.llr.valid; }, 200000);
  size_t left = expected.size() + model.delivered().size() * 8;
  b.wait_for([&] { return b.pay.packets.size() >= left; }, 100000);
  b.run(600);
  settle();
  b.check(expected.empty() && b.pay.packets.empty(),
          "long run: " + std::to_string(expected.size()) + " expected and " + std::to_string(b.pay.packets.size()) +
              " released packets left unmatched");
  stats.lock_losses = static_cast<uint64_t>(model.loss_count());
  RegStats seen = b.read_stats();
  b.compare_stats(reg_stats_of(stats), seen, "long run");
  uint32_t status = b.read(kRegStatus);
  uint32_t causes = b.read(kRegIrqStatus);
  b.check((status & kStLocked) != 0, "not locked at the end of the run, STATUS " + hex(status));
  b.check((causes & kIrqLockLost) == 0, "LOCK_LOST set during the run, IRQ_STATUS " + hex(causes));
  std::printf("  %u superframes delivered, %ld codewords compared, model lock losses %ld\n", seen.superframes,
              compared, model.loss_count());
  target(b, "superframes_delivered_at_2e-2", seen.superframes, "superframes", measured, true, 6);
  target(b, "false_lock_losses_at_2e-2", seen.lock_losses, "losses", 0, false, 6);
}

}  // namespace

const std::vector<TestCase>& long_tests() {
  static const std::vector<TestCase> tests = {
      {"long_aw_offsets_32", aw_every_offset_32, false, 100000, Build::kLayout},
      {"long_aw_offsets_128", aw_every_offset_128, false, 100000, Build::kLayout},
      {"long_accuracy_codewords", accuracy_codewords, false, 40000, Build::kFull},
      {"long_no_false_loss", no_false_loss, false, 80000, Build::kFull},
  };
  return tests;
}

}  // namespace top_tb
