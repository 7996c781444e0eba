// Traffic tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <utility>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

// Shared steps

struct RxExpect {
  std::vector<Expected> packets;
  czf::Stats stats;
  std::vector<long> starts;
  std::vector<int> aw_errors;
};

long locate(long first_beat, long offset, long superframe_bits) {
  long base = first_beat * kLine;
  long phase = ((offset - base) % superframe_bits + superframe_bits) % superframe_bits;
  return phase < kLine ? base + phase : -1;
}

RxExpect expect_rx(const czf::Profile& profile, const czf::FramerSettings& framer, const std::vector<Llrs>& beats,
                   long offset = -1, size_t beat_count = SIZE_MAX) {
  czf::RxFramer model(profile, framer);
  for (size_t i = 0; i < beats.size() && i < beat_count; ++i) model.push_beat(beats[i]);
  RxExpect out;
  const long superframe_bits = 8L * profile.n();
  int index = 0;
  for (const czf::RxSuperframe& sf : model.delivered()) {
    size_t first = out.packets.size();
    expect_superframe(profile, framer.aw_len, sf.llr, index, out.packets, out.stats);
    ++out.stats.superframes;
    out.stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
    out.aw_errors.push_back(sf.aw_errors);
    long start = offset >= 0 ? locate(sf.first_beat, offset, superframe_bits) : -1;
    out.starts.push_back(start);
    if (start >= 0)
      for (int c = 0; c < 8; ++c) out.packets[first + c].last_llr_bit = start + static_cast<long>(c + 1) * profile.n() - 1;
    ++index;
  }
  out.stats.lock_losses = static_cast<uint64_t>(model.loss_count());
  return out;
}

void wait_packets(Bench& b, size_t count, long limit, long extra = 600) {
  b.wait_for([&] { return b.pay.packets.size() >= count; }, limit);
  b.run(extra);

  // Probe a stuck tail: does more input release it
  if (b.pay.packets.size() < count && b.llr.queue.empty()) {
    size_t seen = b.pay.packets.size();
    bool was_on = b.llr.on;
    b.llr.on = true;
    for (int i = 0; i < 2; ++i) b.llr.queue.push_back(random_llrs(kLine, 9, b.data_rng));
    b.run(3000);
    b.check(false, "only " + std::to_string(seen) + " of " + std::to_string(count) +
                       " packets released after the input stopped, " + std::to_string(b.pay.packets.size()) +
                       " after two more input beats");
    b.llr.on = was_on;
  }
}

// Wait until no packet has left for a while
void wait_output_quiet(Bench& b, long quiet, long limit) {
  long end = b.cycle + limit;
  size_t count = b.pay.packets.size();
  long last_change = b.cycle;
  while (b.cycle - last_change < quiet) {
    b.require(b.cycle < end, "payload output never went quiet");
    b.tick();
    if (b.pay.packets.size() != count || b.pay.current.beats != 0) {
      count = b.pay.packets.size();
      last_change = b.cycle;
    }
  }
}

// Wait until the LLR source has nothing more to send for a while
void wait_llr_drained(Bench& b, long quiet, long limit) {
  long end = b.cycle + limit;
  long last_change = b.cycle;
  size_t last_taken = b.llr.taken.size();
  while (b.cycle - last_change < quiet) {
    b.require(b.cycle < end, "LLR input never drained");
    b.tick();
    if (b.llr.taken.size() != last_taken || !b.llr.queue.empty() || b.llr.valid) {
      last_taken = b.llr.taken.size();
      last_change = b.cycle;
    }
  }
}

// Small profile that the layout configuration can decode
czf::Profile small_profile(Bench& b) { return make_profile(64, 4, 24, 2, b.data_rng); }

// The default code, or a loaded small profile on both sides where the default cannot be decoded
czf::Profile end_to_end_profile(Bench& b) {
  if (!kLayoutBuild) return czf::default_profile();
  czf::Profile profile = small_profile(b);
  use_profile(b, 1, profile, true, true);
  return profile;
}

void backpressure(Bench& b, bool on) {
  b.txp.gap = on ? 0.1 : 0.0;
  b.txc.stall = on ? 0.15 : 0.0;
  b.llr.gap = on ? 0.1 : 0.0;
  b.pay.stall = on ? 0.2 : 0.0;
}

// Transmit to receive through the line model, both sides on
void loopback(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer, const LineParams& params,
              int superframes, bool stalls, const std::string& label) {
  backpressure(b, stalls);
  b.require(b.wait_for([&] { return !b.llr.valid; }, 2000), label + ": LLR beat stuck before start");
  b.clear_records();
  b.loop.on = true;
  b.loop.params = params;
  b.loop.rate = static_cast<double>(profile.k()) / profile.n();
  const long checked_bits = 8L * profile.n() * superframes;
  long offset = end_offset(checked_bits, framer.aw_len, b.rng);
  b.loop.pending = random_llrs(offset, 9, b.data_rng);
  b.loop.limit = (offset + checked_bits + kLine - 1) / kLine * kLine - offset;
  b.write(kRegCtrl, 3);

  // One superframe more than checked, so the last line beat is not held for payload
  long per_superframe = 8L * profile.k() - framer.aw_len;
  b.txp.limit = b.txp.offered - (b.txp.valid ? 1 : 0) + ((superframes + 1) * per_superframe + kLine - 1) / kLine;
  b.txp.on = true;
  b.llr.on = true;
  long budget = 4000L + 12L * superframes * (8L * profile.n() / kLine + 40);
  b.require(b.wait_for([&] { return b.txp.offered >= b.txp.limit && !b.txp.valid; }, budget),
            label + ": transmit side stopped taking payload after " + std::to_string(b.txp.taken.size() / kLine) +
                " beats");
  wait_llr_drained(b, 400, budget);

  // Transmit line against the model
  b.check(!b.txc.marks.empty() && b.txc.marks.front() == 0, label + ": first superframe does not start at line bit 0");
  TxCheck tx = check_tx_line(b, {&profile}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                             static_cast<long>(b.txc.line.size()), label + " tx");
  b.check(tx.superframes >= superframes, label + ": only " + std::to_string(tx.superframes) + " superframes on the line");

  // Receive payload and statistics against the model
  RxExpect want = expect_rx(profile, framer, b.llr.taken);
  b.check(want.packets.size() >= 8u * static_cast<size_t>(superframes - framer.presync - 1),
          label + ": model delivered only " + std::to_string(want.packets.size()) + " codewords");
  wait_packets(b, want.packets.size(), 12000);
  compare_packets(b, want.packets, b.pay.packets, label + " rx");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), label);
  std::printf("  %s: %d superframes on the line, %zu codewords delivered\n", label.c_str(), tx.superframes,
              b.pay.packets.size());
}

// Stream of whole superframes behind offset bits, cut at the end of the beat that holds the last one
Stream stream_of(Llrs all, long offset, long superframe_bits, int superframes, czf::Rng& rng) {
  Stream stream;
  stream.offset = offset;
  stream.beats = whole_beats(std::move(all), offset + superframe_bits * superframes, rng);
  stream.superframe_bits = superframe_bits;
  return stream;
}

// Receive-only run of a constructed stream
RxExpect receive(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer, const Stream& stream,
                 const std::string& label, long limit = -1) {
  b.require(b.wait_for([&] { return !b.llr.valid; }, 2000), label + ": LLR beat stuck before start");
  b.clear_records();
  start_input(b, stream.beats);
  RxExpect want = expect_rx(profile, framer, stream.beats, stream.offset);
  if (limit < 0) limit = 2 * static_cast<long>(stream.beats.size()) + 10000;
  wait_packets(b, want.packets.size(), limit);
  compare_packets(b, want.packets, b.pay.packets, label);
  return want;
}

// End to end, default profile

void e2e_noiseless(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  loopback(b, czf::default_profile(), czf::default_framer_settings(), noiseless(), 5, true, "noiseless");
}

void e2e_awgn(Bench& b, const Options& options) {
  b.reset_and_wait_ready();
  loopback(b, czf::default_profile(), czf::default_framer_settings(), awgn(3.6), options.long_run ? 12 : 5, true,
           "awgn 3.6 dB");
}

void e2e_layout(Bench& b, const Options& options) {
  b.reset_and_wait_ready();
  czf::Profile profile = small_profile(b);
  use_profile(b, 1, profile, true, true);
  loopback(b, profile, czf::default_framer_settings(), awgn(3.8), options.long_run ? 24 : 8, true, "Z 64 awgn 3.8 dB");
}

// Throughput and latency at 8 iterations

struct RateRun {
  RxExpect want;
  std::vector<long> latency;
};

// Cycles from the input beat that holds each codeword's last LLR to its last payload beat
std::vector<long> latencies(const Bench& b, const RxExpect& want) {
  std::vector<long> latency;
  size_t count = std::min(want.packets.size(), b.pay.packets.size());
  for (size_t i = 0; i < count; ++i) {
    long bit = want.packets[i].last_llr_bit;
    if (bit < 0 || bit / kLine >= static_cast<long>(b.llr.cycles.size())) continue;
    latency.push_back(b.pay.packets[i].last_cycle - b.llr.cycles[bit / kLine]);
  }
  return latency;
}

RateRun nonconverging(Bench& b, bool paced, int superframes, const std::string& label) {
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  long offset = end_offset(8L * profile.n() * superframes, framer.aw_len, b.rng);
  Stream stream = make_stream(profile, framer, superframes, offset, random_small(2), b.data_rng);
  if (paced) {
    b.llr.pace_period = 44;
    b.llr.pace_active = 40;
  }
  RateRun run;
  run.want = receive(b, profile, framer, stream, label);
  for (const Expected& e : run.want.packets)
    b.check(e.iterations == profile.iter_limit, label + ": model codeword converged, the input is not hard enough");
  run.latency = latencies(b, run.want);
  return run;
}

// Payload rate from the first to the 64th packet
double throughput_gbps(Bench& b, const RateRun& run) {
  b.require(b.pay.packets.size() >= 64 && run.want.packets.size() >= 64, "fewer than 64 codewords delivered");
  long bits = 0;
  for (size_t i = 1; i < 64; ++i) bits += static_cast<long>(run.want.packets[i].bits.size()) -
                                          (kLine - run.want.packets[i].last_bits);
  long cycles = b.pay.packets[63].last_cycle - b.pay.packets[0].last_cycle;
  return static_cast<double>(bits) / (static_cast<double>(cycles) * kClockNs);
}

long worst_latency(Bench& b, const RateRun& run) {
  b.require(run.latency.size() >= 64, "latency measured on fewer than 64 codewords");
  return *std::max_element(run.latency.begin(), run.latency.begin() + 64);
}

void target_throughput(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  RateRun run = nonconverging(b, false, 11, "full-rate input");
  target(b, "throughput", throughput_gbps(b, run), "Gb/s", 100.0, true);
  if (run.latency.size() >= 64)
    std::printf("  latency at the full input rate: worst %ld cycles over the first 64 codewords\n",
                worst_latency(b, run));
}

void target_latency(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  RateRun run = nonconverging(b, true, 11, "125 Gb/s input");
  target(b, "latency", static_cast<double>(worst_latency(b, run)), "cycles", 320, false);
}

// Default codewords corrected in their last iteration with a layer flag still clear

RateRun late_corrected(Bench& b, bool paced, const std::string& label) {
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();

  // Read the seeds chosen by the model search
  const char* path = "dv/tests/cases/late_corrected_default.txt";
  FILE* file = std::fopen(path, "r");
  b.require(file != nullptr, std::string("cannot open ") + path);
  double ebn0_db = 0;
  std::vector<std::string> first;
  std::vector<std::string> other;
  char line[256];
  while (std::fgets(line, sizeof line, file)) {
    char kind[32];
    char value[200];
    if (line[0] == '#' || std::sscanf(line, "%31s %199s", kind, value) != 2) continue;
    std::string key = kind;
    if (key == "ebn0_db") ebn0_db = std::atof(value);
    else if (key == "first") first.push_back(value);
    else if (key == "other") other.push_back(value);
    else b.require(false, std::string(path) + ": unknown line " + line);
  }
  std::fclose(file);
  b.require(ebn0_db > 0 && first.size() >= 9 && other.size() >= 63, std::string(path) + ": too few seeds");

  // Regenerate each codeword and have the model confirm it
  std::vector<Llrs> firsts;
  std::vector<Llrs> others;
  for (const std::string& name : first) firsts.push_back(czf::named_channel_codeword(name, ebn0_db, &framer));
  for (const std::string& name : other) others.push_back(czf::named_channel_codeword(name, ebn0_db, nullptr));
  for (size_t i = 0; i < 9; ++i) b.require(czf::late_corrected(profile, firsts[i]), first[i] + " is not late-corrected");
  for (size_t i = 0; i < 63; ++i) b.require(czf::late_corrected(profile, others[i]), other[i] + " is not late-corrected");

  // Two lead superframes for lock, then nine of late codewords, the first eight measured
  const int n = profile.n();
  const int superframes = 11;
  long offset = end_offset(8L * n * superframes, framer.aw_len, b.rng);
  Llrs all = random_llrs(offset, 9, b.data_rng);
  for (int s = 0; s <= superframes; ++s) {
    int delivered = (s + 7) % 9;
    const Llrs& head = firsts[static_cast<size_t>(delivered)];
    all.insert(all.end(), head.begin(), head.end());
    for (int c = 1; c < 8; ++c) {
      const Llrs& cw = others[static_cast<size_t>(delivered * 7 + c - 1)];
      all.insert(all.end(), cw.begin(), cw.end());
    }
  }
  Stream stream = stream_of(std::move(all), offset, 8L * n, superframes, b.data_rng);
  if (paced) {
    b.llr.pace_period = 44;
    b.llr.pace_active = 40;
  }

  RateRun run;
  run.want = receive(b, profile, framer, stream, label);
  b.require(run.want.packets.size() >= 64, label + ": model delivered only " +
                                               std::to_string(run.want.packets.size()) + " codewords");
  for (size_t i = 0; i < 64; ++i)
    b.check(run.want.packets[i].iterations == profile.iter_limit && !run.want.packets[i].uncorrectable,
            label + ": delivered codeword " + std::to_string(i) + " is not the late codeword placed there");
  run.latency = latencies(b, run.want);
  return run;
}

void target_throughput_late(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  RateRun run = late_corrected(b, false, "late-corrected, full-rate input");
  target(b, "throughput_late", throughput_gbps(b, run), "Gb/s", 100.0, true);
}

void target_latency_late(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  RateRun run = late_corrected(b, true, "late-corrected, 125 Gb/s input");
  target(b, "latency_late", static_cast<double>(worst_latency(b, run)), "cycles", 320, false);
}

// Bit-exact run on the accuracy channel

void accuracy_bit_exact(Bench& b, const Options& options) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  const int count = options.long_run ? 336 : 40;
  const double ebn0_db = 3.0;
  std::vector<Bits> info;
  std::vector<Llrs> codewords =
      czf::accuracy_channel_codewords(count, ebn0_db, czf::seed_of("seed_accuracy_3p0db"), &info);

  // Two lead superframes for lock, then the channel codewords
  const int n = profile.n();
  int superframes = 2 + (count + 7) / 8;
  long offset = end_offset(8L * n * superframes, framer.aw_len, b.rng);
  Llrs all = random_llrs(offset, 9, b.data_rng);
  for (int s = 0; s <= superframes; ++s)
    for (int c = 0; c < 8; ++c) {
      const Llrs& source = codewords[(static_cast<size_t>(s) * 8 + c + count - 16) % count];
      Llrs cw = source;
      if (c == 0)
        for (int i = 0; i < framer.aw_len; ++i) cw[i] = framer.aw[i] ? -15 : 15;
      all.insert(all.end(), cw.begin(), cw.end());
    }
  Stream stream = stream_of(std::move(all), offset, 8L * n, superframes, b.data_rng);
  b.llr.gap = 0.05;
  b.pay.stall = 0.1;
  RxExpect want = receive(b, profile, framer, stream, "accuracy channel");
  int hard = 0;
  for (const Expected& e : want.packets) hard += e.iterations > 1;
  std::printf("  %zu codewords at %.1f dB compared bit for bit, %d needed more than one iteration\n",
              want.packets.size(), ebn0_db, hard);
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "accuracy channel");
}

// Lock at a sign error rate of 2e-2

void lock_sign_errors(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  const long superframe_bits = 8L * profile.n();
  int superframes = 6;
  long pad = static_cast<long>(b.rng.next() % static_cast<uint64_t>(framer.aw_len));
  long cut = (superframe_bits * superframes + pad) % kLine +
             kLine * static_cast<long>(b.rng.next() % static_cast<uint64_t>(superframe_bits / kLine - 1));
  if (cut == 0) cut = kLine;
  LineParams params;
  params.sign_errors = 2e-2;
  Stream stream = make_stream(profile, framer, superframes, 0, params, b.data_rng, cut);
  stream.offset = superframe_bits - cut;
  RxExpect want = receive(b, profile, framer, stream, "sign errors 2e-2");
  b.require(!want.starts.empty() && want.starts.front() >= 0, "model never locked");
  double superframes_to_lock =
      static_cast<double>(want.starts.front() + framer.aw_len) / static_cast<double>(superframe_bits);
  target(b, "lock_time_ser_2e-2", superframes_to_lock, "superframes", 4, false);
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "sign errors");
}

// Alignment word at every bit offset

void aw_offsets(Bench& b, int aw_len, int stride) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(32, 4, 10, 2, b.data_rng);
  czf::FramerSettings framer = framer_with_len(aw_len);

  // A 32-bit word with tolerance 8 matches random data too often to lock quickly
  if (aw_len == 32) framer.tolerance = 1;
  b.write_framer(framer);
  use_profile(b, 1, profile, false, true);
  int failures = 0;
  for (int offset = 0; offset < kLine; offset += stride) {
    int before = b.errors;
    Stream stream = make_stream(profile, framer, 5, offset, noiseless(), b.data_rng);
    RxExpect want = receive(b, profile, framer, stream, "offset " + std::to_string(offset), 3000);
    b.check(!want.packets.empty(), "model did not lock at offset " + std::to_string(offset));

    // Stop with filler so the superframe in progress can end
    b.write(kRegCtrl, 0);
    for (int i = 0; i < 40; ++i) b.llr.queue.push_back(random_llrs(kLine, 9, b.data_rng));
    b.wait_status(kStRxIdle, kStRxIdle, 5000, "RX_IDLE");
    b.llr.on = false;
    b.llr.queue.clear();
    b.wait_for([&] { return !b.llr.valid; }, 100);
    wait_output_quiet(b, 400, 20000);
    failures += b.errors != before;
  }
  std::printf("  AW_LEN %d: %d offsets failed\n", aw_len, failures);
}

void aw_offsets_32(Bench& b, const Options& options) { aw_offsets(b, 32, options.long_run ? 1 : 37); }
void aw_offsets_128(Bench& b, const Options& options) { aw_offsets(b, 128, options.long_run ? 1 : 37); }

// All cores finish while the output is stalled

void output_stalled(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  Stream stream =
      make_stream(profile, framer, 6, end_offset(6L * 8 * profile.n(), framer.aw_len, b.rng), awgn(3.4), b.data_rng);
  b.pay.hold = true;
  b.clear_records();
  start_input(b, stream.beats);
  RxExpect want = expect_rx(profile, framer, stream.beats, stream.offset);
  b.run(6000);
  b.check(b.pay.packets.empty(), "packets left while the output was stalled");
  b.check(!b.llr.queue.empty() || b.llr.valid, "input never stalled while the output was held");
  b.pay.hold = false;
  b.pay.stall = 0.3;
  wait_packets(b, want.packets.size(), 30000);
  compare_packets(b, want.packets, b.pay.packets, "after the stall");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "after the stall");
}

// Small and wide profiles end to end

void z17_shift16(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(17, 4, 16, 2, b.data_rng);
  profile.entry[0][0].shift = profile.entry[0][0].column < 12 ? 16 : profile.entry[0][0].shift;
  for (int r = 0; r < profile.mb; ++r)
    for (int e = 0; e < profile.weight[r]; ++e)
      if (profile.entry[r][e].column < 12 && e == 0) profile.entry[r][e].shift = 16;
  use_profile(b, 1, profile, true, true);
  loopback(b, profile, czf::default_framer_settings(), awgn(4.0), 6, true, "Z 17");
}

void row_weight_32(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = row_weight_32_profile(b.data_rng);
  b.require(profile.weight[0] == 32, "row weight 32 profile has row weight " + std::to_string(profile.weight[0]));
  use_profile(b, 2, profile, true, true);
  loopback(b, profile, czf::default_framer_settings(), awgn(4.0), 6, true, "row weight 32");
}

void zero_llrs(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  LineParams params;
  params.kind = LineParams::kZero;
  Stream stream =
      make_stream(profile, framer, 4, end_offset(4L * 8 * profile.n(), framer.aw_len, b.rng), params, b.data_rng);
  RxExpect want = receive(b, profile, framer, stream, "zero LLRs");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "zero LLRs");
}

// Line rate

czf::Profile rate_profile(Bench& b, int z) {
  if (z == 256) return czf::default_profile();
  int nb = z == 17 ? 20 : (z == 100 ? 12 : 16);
  return make_profile(z, 4, nb, 2, b.data_rng);
}

void tx_rate(Bench& b, const czf::Profile& profile, long line_beats, const std::string& label) {
  if (profile.z != 256) use_profile(b, 1, profile, true, false);
  czf::FramerSettings framer = czf::default_framer_settings();
  b.clear_records();
  b.write(kRegCtrl, 1);
  b.txp.on = true;
  b.require(b.wait_for([&] { return static_cast<long>(b.txc.cycles.size()) >= line_beats; }, 20L * line_beats + 2000),
            "line stopped after " + std::to_string(b.txc.cycles.size()) + " beats");

  // Busy cycles from the first line beat on, payload offered throughout
  long first = b.txc.cycles.front();
  long span = b.txc.cycles.back() - first + 1;
  double busy = static_cast<double>(b.txc.cycles.size()) / static_cast<double>(span);
  target(b, "tx_line_busy_" + label, busy, "of cycles", 1.0, true);
  b.txp.on = false;
  b.run(4);
  TxCheck check = check_tx_line(b, {&profile}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                                static_cast<long>(b.txc.line.size()), label);
  std::printf("  %d superframes checked against the model\n", check.superframes);
}

void tx_rate(Bench& b, int z) {
  b.reset_and_wait_ready();
  czf::Profile profile = rate_profile(b, z);
  tx_rate(b, profile, 3L * 8 * profile.n() / kLine + 8, "z" + std::to_string(z));
}

// Line busy fraction over 4,000 cycles after two superframes, with payload offered every cycle.
// The line is always ready, so every cycle with m_axis_txc_tvalid high is a transfer.
void tx_rate_window(Bench& b, const czf::Profile& profile, const czf::FramerSettings& framer, const std::string& label) {
  b.clear_records();
  b.write(kRegCtrl, 1);
  b.txp.on = true;
  const size_t warm_beats = 2 * 8 * static_cast<size_t>(profile.n()) / kLine;
  b.require(b.wait_for([&] { return b.txc.cycles.size() >= warm_beats; }, 20000), "line never started");
  const long window = 4000;
  long start = b.cycle;
  size_t before = b.txc.cycles.size();
  b.run(window);
  double busy = static_cast<double>(b.txc.cycles.size() - before) / static_cast<double>(window);
  std::printf("  AW_LEN %d: window from cycle %ld, %zu line beats in %ld cycles\n", framer.aw_len, start,
              b.txc.cycles.size() - before, window);
  target(b, "tx_line_busy_" + label, busy, "of cycles", 1.0, true);
  b.txp.on = false;
  b.run(4);
  TxCheck check = check_tx_line(b, {&profile}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                                static_cast<long>(b.txc.line.size()), label);
  std::printf("  %d superframes checked against the model\n", check.superframes);
}

// Z 17, nb 20 at the shortest and the longest alignment word
void tx_rate_z17(Bench& b, const Options&) {
  czf::Profile profile = rate_profile(b, 17);
  for (int aw_len : {32, 128}) {
    b.reset_and_wait_ready();
    czf::FramerSettings framer = framer_with_len(aw_len);
    b.write_framer(framer);
    use_profile(b, 1, profile, true, false);
    tx_rate_window(b, profile, framer, "z17_aw" + std::to_string(aw_len));
  }
}
void tx_rate_z64(Bench& b, const Options&) { tx_rate(b, 64); }
void tx_rate_z100(Bench& b, const Options&) { tx_rate(b, 100); }
void tx_rate_z256(Bench& b, const Options&) { tx_rate(b, 256); }

// Codeword shorter than a line beat, longer than half of one
void tx_rate_z17_n136(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(17, 4, 8, 2, b.data_rng);
  tx_rate(b, profile, 32L * 8 * profile.n() / kLine, "z17_n136");
}

// Profile of one line beat's half, as the transmit unit gives it (Z 16, nb 8, n 128)
czf::Profile n128_profile() {
  czf::Profile profile;
  profile.z = 16;
  profile.mb = 4;
  profile.nb = 8;
  profile.iter_limit = 8;
  profile.offset = 1;
  const std::vector<std::vector<czf::Entry>> rows = {
      {{0, 3}, {2, 11}, {4, 5}, {5, 0}},
      {{1, 7}, {3, 14}, {4, 0}, {5, 0}, {6, 0}},
      {{0, 9}, {3, 2}, {6, 0}, {7, 0}},
      {{1, 12}, {2, 6}, {4, 5}, {7, 0}},
  };
  for (int r = 0; r < 4; ++r) {
    profile.order[r] = r;
    profile.weight[r] = static_cast<int>(rows[r].size());
    for (size_t e = 0; e < rows[r].size(); ++e) profile.entry[r][e] = rows[r][e];
  }
  return profile;
}

void tx_rate_z16_n128(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = n128_profile();
  czf::FramerSettings framer = framer_with_len(48);
  b.write_framer(framer);
  use_profile(b, 1, profile, true, false);
  b.clear_records();
  b.write(kRegCtrl, 1);
  b.txp.on = true;

  // Count busy cycles over 4,000 cycles after two superframes
  const size_t warm_beats = 2 * 8 * static_cast<size_t>(profile.n()) / kLine;
  b.require(b.wait_for([&] { return b.txc.cycles.size() >= warm_beats; }, 20000), "line never started");
  const long window = 4000;
  long start = b.cycle;
  size_t before = b.txc.cycles.size();
  b.run(window);
  double busy = static_cast<double>(b.txc.cycles.size() - before) / static_cast<double>(window);
  std::printf("  window from cycle %ld, %zu line beats in %ld cycles\n", start, b.txc.cycles.size() - before,
              window);
  target(b, "tx_line_busy_z16_n128", busy, "of cycles", 1.0, true);
  b.txp.on = false;
  b.run(4);
  TxCheck check = check_tx_line(b, {&profile}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                                static_cast<long>(b.txc.line.size()), "z16_n128");
  std::printf("  %d superframes checked against the model\n", check.superframes);
}

void rx_rate(Bench& b, int z) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(z, 4, z == 64 ? 32 : 16, 2, b.data_rng);
  use_profile(b, 1, profile, false, true);
  czf::FramerSettings framer = czf::default_framer_settings();
  Stream stream = make_stream(profile, framer, 40, end_offset(40L * 8 * profile.n(), framer.aw_len, b.rng),
                              noiseless(), b.data_rng);
  RxExpect want = receive(b, profile, framer, stream, "Z " + std::to_string(z));
  b.require(!want.starts.empty() && want.starts.front() >= 0, "model never locked");

  // Input cycles from the lock superframe to the end of the stream
  long first_beat = want.starts.front() / kLine;
  long last_beat = static_cast<long>(b.llr.cycles.size()) - 1;
  b.require(last_beat > first_beat + 16, "too few beats after lock");
  double rate = static_cast<double>(last_beat - first_beat) /
                static_cast<double>(b.llr.cycles[last_beat] - b.llr.cycles[first_beat]);
  target(b, "rx_input_rate_z" + std::to_string(z), rate, "beats per cycle", 1.0, true);
}

void rx_rate_z64(Bench& b, const Options&) { rx_rate(b, 64); }
void rx_rate_z128(Bench& b, const Options&) { rx_rate(b, 128); }

// Statistics read in mid-traffic

// Packets whose last beat was released before a cycle, and in it
struct Released {
  size_t earlier = 0;
  size_t same = 0;
};

Released released_at(const Bench& b, long at) {
  Released released;
  for (const Packet& packet : b.pay.packets) {
    released.earlier += packet.last_cycle < at;
    released.same += packet.last_cycle == at;
  }
  return released;
}

void stats_snapshot(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  Stream stream =
      make_stream(profile, framer, 8, end_offset(8L * 8 * profile.n(), framer.aw_len, b.rng), awgn(3.3), b.data_rng);
  RxExpect want = expect_rx(profile, framer, stream.beats, stream.offset);
  b.clear_records();
  b.pay.stall = 0.1;
  start_input(b, stream.beats);

  int snapshots = 0;
  int inexact = 0;
  while (b.pay.packets.size() < want.packets.size() && snapshots < 40) {
    b.run(200 + static_cast<long>(b.rng.next() % 500));
    b.write(kRegCmd, 1);
    auto [earlier, same] = released_at(b, b.cycle - 1);
    RegStats seen = b.read_stats(false);
    size_t decoded = seen.decoded;
    b.check(decoded == earlier || decoded == earlier + same,
            "snapshot STAT_DECODED " + std::to_string(decoded) + " with " + std::to_string(earlier) +
                " packets released before the snapshot cycle and " + std::to_string(same) + " in it");
    RegStats expected = packet_stats(profile, want.packets, 0, decoded);
    expected.superframes = seen.superframes;
    expected.lock_losses = 0;
    uint64_t aw = 0;
    for (size_t s = 0; s < seen.superframes && s < want.aw_errors.size(); ++s) aw += want.aw_errors[s];
    expected.aw_errors = static_cast<uint32_t>(aw);
    int before_errors = b.errors;
    b.compare_stats(expected, seen, "snapshot " + std::to_string(snapshots));
    b.check(seen.superframes <= want.stats.superframes && seen.superframes * 8 + 8 >= decoded,
            "snapshot STAT_SUPERFRAMES " + std::to_string(seen.superframes) + " with " + std::to_string(decoded) +
                " codewords released");
    inexact += b.errors != before_errors;
    ++snapshots;
  }
  std::printf("  %d snapshots taken in traffic, %d inconsistent\n", snapshots, inexact);
  wait_packets(b, want.packets.size(), 100000);
  compare_packets(b, want.packets, b.pay.packets, "snapshot run");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "end of run");

  // Snapshot and clear together keep the old values, then every counter is zero
  b.write(kRegCmd, 3);
  RegStats old = b.read_stats(false);
  b.compare_stats(reg_stats_of(want.stats), old, "snapshot with clear");
  b.compare_stats(RegStats(), b.read_stats(), "after clear");
}

// Counters cleared in mid-traffic

void stats_clear(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  Stream stream =
      make_stream(profile, framer, 8, end_offset(8L * 8 * profile.n(), framer.aw_len, b.rng), awgn(3.3), b.data_rng);
  RxExpect want = expect_rx(profile, framer, stream.beats, stream.offset);
  b.clear_records();
  start_input(b, stream.beats);
  b.wait_for([&] { return b.pay.packets.size() >= 13; }, 100000);
  b.write(kRegCmd, 2);
  long at = b.cycle - 1;
  wait_packets(b, want.packets.size(), 100000);
  compare_packets(b, want.packets, b.pay.packets, "clear run");

  // Codewords released after the clear, with the one in its cycle on either side
  auto [earlier, same] = released_at(b, at);
  RegStats seen = b.read_stats();
  size_t total = want.packets.size();
  b.check(seen.decoded == total - earlier || seen.decoded == total - earlier - same,
          "STAT_DECODED " + std::to_string(seen.decoded) + " after a clear with " + std::to_string(total - earlier) +
              " codewords released later");
  size_t base = total - std::min<size_t>(seen.decoded, total);
  RegStats expected = packet_stats(profile, want.packets, base, total);
  size_t superframes = want.aw_errors.size();
  b.check(seen.superframes <= superframes, "STAT_SUPERFRAMES " + std::to_string(seen.superframes) + " after a clear");
  expected.superframes = seen.superframes;
  uint64_t aw = 0;
  for (size_t s = superframes - std::min<size_t>(seen.superframes, superframes); s < superframes; ++s)
    aw += want.aw_errors[s];
  expected.aw_errors = static_cast<uint32_t>(aw);
  b.compare_stats(expected, seen, "after a clear in traffic");
}

// Interrupts with traffic

void irq_traffic(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  b.write(kRegIrqEnable, 0);
  Stream stream = make_stream(profile, framer, 4, 50, random_small(2), b.data_rng);

  // Lock gained and uncorrectable codewords, then loss on random data
  b.clear_records();
  b.write(kRegCtrl, 2);
  b.llr.queue.assign(stream.beats.begin(), stream.beats.end());
  for (int i = 0; i < 8 * 320; ++i) b.llr.queue.push_back(random_llrs(kLine, 9, b.data_rng));
  b.llr.on = true;
  bool gained = b.wait_for([&] { return b.pay.packets.size() >= 1; }, 60000);
  b.require(gained, "no codeword delivered");
  uint32_t status = b.read(kRegIrqStatus);
  b.check(status & kIrqLockGained, "LOCK_GAINED not set: " + hex(status));
  b.check(status & kIrqUncorrectable, "UNCORRECTABLE not set after an uncorrectable codeword: " + hex(status));
  b.check(b.top()->irq == 0, "irq high with IRQ_ENABLE 0");
  b.write(kRegIrqEnable, kIrqLockGained);
  b.run(2);
  b.check(b.top()->irq == 1, "irq low with LOCK_GAINED enabled");
  b.write(kRegIrqStatus, kIrqLockGained);
  b.run(2);
  b.check(b.top()->irq == 0, "irq high after LOCK_GAINED cleared");
  b.write(kRegIrqEnable, kIrqLockLost);
  bool lost = b.wait_for([&] { return b.top()->irq == 1; }, 200000);
  b.check(lost, "irq for LOCK_LOST never rose");
  status = b.read(kRegStatus);
  b.check((status & kStLocked) == 0, "LOCKED still set after LOCK_LOST: " + hex(status));
  b.write(kRegIrqStatus, kIrqLockLost);
  b.run(2);
  b.check(b.top()->irq == 0, "irq high after LOCK_LOST cleared");
  b.write(kRegIrqEnable, kIrqUncorrectable);
  b.run(2);
  b.check(b.top()->irq == 1, "irq low with UNCORRECTABLE enabled");
  b.write(kRegIrqStatus, kIrqUncorrectable);
  b.write(kRegIrqEnable, 0);
  b.llr.on = false;
  b.llr.queue.clear();
  b.wait_for([&] { return !b.llr.valid; }, 100);
  RxExpect want = expect_rx(profile, framer, b.llr.taken, stream.offset);
  wait_packets(b, want.packets.size(), 100000);
  compare_packets(b, want.packets, b.pay.packets, "irq run");
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "irq run");
}

// Transmit profile switch with traffic

