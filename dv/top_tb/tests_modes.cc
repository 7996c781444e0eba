// Profile switch tests

#include <algorithm>
#include <cstdio>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

// Cores of the full-size build, which the loss case needs
constexpr int kFullCores = 6;

struct ModelRun {
  std::vector<Expected> packets;
  czf::Stats stats;
  std::vector<long> first_beats;
};

// Decode what the model framer delivered, superframe by superframe
void settle(czf::RxFramer& framer_model, const std::vector<const czf::Profile*>& profiles, int aw_len, ModelRun& run) {
  for (const czf::RxSuperframe& sf : framer_model.delivered()) {
    const czf::Profile* profile = nullptr;
    for (const czf::Profile* candidate : profiles)
      if (8L * candidate->n() == static_cast<long>(sf.llr.size())) profile = candidate;
    if (!profile) throw Failure("model delivered a superframe of no known length");
    expect_superframe(*profile, aw_len, sf.llr, static_cast<int>(run.first_beats.size()), run.packets, run.stats);
    ++run.stats.superframes;
    run.stats.aw_errors += static_cast<uint64_t>(sf.aw_errors);
    run.first_beats.push_back(sf.first_beat);
  }
  framer_model.delivered().clear();
}

ModelRun model_rx(const czf::Profile& profile, const czf::FramerSettings& framer, const std::vector<Llrs>& beats) {
  czf::RxFramer framer_model(profile, framer);
  for (const Llrs& beat : beats) framer_model.push_beat(beat);
  ModelRun run;
  settle(framer_model, {&profile}, framer.aw_len, run);
  run.stats.lock_losses = static_cast<uint64_t>(framer_model.loss_count());
  return run;
}

void add_stats(czf::Stats& into, const czf::Stats& from) {
  into.decoded += from.decoded;
  into.uncorrectable += from.uncorrectable;
  into.corrected += from.corrected;
  into.code_bits += from.code_bits;
  into.superframes += from.superframes;
  into.aw_errors += from.aw_errors;
  into.lock_losses += from.lock_losses;
  for (int i = 0; i < 16; ++i) into.iter_hist[i] += from.iter_hist[i];
}

void wait_released(Bench& b, size_t count, long limit, const std::string& label) {
  b.wait_for([&] { return b.pay.packets.size() >= count; }, limit);
  b.run(600);
  b.check(b.pay.packets.size() == count, label + ": " + std::to_string(b.pay.packets.size()) + " packets released, " +
                                             std::to_string(count) + " expected");
}

void stop_input(Bench& b) {
  b.llr.on = false;
  b.llr.queue.clear();
  b.wait_for([&] { return !b.llr.valid; }, 100000);
}

// Receive switch requested in the cycle after a loss of lock, with every core busy

void rx_switch_after_loss(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile first = czf::default_profile();
  czf::Profile second = make_profile(64, 4, 24, 2, b.data_rng);
  czf::FramerSettings framer = czf::default_framer_settings();
  use_profile(b, 1, second, false, false);

  // Build a full-rate stream of codewords that run to the iteration limit
  const int superframes = 18;
  const int first_corrupt = superframes - framer.loss;
  const long sf_bits = 8L * first.n();
  const long offset = 61;
  Stream head = make_stream(first, framer, superframes, offset, random_small(2), b.data_rng);
  Llrs all = head.llr;

  // Invert the alignment words from first_corrupt on, so the loss lands on the last of them
  for (int s = first_corrupt; s < superframes; ++s)
    for (int i = 0; i < framer.aw_len; ++i) all[offset + s * sf_bits + i] = -all[offset + s * sf_bits + i];
  Llrs tail = random_llrs(64L * kLine, 9, b.data_rng);
  all.insert(all.end(), tail.begin(), tail.end());
  all.resize(all.size() / kLine * kLine);
  std::vector<Llrs> beats = to_beats(all, b.data_rng);

  const long missed_bit = offset + (superframes - 1) * sf_bits + framer.aw_len - 1;
  const long missed_beat = missed_bit / kLine;
  const long last_sf_start = offset + (superframes - 2) * sf_bits;
  std::printf("  %d superframes at the full input rate, words %d to %d inverted, missed word ends in beat %ld\n",
              superframes, first_corrupt, superframes - 1, missed_beat);

  b.clear_records();
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegIrqEnable, kIrqLockLost);
  start_input(b, beats);

  // Request the switch in the cycle after LOCK_LOST shows
  b.require(b.wait_for([&] { return b.top()->irq == 1; }, 200000), "lock never lost");
  long lost_at = b.cycle;
  size_t taken_at_loss = b.llr.taken.size();
  size_t released_at_loss = b.pay.packets.size();
  b.apb_start(true, kRegRxSelect, 1);
  ApbResult request = b.apb_finish();
  b.check(!request.error, "receive select after the loss refused");
  b.check(b.cycle - lost_at == 2, "select access did not land in the cycle after the loss");
  uint32_t status = b.read(kRegStatus);
  std::printf("  LOCK_LOST at cycle %ld, select written in cycle %ld, STATUS %s\n", lost_at, lost_at + 1,
              hex(status).c_str());
  b.check(rx_state_of(status) == 1, "RX_STATE after the loss is " + std::to_string(rx_state_of(status)) + ", not hunt");
  b.check((status & kStRxSwitchPending) && rx_pending_of(status) == 1,
          "switch not pending right after the request: STATUS " + hex(status));
  stop_input(b);

  // Old codewords as the model framer delivered them
  ModelRun old = model_rx(first, framer, b.llr.taken);
  const size_t old_count = old.packets.size();
  b.require(old.stats.lock_losses == 1, "model lost lock " + std::to_string(old.stats.lock_losses) + " times");
  b.require(old_count == 8u * static_cast<size_t>(superframes - 1 - 2), "model delivered " +
                                                                           std::to_string(old_count) + " codewords");
  b.require(static_cast<long>(taken_at_loss) > missed_beat, "loss seen before the missed word was taken");

  // Show the setup. Input stalls in lock only while no core has a free input buffer, and with every
  // codeword at the iteration limit the cores finish in dispatch order, so codewords inside the block
  // beyond one in release sit in the cores, at most two per core.
  long stall_lead = 0;
  long stall_last_sf = 0;
  long lock_beat = (offset + 2 * sf_bits + framer.aw_len - 1) / kLine;
  auto gap_before = [&](long beat) { return b.llr.cycles[beat] - b.llr.cycles[beat - 1] - 1; };
  for (long beat = 1; beat <= lock_beat; ++beat) {
    b.check(gap_before(beat) == 0, "input stalled in hunt or presync before beat " + std::to_string(beat));
    stall_lead += gap_before(beat);
  }
  for (long beat = last_sf_start / kLine + 1; beat <= missed_beat; ++beat) stall_last_sf += gap_before(beat);
  size_t whole = 0;
  for (size_t i = 0; i < old_count; ++i) {
    long last_bit = offset + static_cast<long>(2 + i / 8) * sf_bits + static_cast<long>(i % 8 + 1) * first.n() - 1;
    whole += last_bit / kLine < static_cast<long>(taken_at_loss);
  }
  long inside = static_cast<long>(whole) - static_cast<long>(released_at_loss);
  int at_limit = 0;
  for (const Expected& e : old.packets) at_limit += e.iterations == first.iter_limit;
  std::printf("  input stall cycles: %ld up to lock, %ld over the last delivered superframe\n", stall_lead,
              stall_last_sf);
  std::printf("  at the loss: %zu codewords taken whole, %zu released, %ld inside the block, %d of %zu at the "
              "iteration limit\n",
              whole, released_at_loss, inside, at_limit, old_count);
  b.require(at_limit == static_cast<int>(old_count), "setup not reached: some codewords stop early");
  b.require(stall_last_sf >= 10, "setup not reached: input did not stall in lock in the last superframe");
  b.require(inside >= 2 * kFullCores - 1, "setup not reached: only " + std::to_string(inside) +
                                              " codewords inside the block, so some core was idle");

  // The switch waits while the cores drain
  long requested = lost_at + 1;
  status = b.read(kRegStatus);
  b.check(status & kStRxSwitchPending, "switch done before the input was stopped: STATUS " + hex(status));
  long switched = -1;
  while (switched < 0) {
    b.require(b.cycle - requested < 40000, "receive switch never completed");
    status = b.read(kRegStatus);
    if (!(status & kStRxSwitchPending)) switched = b.cycle;
  }
  size_t released_at_switch = b.pay.packets.size();
  std::printf("  switch completed %ld cycles after the request, %zu of %zu old codewords released by then\n",
              switched - requested, released_at_switch, old_count);
  b.check(released_at_switch > released_at_loss, "switch completed before any busy core released its codeword");
  b.check(rx_active_of(status) == 1, "RX_ACTIVE after the switch: " + hex(status));
  b.check(b.read(kRegIrqStatus) & kIrqRxSwitchDone, "RX_SWITCH_DONE not set");
  wait_released(b, old_count, 40000, "old profile");
  compare_packets(b, old.packets, b.pay.packets, "old profile");

  // New profile from a fresh stream, hunted from position 0
  size_t base = b.pay.packets.size();
  size_t taken_before = b.llr.taken.size();
  Stream next = make_stream(second, framer, 5, end_offset(5L * 8 * second.n(), framer.aw_len, b.rng),
                            LineParams(), b.data_rng);
  ModelRun fresh = model_rx(second, framer, next.beats);
  b.llr.queue.assign(next.beats.begin(), next.beats.end());
  b.llr.on = true;
  wait_released(b, base + fresh.packets.size(), 40000, "new profile");
  compare_packets(b, fresh.packets, b.pay.packets, "new profile", base);
  b.check(b.llr.taken.size() - taken_before == next.beats.size(), "new stream not taken whole");
  add_stats(old.stats, fresh.stats);
  b.compare_stats(reg_stats_of(old.stats), b.read_stats(), "both profiles");
}

