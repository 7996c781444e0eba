// Layout build register cases

#include <cstdio>
#include <string>
#include <vector>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

// Every validation fault once, on profiles that fit Z_MAX 64
void layout_validation_codes(Bench& b, const Options&) {
  b.set_reset(true);
  b.run(5);
  b.set_reset(false);
  b.wait_ready();

  czf::Rng& rng = b.data_rng;
  const czf::Profile base = make_profile(24, 4, 12, 2, rng);
  const czf::Profile tall = make_profile(16, 10, 24, 2, rng);
  b.require(czf::validate(base) == czf::kValid, "base profile is not valid in the model");
  b.require(czf::validate(tall) == czf::kValid, "tall profile is not valid in the model");
  const int kb = base.nb - base.mb;

  // Build one faulty profile per status code
  std::vector<std::pair<std::string, czf::Profile>> profiles;
  czf::Profile p = base;
  p.z = 15;
  profiles.push_back({"Z 15", p});

  p = base;
  p.mb = 3;
  profiles.push_back({"mb 3", p});

  p = base;
  p.nb = 2 * p.mb - 1;
  profiles.push_back({"nb below 2*mb", p});

  p = base;
  p.iter_limit = 17;
  profiles.push_back({"iterations 17", p});

  p = base;
  p.order[2] = p.order[3];
  profiles.push_back({"order repeats a row", p});

  p = base;
  p.weight[3] = 0;
  profiles.push_back({"row weight 0", p});

  p = base;
  p.entry[1][0].shift = p.z;
  profiles.push_back({"shift equal to Z", p});

  p = base;
  for (int e = 0; e < p.weight[2]; ++e) {
    if (p.entry[2][e].column < kb) {
      p.entry[2][e].column = p.nb + 1;
      break;
    }
  }
  profiles.push_back({"column past nb", p});

  p = base;
  p.entry[1][1].column = p.entry[1][0].column;
  profiles.push_back({"column twice in a row", p});

  p = tall;
  for (int r = 0; r < 9; ++r) {
    bool has = false;
    for (int e = 0; e < p.weight[r]; ++e) has = has || p.entry[r][e].column == 1;
    if (!has) p.entry[r][p.weight[r]++] = {1, r};
  }
  profiles.push_back({"column in nine rows", p});

  p = base;
  for (int r = 0; r < p.mb; ++r) {
    for (int e = 0; e < p.weight[r]; ++e) {
      if (p.entry[r][e].column == kb + 2) p.entry[r][e].shift = 3;
    }
  }
  profiles.push_back({"dual diagonal with shift 3", p});

  // Commit each one and compare its status with the model's
  int slot = 1;
  std::vector<bool> seen(14, false);
  for (const auto& [name, profile] : profiles) {
    const int model = czf::validate(profile);
    b.write_profile(slot, profile);
    const int code = b.commit_profile(slot);
    b.check(code == model, "profile '" + name + "': model status " + std::to_string(model) + ", seen " +
                               std::to_string(code));
    std::printf("  %s: status %d\n", name.c_str(), code);
    if (model >= 0 && model < 14) seen[model] = true;
    slot = slot % 3 + 1;
  }

  // Every fault code must have come up in the model
  for (int code = czf::kBadZ; code <= czf::kBadParity; ++code) {
    b.check(seen[code], "no profile of the sweep has status " + std::to_string(code) + " in the model");
  }
}

// Lose lock when the line turns to noise, with the cause raised on irq
void layout_lock_lost(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  const czf::Profile profile = make_profile(64, 4, 24, 2, b.data_rng);
  b.require(czf::validate(profile) == czf::kValid, "test profile is not valid in the model");
  b.write_profile(1, profile);
  b.require(b.commit_profile(1) == czf::kValid, "test profile is not valid in the RTL");
  b.select(false, 1);
  b.wait_status(kStRxSwitchPending, 0, 5000, "receive switch to profile 1");

  // Queue four clean superframes and then noise for more than LOSS superframes
  const czf::FramerSettings framer = czf::default_framer_settings();
  Stream stream = make_stream(profile, framer, 4, 0, LineParams(), b.data_rng);
  b.llr.queue.assign(stream.beats.begin(), stream.beats.end());
  const long noise_bits = (framer.loss + 2) * stream.superframe_bits;
  for (const Llrs& beat : to_beats(random_llrs(noise_bits, 9, b.data_rng), b.rng)) b.llr.queue.push_back(beat);

  // Wait for the lock and then for its loss, each seen on irq
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegIrqEnable, kIrqLockGained);
  b.write(kRegCtrl, 2);
  b.llr.on = true;
  const long budget = 4 * static_cast<long>(b.llr.queue.size()) + 4000;
  b.require(b.wait_for([&] { return b.top()->irq != 0; }, budget), "no lock on the clean superframes");
  std::printf("  lock gained at cycle %ld\n", b.cycle);
  b.write(kRegIrqStatus, kIrqLockGained);
  b.write(kRegIrqEnable, kIrqLockLost);
  b.require(b.wait_for([&] { return b.top()->irq != 0; }, budget), "lock not lost on the noise");
  std::printf("  lock lost at cycle %ld\n", b.cycle);

  // The cause is set, the framer has left lock and the loss is counted once
  const uint32_t causes = b.read(kRegIrqStatus);
  b.check((causes & kIrqLockLost) != 0, "LOCK_LOST not set in IRQ_STATUS: " + hex(causes));
  b.check(rx_state_of(b.read(kRegStatus)) != 3, "framer still in lock after the loss");
  b.check(b.read_stats().lock_losses == 1, "STAT_LOCK_LOSSES is not 1 after one loss");
  b.llr.on = false;
  b.write(kRegCtrl, 0);
}

}  // namespace

const std::vector<TestCase>& cover_tests() {
  static const std::vector<TestCase> tests = {
      {"layout_validation_codes", layout_validation_codes, true, 200000, Build::kLayout},
      {"layout_lock_lost", layout_lock_lost, true, 200000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb
