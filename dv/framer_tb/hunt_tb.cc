// Hunt correlator group testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vczf_hunt_group.h"
#include "czf_model.h"
#include "verilated.h"

namespace {

constexpr int kGroup = 8;
constexpr int kAwMax = 128;
constexpr int kWindow = kGroup + kAwMax - 1;
constexpr int kBeat = 256;
constexpr int kStages = 5;
constexpr long kWatchdogCycles = 200000;

using Window = std::array<uint8_t, kWindow>;

struct Verdict {
  bool match = false;
  int errors = 0;
};

struct Vector {
  Window window{};
  int check_offset = 0;
  std::array<Verdict, kGroup> verdict{};
};

struct Block {
  std::string name;
  int aw_len;
  int tolerance;  // -1 for a random one
  bool zero_word;
  double stall;
  double gap;
  int vectors;
};

int random_llr(czf::Rng& rng) { return static_cast<int>(rng.next() % 32) - 16; }

int llr_of_bit(int bit, czf::Rng& rng) {
  int magnitude = 1 + static_cast<int>(rng.next() % 15);
  return bit ? -magnitude : magnitude;
}

// Ask the model whether the word lies at the start of bits. The same bits go at line
// position 0 and one superframe later, so with a presync count of 1 the model locks
// and delivers a superframe from the second copy exactly when position 0 matches, and
// that superframe carries the error count.
Verdict model_verdict(const czf::Profile& profile, const czf::FramerSettings& framer, const uint8_t* bits,
                      czf::Rng& rng) {
  const long superframe = 8l * profile.n();
  const long beats = 2 * superframe / kBeat + 2;
  czf::Llrs line(static_cast<size_t>(beats * kBeat));
  for (auto& value : line) value = random_llr(rng);
  for (int i = 0; i < kAwMax; i++) {
    line[i] = llr_of_bit(bits[i], rng);
    line[superframe + i] = llr_of_bit(bits[i], rng);
  }

  czf::RxFramer model(profile, framer);
  for (long beat = 0; beat < beats; beat++) {
    model.push_beat(czf::Llrs(line.begin() + beat * kBeat, line.begin() + (beat + 1) * kBeat));
  }

  // Accept only a superframe that starts at the second copy
  Verdict verdict;
  auto& delivered = model.delivered();
  if (delivered.empty() || delivered.front().first_beat != superframe / kBeat) return verdict;
  const auto& llr = delivered.front().llr;
  for (long i = framer.aw_len; i < superframe; i++) {
    if (llr[i] != std::max(line[superframe + i], -15)) return verdict;
  }
  verdict.match = true;
  verdict.errors = delivered.front().aw_errors;
  return verdict;
}

void set_bit(uint32_t* words, int index, int bit) {
  uint32_t mask = 1u << (index % 32);
  words[index / 32] = bit ? (words[index / 32] | mask) : (words[index / 32] & ~mask);
}

class Bench {
 public:
  Bench() : top_(std::make_unique<Vczf_hunt_group>()) {
    top_->clk = 0;
    top_->advance = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Vczf_hunt_group& top() { return *top_; }
  long cycles() const { return cycles_; }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycles_++;
  }