void tx_switch(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile first = czf::default_profile();
  czf::Profile second = make_profile(64, 4, 20, 2, b.data_rng);
  czf::FramerSettings framer = czf::default_framer_settings();
  b.write_profile(1, second);
  b.require(b.commit_profile(1) == czf::kValid, "profile 1 not valid");
  b.clear_records();
  backpressure(b, true);
  b.write(kRegCtrl, 1);
  b.txp.on = true;
  b.wait_for([&] { return b.txc.line.size() > static_cast<size_t>(8 * first.n() + 3000); }, 40000);

  // Request, then a second request while the first is pending
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegTxSelect, 1);
  long requested_bit = static_cast<long>(b.txc.line.size());
  uint32_t status = b.read(kRegStatus);
  bool pending = status & kStTxSwitchPending;
  if (pending) {
    b.check(tx_pending_of(status) == 1, "TX_PENDING: " + hex(status));
    ApbResult again = b.apb(true, kRegTxSelect, 0);
    b.check(again.error, "second transmit select while pending not refused");
    b.check(b.read(kRegSelectStatus) == 3, "SELECT_STATUS after a select while pending");
    b.write_refused(profile_reg(1, kProfZ), 16);
    b.write_refused(profile_reg(1, kProfCommit), 1);
    b.check(b.read(kRegTxSelect) == 1, "TX_SELECT does not read the pending profile");
  } else {
    b.check(false, "transmit switch completed before a superframe boundary could pass");
  }
  b.wait_status(kStTxSwitchPending, 0, 60000, "transmit switch");
  b.check(b.read(kRegIrqStatus) & kIrqTxSwitchDone, "TX_SWITCH_DONE not set");
  long switched_bits = static_cast<long>(b.txc.line.size());
  b.wait_for([&] { return b.txc.line.size() > static_cast<size_t>(switched_bits + 3 * 8 * second.n()); }, 60000);
  b.txp.on = false;
  b.run(20);

  // Old profile up to the boundary after the request, new one after it
  TxCheck check = check_tx_line(b, {&first, &second}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                                static_cast<long>(b.txc.line.size()), "switch");
  long boundary = -1;
  for (size_t i = 0; i + 1 < b.txc.marks.size(); ++i)
    if (b.txc.marks[i + 1] - b.txc.marks[i] == 8L * second.n()) {
      boundary = b.txc.marks[i];
      break;
    }
  long expected_boundary = -1;
  for (long mark : b.txc.marks)
    if (mark > requested_bit) {
      expected_boundary = mark;
      break;
    }
  b.check(boundary >= 0, "no superframe of the new profile on the line");
  b.check(boundary == expected_boundary, "new profile starts at line bit " + std::to_string(boundary) +
                                             ", first boundary after the request is " + std::to_string(expected_boundary));
  std::printf("  %d superframes checked across the switch at line bit %ld\n", check.superframes, boundary);
}

// Receive profile switch with traffic

void pin_superframe(const czf::FramerSettings& framer, const Llrs& source, long start, long length, Llrs& out,
                    int& aw_errors) {
  out.assign(source.begin() + start, source.begin() + start + length);
  aw_errors = 0;
  for (int i = 0; i < framer.aw_len; ++i) {
    int sign = out[i] < 0;
    aw_errors += sign != framer.aw[i];
    out[i] = framer.aw[i] ? -15 : 15;
  }
  for (long i = framer.aw_len; i < length; ++i)
    if (out[i] == -16) out[i] = -15;
}

void rx_switch(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile first = czf::default_profile();
  czf::Profile second = make_profile(64, 4, 24, 2, b.data_rng);
  czf::FramerSettings framer = czf::default_framer_settings();
  b.write_profile(1, second);
  b.require(b.commit_profile(1) == czf::kValid, "profile 1 not valid");

  // Old profile superframes, then new ones from the same boundary on
  const long offset = end_offset(5L * 8 * first.n() + 6L * 8 * second.n(), framer.aw_len, b.rng);
  Stream head = make_stream(first, framer, 5, offset, awgn(3.6), b.data_rng);
  Stream tail = make_stream(second, framer, 7, 0, awgn(4.0), b.data_rng);
  Llrs all = head.llr;
  long total = offset + 5L * 8 * first.n() + 6L * 8 * second.n();
  all.insert(all.end(), tail.llr.begin(), tail.llr.begin() + ((total + kLine - 1) / kLine * kLine - all.size()));
  std::vector<Llrs> beats = to_beats(all, b.data_rng);
  const long boundary = offset + 5 * 8L * first.n();

  b.clear_records();
  b.pay.stall = 0.1;
  start_input(b, beats);

  // Request while the last old superframe is coming in
  long trigger_beat = (boundary - 4L * first.n()) / kLine;
  b.wait_for([&] { return static_cast<long>(b.llr.taken.size()) >= trigger_beat; }, 60000);
  b.write(kRegRxSelect, 1);
  ApbResult again = b.apb(true, kRegRxSelect, 0);
  b.check(again.error, "second receive select while pending not refused");
  b.check(b.read(kRegSelectStatus) == 3, "SELECT_STATUS after a receive select while pending");
  b.wait_status(kStRxSwitchPending, 0, 100000, "receive switch");

  // Expected: model framer on the old part, then pinned new superframes
  RxExpect want = expect_rx(first, framer, beats, offset, static_cast<size_t>(boundary / kLine + 1));
  std::vector<Expected> packets;
  czf::Stats stats = want.stats;
  for (size_t i = 0; i < want.packets.size(); ++i)
    if (want.starts[i / 8] >= 0 && want.starts[i / 8] < boundary) packets.push_back(want.packets[i]);
  stats = czf::Stats();
  for (size_t s = 0; s < want.starts.size(); ++s)
    if (want.starts[s] < boundary) {
      ++stats.superframes;
      stats.aw_errors += want.aw_errors[s];
    }
  for (const Expected& e : packets) {
    czf::DecodeResult result;
    result.iterations = e.iterations;
    result.uncorrectable = e.uncorrectable;
    result.corrected = e.corrected;
    stats.add_codeword(first, result);
  }
  const long length = 8L * second.n();
  for (int s = 0; s < 6; ++s) {
    long start = boundary + s * length;
    if (start + length > static_cast<long>(all.size())) break;
    Llrs llr;
    int aw_errors = 0;
    pin_superframe(framer, all, start, length, llr, aw_errors);
    expect_superframe(second, framer.aw_len, llr, 100 + s, packets, stats);
    ++stats.superframes;
    stats.aw_errors += aw_errors;
  }
  wait_packets(b, packets.size(), 200000);
  compare_packets(b, packets, b.pay.packets, "receive switch");
  b.compare_stats(reg_stats_of(stats), b.read_stats(), "receive switch");
}

// Enables cleared and set in mid-traffic