// Switch pending while the last beat of a small-Z superframe arrives

void rx_switch_small_z_drain(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Profile first = make_profile(16, 4, 8, 2, b.data_rng);
  czf::Profile second = make_profile(32, 4, 8, 2, b.data_rng);
  czf::FramerSettings framer = framer_with_len(32);
  framer.tolerance = 1;
  b.write_framer(framer);
  use_profile(b, 1, first, false, false);
  use_profile(b, 2, second, false, false);
  b.select(false, 1);

  // Old superframes start on beat boundaries, four beats each, codewords 6 and 7 in the last
  const long sf_beats = 8L * first.n() / kLine;
  b.require(sf_beats == 4, "Z 16 superframe is not four beats");
  const int old_superframes = 4;
  Stream head = make_stream(first, framer, old_superframes, 2 * kLine, random_small(3), b.data_rng);
  Stream tail = make_stream(second, framer, 4, 0, random_small(3), b.data_rng);
  b.require(static_cast<long>(head.beats.size()) == 2 + old_superframes * sf_beats, "old stream length");
  const size_t last_beat = head.beats.size() - 1;

  // Model: old profile up to the boundary, the new one from the next word on
  czf::RxFramer framer_model(first, framer);
  for (const Llrs& beat : head.beats) framer_model.push_beat(beat);
  framer_model.switch_profile(second);
  for (const Llrs& beat : tail.beats) framer_model.push_beat(beat);
  ModelRun want;
  settle(framer_model, {&first, &second}, framer.aw_len, want);
  size_t old_count = 0;
  for (long beat : want.first_beats) old_count += beat <= static_cast<long>(last_beat) ? 8 : 0;
  b.require(old_count == 16, "model delivered " + std::to_string(old_count) + " old codewords, expected 16");
  b.require(want.packets.size() >= old_count + 24, "model delivered too few new codewords");

  // Every beat but the last, then wait for the first fourteen codewords
  b.clear_records();
  b.write(kRegCtrl, 2);
  b.llr.queue.assign(head.beats.begin(), head.beats.begin() + static_cast<long>(last_beat));
  b.llr.on = true;
  b.wait_for([&] { return b.pay.packets.size() >= old_count - 2; }, 20000);
  b.run(400);
  b.require(b.pay.packets.size() == old_count - 2, "released " + std::to_string(b.pay.packets.size()) +
                                                       " codewords before the last beat, expected 14");
  uint32_t status = b.read(kRegStatus);
  b.require(rx_state_of(status) == 3, "not in lock before the last beat: STATUS " + hex(status));

  // Request while the superframe is incomplete, the switch must wait for its end
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegRxSelect, 2);
  b.run(300);
  status = b.read(kRegStatus);
  b.check((status & kStRxSwitchPending) && rx_pending_of(status) == 2,
          "switch not pending while the superframe is incomplete: STATUS " + hex(status));
  b.check(rx_state_of(status) == 3, "lock dropped while the switch waits: STATUS " + hex(status));
  std::printf("  switch pending with codewords 0 to 5 released, STATUS %s\n", hex(status).c_str());

  // Last beat and the new stream right behind it
  b.llr.queue.push_back(head.beats[last_beat]);
  b.llr.queue.insert(b.llr.queue.end(), tail.beats.begin(), tail.beats.end());
  b.wait_status(kStRxSwitchPending, 0, 20000, "receive switch after the last beat");
  b.check(b.read(kRegIrqStatus) & kIrqRxSwitchDone, "RX_SWITCH_DONE not set");
  status = b.read(kRegStatus);
  b.check(rx_active_of(status) == 2, "RX_ACTIVE after the switch: " + hex(status));
  wait_released(b, want.packets.size(), 40000, "small-Z switch");
  compare_packets(b, want.packets, b.pay.packets, "small-Z switch");
  want.stats.lock_losses = static_cast<uint64_t>(framer_model.loss_count());
  b.compare_stats(reg_stats_of(want.stats), b.read_stats(), "small-Z switch");
}

}  // namespace

const std::vector<TestCase>& mode_tests() {
  static const std::vector<TestCase> tests = {
      {"mode_rx_switch_after_loss", rx_switch_after_loss, true, 100000},
      {"mode_rx_switch_small_z_drain", rx_switch_small_z_drain, true, 60000},
  };
  return tests;
}

}  // namespace top_tb