 private:
  std::unique_ptr<Vczf_hunt_group> top_;
  long cycles_ = 0;
};

czf::FramerSettings block_settings(const Block& block, czf::Rng& rng) {
  czf::FramerSettings framer = czf::default_framer_settings();
  framer.aw_len = block.aw_len;
  framer.tolerance = block.tolerance >= 0 ? block.tolerance : static_cast<int>(rng.next() % 32);
  framer.presync = 1;
  framer.loss = 1;
  for (auto& bit : framer.aw) bit = block.zero_word ? 0 : static_cast<uint8_t>(rng.bit());
  return framer;
}

// Random windows, most with one or two noisy copies of the word near the tolerance
Vector make_vector(const czf::FramerSettings& framer, bool zero_word, czf::Rng& rng) {
  Vector vector;
  for (auto& bit : vector.window) bit = zero_word ? (rng.uniform() < 0.02) : static_cast<uint8_t>(rng.bit());
  int copies = rng.uniform() < 0.8 ? 1 + static_cast<int>(rng.next() % 2) : 0;
  int planted = static_cast<int>(rng.next() % kGroup);
  for (int copy = 0; copy < copies; copy++) {
    int position = static_cast<int>(rng.next() % kGroup);
    if (copy == 0) planted = position;
    int flips = std::max(0, framer.tolerance - 2 + static_cast<int>(rng.next() % 5));
    if (rng.uniform() < 0.2) flips = 0;
    for (int i = 0; i < framer.aw_len; i++) vector.window[position + i] = framer.aw[i];
    for (int flip = 0; flip < flips; flip++) vector.window[position + rng.next() % framer.aw_len] ^= 1;
  }
  vector.check_offset = (copies && rng.uniform() < 0.5) ? planted : static_cast<int>(rng.next() % kGroup);
  return vector;
}

struct Slot {
  bool valid = false;
  int id = -1;
};

// Run one block through an elastic pipeline like the framer's stages 1 to 5
bool run_block(Bench& bench, const Block& block) {
  czf::Rng rng(czf::seed_of(block.name));
  const czf::Profile profile = [] {
    czf::Profile geometry;
    geometry.z = 20;
    geometry.mb = 4;
    geometry.nb = 12;
    return geometry;
  }();
  const czf::FramerSettings framer = block_settings(block, rng);

  // Take the expected verdicts from the model
  std::vector<Vector> vectors;
  for (int v = 0; v < block.vectors; v++) {
    Vector vector = make_vector(framer, block.zero_word, rng);
    for (int p = 0; p < kGroup; p++) vector.verdict[p] = model_verdict(profile, framer, &vector.window[p], rng);
    vectors.push_back(vector);
  }

  auto& top = bench.top();
  for (int i = 0; i < kAwMax; i++) {
    set_bit(top.aw_word.data(), i, i < framer.aw_len && framer.aw[i]);
    set_bit(top.aw_mask.data(), i, i < framer.aw_len);
  }
  top.tolerance = framer.tolerance;

  std::array<Slot, kStages + 1> stage{};
  int next = 0;
  int checked = 0;
  int found = 0;
  int check_matches = 0;
  std::array<int, kGroup> found_at{};
  int mismatched = 0;
  std::vector<std::string> details;
  const long start = bench.cycles();

  while (checked < block.vectors) {
    if (bench.cycles() - start > kWatchdogCycles) {
      std::printf("FAIL %s: cycle watchdog expired after %ld cycles\n", block.name.c_str(), kWatchdogCycles);
      return false;
    }

    // Move the stages, drained at the end with random stalls
    std::array<bool, kStages + 2> free{};
    std::array<bool, kStages + 1> move{};
    free[kStages + 1] = rng.uniform() >= block.stall;
    for (int i = kStages; i >= 1; i--) {
      move[i] = stage[i].valid && free[i + 1];
      free[i] = !stage[i].valid || move[i];
    }

    // Drive the beat of stage 1 and the checked position of stage 3
    const Window& window = stage[1].valid ? vectors[stage[1].id].window : vectors[rng.next() % vectors.size()].window;
    for (int i = 0; i < kWindow; i++) set_bit(top.window.data(), i, window[i]);
    top.check_offset = stage[3].valid ? vectors[stage[3].id].check_offset : rng.next() % kGroup;
    top.advance = (move[1] ? 1 : 0) | (move[2] ? 2 : 0) | (move[3] ? 4 : 0) | (move[4] ? 8 : 0);
    bench.tick();

    // The inputs are registered, so the outputs now show the stages as they were before this step
    if (stage[kStages].valid) {
      const Vector& vector = vectors[stage[kStages].id];
      int lowest = -1;
      for (int p = kGroup - 1; p >= 0; p--) {
        if (vector.verdict[p].match) lowest = p;
      }
      const Verdict& checked_verdict = vector.verdict[vector.check_offset];
      bool ok = top.found == (lowest >= 0) && (lowest < 0 || top.found_offset == lowest) &&
                top.check_match == checked_verdict.match &&
                (!checked_verdict.match || top.check_errors == checked_verdict.errors);
      if (!ok && details.size() < 5) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "vector %d: found %d at %d, check %d with %d errors; model %d at %d, check %d with %d errors",
                      stage[kStages].id, top.found, top.found_offset, top.check_match, top.check_errors,
                      lowest >= 0, lowest, checked_verdict.match, checked_verdict.errors);
        details.push_back(text);
      }
      mismatched += !ok;
    }

    // Advance the stages and take the next vector after input gaps
    for (int i = kStages; i >= 1; i--) {
      if (!move[i]) continue;
      if (i == kStages) {
        const Vector& vector = vectors[stage[i].id];
        checked++;
        for (int p = 0; p < kGroup; p++) {
          if (vector.verdict[p].match) {
            found++;
            found_at[p]++;
            break;
          }
        }
        check_matches += vector.verdict[vector.check_offset].match;
      } else {
        stage[i + 1] = stage[i];
      }
      stage[i].valid = false;
    }
    if (!stage[1].valid && next < block.vectors && rng.uniform() >= block.gap) stage[1] = {true, next++};
  }

  // Let the registered inputs settle before the next block changes the settings
  top.advance = 0;
  bench.tick();
  bench.tick();

  int offsets = 0;
  for (int count : found_at) offsets += count > 0;
  bool passed = mismatched == 0;
  std::printf("%s %s: %d windows, aw_len %d, tolerance %d, %d found at %d of %d offsets, %d checks matched\n",
              passed ? "PASS" : "FAIL", block.name.c_str(), checked, framer.aw_len, framer.tolerance, found, offsets,
              kGroup, check_matches);
  for (const auto& detail : details) std::printf("  %s\n", detail.c_str());
  if (!passed) std::printf("  %d checks differ from the model\n", mismatched);
  if (Verilated::threadContextp()->gotError()) {
    Verilated::threadContextp()->gotError(false);
    std::printf("  assertion failed in the RTL\n");
    passed = false;
  }
  std::fflush(stdout);
  return passed;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->fatalOnError(false);

  const std::vector<Block> blocks = {
      {"hunt_group_aw32_tol0", 32, 0, false, 0.3, 0.2, 400},
      {"hunt_group_aw64_tol8", 64, 8, false, 0.3, 0.2, 400},
      {"hunt_group_aw128_tol31", 128, 31, false, 0.3, 0.2, 400},
      {"hunt_group_aw100_stream", 100, -1, false, 0.0, 0.0, 400},
      {"hunt_group_aw48_random", 48, -1, false, 0.5, 0.4, 400},
      {"hunt_group_zero_word", 40, 2, true, 0.3, 0.2, 200},
  };

  std::printf("hunt_group: czf_hunt at %d start positions against the reference model\n", kGroup);
  std::fflush(stdout);
  Bench bench;
  for (int i = 0; i < 4; i++) bench.tick();
  int failed = 0;
  for (const auto& block : blocks) failed += !run_block(bench, block);
  std::printf("hunt_group: %zu passed, %d failed\n", blocks.size() - failed, failed);
  return failed ? 1 : 0;
}