void tx_enable_toggle(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = make_profile(100, 4, 12, 2, b.data_rng);
  use_profile(b, 1, profile, true, false);
  czf::FramerSettings framer = czf::default_framer_settings();
  const long sf_bits = 8L * profile.n();
  b.clear_records();
  backpressure(b, true);
  b.write(kRegCtrl, 1);
  b.txp.on = true;

  // Clear and set again before the boundary: the line stays contiguous
  b.wait_for([&] { return static_cast<long>(b.txc.line.size()) > sf_bits / 3; }, 40000);
  b.write(kRegCtrl, 0);
  b.write(kRegCtrl, 1);
  b.wait_for([&] { return static_cast<long>(b.txc.line.size()) > sf_bits + sf_bits / 2; }, 40000);
  b.write_refused(kRegFramerCfg, 64 | (8 << 8) | (2 << 16) | (4 << 20));

  // Clear for real. Every superframe whose first payload beat was transferred before the cycle
  // of the clear completes, and the side stops after the last of them.
  b.write(kRegCtrl, 0);
  const long clear_done = b.cycle - 1;
  const long payload_bits = 8L * profile.k() - framer.aw_len;
  const long beats_before = static_cast<long>(
      std::lower_bound(b.txp.cycles.begin(), b.txp.cycles.end(), clear_done) - b.txp.cycles.begin());
  const long expected = std::max(1L, (beats_before * kLine + payload_bits - 1) / payload_bits);
  std::printf("  clear in cycle %ld after %ld payload beats, %ld superframes to complete\n", clear_done,
              beats_before, expected);
  b.wait_status(kStTxIdle, kStTxIdle, 40000, "TX_IDLE");
  b.run(50);
  long stop_line = static_cast<long>(b.txc.line.size());
  b.check(static_cast<long>(b.txc.marks.size()) == expected,
          "superframes started before the stop: " + std::to_string(b.txc.marks.size()) + ", rule gives " +
              std::to_string(expected));
  long end_bit = b.txc.marks.empty() ? 0 : b.txc.marks.back() + sf_bits;
  b.check(stop_line == (end_bit + kLine - 1) / kLine * kLine,
          "line stopped at bit " + std::to_string(stop_line) + ", superframe ends at " + std::to_string(end_bit));
  for (long i = end_bit; i < stop_line; ++i) b.check(b.txc.line[i] == 0, "nonzero line bit after the last superframe");
  TxCheck first = check_tx_line(b, {&profile}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0, stop_line, "run 1");
  long used = first.payload_used;
  long taken = static_cast<long>(b.txp.taken.size());
  long restart_payload = (used + kLine - 1) / kLine * kLine;
  b.check(first.superframes == expected, "first run checked " + std::to_string(first.superframes) + " superframes");
  std::printf("  %ld payload bits taken at the stop, %ld used by the first run\n", taken, used);

  // Start again: new superframe at a beat boundary, payload from the next whole beat
  b.write(kRegCtrl, 1);
  b.wait_for([&] { return static_cast<long>(b.txc.line.size()) > stop_line + 2 * sf_bits + 512; }, 60000);
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 60000, "TX_IDLE");
  b.txp.on = false;
  const size_t restart = static_cast<size_t>(expected);
  b.check(b.txc.marks.size() > restart && b.txc.marks[restart] == stop_line,
          "restart superframe not at the first new line bit");
  TxCheck second = check_tx_line(b, {&profile}, framer, b.txp.taken, restart_payload, b.txc.line, b.txc.marks,
                                 stop_line, static_cast<long>(b.txc.line.size()), "run 2");
  b.check(second.superframes >= 2, "second run checked only " + std::to_string(second.superframes) + " superframes");
}

void rx_enable_toggle(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = czf::default_profile();
  czf::FramerSettings framer = czf::default_framer_settings();
  for (int round = 0; round < 2; ++round) {
    std::string label = "round " + std::to_string(round);
    Stream stream = make_stream(profile, framer, 8, 40 + 90 * round, awgn(3.6), b.data_rng);
    size_t base = b.pay.packets.size();
    size_t taken_base = b.llr.taken.size();
    start_input(b, stream.beats);
    b.llr.gap = 0.1;
    b.pay.stall = 0.2;

    // Clear in lock, mid superframe
    b.wait_for([&] { return b.llr.taken.size() - taken_base >= 320 * 5 + 100; }, 100000);
    if (round == 0) {
      b.write(kRegCtrl, 0);
      b.write(kRegCtrl, 2);
      b.check(b.read(kRegStatus) & kStLocked, label + ": cancelled disable lost lock");
    }
    b.write(kRegCtrl, 0);
    b.wait_status(kStRxIdle, kStRxIdle, 40000, "RX_IDLE");
    b.llr.on = false;
    b.llr.queue.clear();
    b.wait_for([&] { return !b.llr.valid; }, 100);
    wait_output_quiet(b, 3000, 100000);

    // Released codewords are a whole-superframe prefix of the model's
    std::vector<Llrs> beats(b.llr.taken.begin() + taken_base, b.llr.taken.end());
    RxExpect want = expect_rx(profile, framer, beats, stream.offset);
    size_t released = b.pay.packets.size() - base;
    b.check(released % 8 == 0 && released >= 8 * 3 && released <= want.packets.size(),
            label + ": " + std::to_string(released) + " codewords released after the disable");
    want.packets.resize(std::min(released, want.packets.size()));
    compare_packets(b, want.packets, b.pay.packets, label, base);
  }
}

// Reset in mid-traffic and accesses right after reset

void reset_mid_traffic(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile profile = end_to_end_profile(b);
  czf::FramerSettings framer = czf::default_framer_settings();
  backpressure(b, true);
  b.loop.on = true;
  b.loop.params = awgn(3.6);
  b.loop.rate = static_cast<double>(profile.k()) / profile.n();
  b.write(kRegCtrl, 3);
  b.txp.on = true;
  b.llr.on = true;
  b.run(4000 + static_cast<long>(b.rng.next() % 2000));
  b.check(!b.pay.packets.empty(), "no payload released before the reset");

  // Reset with every stream busy
  b.set_reset(true);
  b.run(4);
  b.stop_streams();
  b.clear_records();
  b.set_reset(false);
  b.wait_ready();
  b.check(b.read(kRegCtrl) == 0, "CTRL not cleared by reset");
  uint32_t status = b.read(kRegStatus);
  // Leave the layout build's no-profile flags (bits 17 and 18) to the register tests
  uint32_t ignored = kLayoutBuild ? 0x6CC00u : 0xCC00u;
  b.check((status & ~ignored) == (kStTxIdle | kStRxIdle | kStReady), "STATUS after reset: " + hex(status));
  b.compare_stats(RegStats(), b.read_stats(), "after reset");
  b.check(b.read(kRegIrqStatus) == 0, "IRQ_STATUS after reset");
  b.pay.stall = 0;
  b.txc.stall = 0;
  b.run(3000);
  b.check(b.pay.packets.empty() && b.txc.line.empty(), "output after reset without input");

  // Traffic again from scratch, with the profile loaded again where reset cleared it
  if (kLayoutBuild) use_profile(b, 1, profile, true, true);
  loopback(b, profile, framer, noiseless(), 4, true, "after reset");
}

void first_cycle_access(Bench& b, const Options&) {
  b.set_reset(true);
  b.run(3);

  // Every port busy from the first cycle after reset
  b.llr.queue.push_back(random_llrs(kLine, 9, b.data_rng));
  b.llr.queue.push_back(random_llrs(kLine, 9, b.data_rng));
  b.llr.on = true;
  b.txp.on = true;
  b.pay.stall = 0;
  b.txc.stall = 0;
  b.set_reset(false);
  b.apb_start(false, kRegStatus, 0);
  ApbResult first = b.apb_finish(2000);
  long ready_cycle = b.cycle - 1;
  b.check((first.data & kStReady) != 0, "first completed read shows READY clear: " + hex(first.data));
  b.check(b.llr.taken.empty() || b.llr.cycles.front() >= ready_cycle, "LLR beat taken before READY");
  b.check(b.txp.taken.empty(), "payload taken before READY");

  // The cycle after READY: zero-wait access, LLR input accepted and discarded
  ApbResult second = b.apb(false, kRegId, 0);
  b.check(second.waits == 0 && second.data == 0x435A4601, "ID read right after READY: " + hex(second.data) + ", " +
                                                               std::to_string(second.waits) + " wait states");
  b.check(b.llr.taken.size() == 2 && b.llr.cycles.front() <= ready_cycle + 1,
          "LLR input not accepted right after READY");
  b.check(b.txp.taken.empty(), "payload taken with the transmit side off");
  b.check(b.pay.packets.empty() && b.txc.line.empty(),
          "output without traffic: " + std::to_string(b.pay.packets.size()) + " packets, " +
              std::to_string(b.txc.line.size() / kLine) + " line beats");

  // Normal traffic afterwards
  b.stop_streams();
  czf::Profile profile = end_to_end_profile(b);
  loopback(b, profile, czf::default_framer_settings(), noiseless(), 4, false, "after first accesses");
}

// Bench constructions against the model alone, no RTL involved

void bench_self_check(Bench& b, const Options&) {
  czf::Rng& rng = b.data_rng;
  struct Shape {
    int z, mb, nb;
  };
  const Shape shapes[] = {{32, 4, 10}, {32, 4, 12}, {17, 4, 16}, {17, 4, 20}, {64, 4, 16}, {64, 4, 20},
                          {64, 4, 24}, {64, 4, 32}, {100, 4, 12}, {128, 4, 16}, {16, 4, 8}, {16, 10, 24}};
  for (const Shape& shape : shapes) {
    czf::Profile p = make_profile(shape.z, shape.mb, shape.nb, 2, rng);
    int code = czf::validate(p);
    b.check(code == czf::kValid, "make_profile Z " + std::to_string(shape.z) + " nb " + std::to_string(shape.nb) +
                                     " gives code " + std::to_string(code));
  }
  czf::Profile wide = row_weight_32_profile(rng);
  b.check(czf::validate(wide) == czf::kValid && wide.weight[0] == 32, "row weight 32 profile invalid");

  // Noiseless stream: every superframe found where it was put, every codeword clean
  czf::Profile p = make_profile(32, 4, 10, 2, rng);
  czf::FramerSettings framer = framer_with_len(128);
  Stream stream = make_stream(p, framer, 6, 77, noiseless(), rng);
  RxExpect want = expect_rx(p, framer, stream.beats, stream.offset);
  b.check(want.packets.size() >= 24, "noiseless stream delivered " + std::to_string(want.packets.size()) + " codewords");
  for (long start : want.starts)
    b.check(start >= 0 && (start - 77) % (8L * p.n()) == 0, "superframe located at " + std::to_string(start));
  for (const Expected& e : want.packets)
    b.check(e.iterations == 1 && !e.uncorrectable && e.corrected == 0, "noiseless codeword not clean");

  // Cut stream: first whole superframe inside the stream
  long cut = 1000;
  Stream cut_stream = make_stream(p, framer, 6, 0, noiseless(), rng, cut);
  RxExpect cut_want = expect_rx(p, framer, cut_stream.beats, 8L * p.n() - cut);
  b.check(!cut_want.starts.empty() && cut_want.starts.front() >= 0, "cut stream not located");

  // Transmit check on the model's own line
  Bits payload;
  Bits line;
  std::vector<long> marks;
  for (int s = 0; s < 3; ++s) {
    Bits chunk(8L * p.k() - framer.aw_len);
    for (auto& bit : chunk) bit = static_cast<uint8_t>(rng.bit());
    Bits sf = czf::tx_superframe(p, framer, chunk);
    marks.push_back(static_cast<long>(line.size()));
    payload.insert(payload.end(), chunk.begin(), chunk.end());
    line.insert(line.end(), sf.begin(), sf.end());
  }
  int before = b.errors;
  TxCheck tx = check_tx_line(b, {&p}, framer, payload, 0, line, marks, 0, static_cast<long>(line.size()), "self");
  b.check(tx.superframes == 3 && b.errors == before, "transmit check rejects the model's own line");
  line[5000] ^= 1;
  b.mute = true;
  check_tx_line(b, {&p}, framer, payload, 0, line, marks, 0, static_cast<long>(line.size()), "self, one bit flipped");
  b.check(b.errors == before + 2, "transmit check missed a flipped line bit");
  b.errors = before;
  b.mute = false;
}

}  // namespace

const std::vector<TestCase>& traffic_tests() {
  static const std::vector<TestCase> tests = {
      {"bench_self_check", bench_self_check, true, 1000, Build::kLayout},
      {"e2e_default_noiseless", e2e_noiseless, true, 60000},
      {"e2e_default_awgn", e2e_awgn, true, 60000},
      {"e2e_layout_z64", e2e_layout, true, 80000, Build::kLayout},
      {"target_throughput", target_throughput, true, 60000},
      {"target_latency", target_latency, true, 60000},
      {"target_throughput_late", target_throughput_late, true, 60000},
      {"target_latency_late", target_latency_late, true, 60000},
      {"target_accuracy_bit_exact", accuracy_bit_exact, true, 80000},
      {"target_lock_sign_errors", lock_sign_errors, true, 60000},
      {"corner_aw_offsets_32", aw_offsets_32, true, 100000, Build::kLayout},
      {"corner_aw_offsets_128", aw_offsets_128, true, 100000, Build::kLayout},
      {"corner_output_stalled", output_stalled, true, 60000},
      {"corner_z17_shift16", z17_shift16, true, 60000, Build::kLayout},
      {"corner_row_weight_32", row_weight_32, true, 60000, Build::kLayout},
      {"corner_zero_llrs", zero_llrs, true, 40000},
      {"rate_tx_z17", tx_rate_z17, true, 30000, Build::kLayout},
      {"rate_tx_z17_full", tx_rate_z17, true, 30000},
      {"rate_tx_z64", tx_rate_z64, true, 30000, Build::kLayout},
      {"rate_tx_z100", tx_rate_z100, true, 30000},
      {"rate_tx_z256", tx_rate_z256, true, 30000},
      {"rate_tx_z17_n136", tx_rate_z17_n136, true, 30000},
      {"rate_tx_z16_n128", tx_rate_z16_n128, true, 30000},
      {"rate_rx_z64", rx_rate_z64, true, 60000},
      {"rate_rx_z128", rx_rate_z128, true, 60000},
      {"mon_stats_snapshot", stats_snapshot, true, 60000},
      {"mon_stats_clear", stats_clear, true, 60000},
      {"mon_irq_traffic", irq_traffic, true, 80000},
      {"mode_tx_switch", tx_switch, true, 80000},
      {"mode_rx_switch", rx_switch, true, 100000},
      {"mode_tx_enable_toggle", tx_enable_toggle, true, 80000},
      {"mode_rx_enable_toggle", rx_enable_toggle, true, 100000},
      {"reset_mid_traffic", reset_mid_traffic, true, 80000},
      {"reset_first_cycle_access", first_cycle_access, true, 60000},
  };
  return tests;
}

}  // namespace top_tb
