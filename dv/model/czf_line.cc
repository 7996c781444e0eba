// Line models and statistics

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "czf_model.h"

namespace czf {

namespace {

constexpr uint64_t kMask32 = 0xFFFFFFFFull;
constexpr uint64_t kMask48 = 0xFFFFFFFFFFFFull;
constexpr double kTwoPi = 6.283185307179586476925;

uint64_t splitmix64(uint64_t& state) {
  uint64_t value = (state += 0x9E3779B97F4A7C15ull);
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

uint64_t rotate_left(uint64_t value, int count) { return (value << count) | (value >> (64 - count)); }

}  // namespace

// Statistics counters wrap at their register widths
void Stats::add_codeword(const Profile& profile, const DecodeResult& result) {
  if (result.iterations < 1 || result.iterations > 16) throw std::invalid_argument("Stats: iterations outside 1..16");
  decoded = (decoded + 1) & kMask32;
  uncorrectable = (uncorrectable + (result.uncorrectable ? 1 : 0)) & kMask32;
  corrected = (corrected + static_cast<uint64_t>(result.corrected)) & kMask48;
  code_bits = (code_bits + static_cast<uint64_t>(profile.n())) & kMask48;
  iter_hist[result.iterations - 1] = (iter_hist[result.iterations - 1] + 1) & kMask32;
}

void Stats::add_superframe(const RxSuperframe& superframe) {
  superframes = (superframes + 1) & kMask32;
  aw_errors = (aw_errors + static_cast<uint64_t>(superframe.aw_errors)) & kMask32;
}

void Stats::add_lock_loss() { lock_losses = (lock_losses + 1) & kMask32; }

// xoshiro256** seeded through splitmix64
Rng::Rng(uint64_t seed) {
  for (auto& word : state_) word = splitmix64(seed);
}

uint64_t Rng::next() {
  uint64_t result = rotate_left(state_[1] * 5, 7) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotate_left(state_[3], 45);
  return result;
}

double Rng::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

// Box-Muller, one value per call so the sequence depends only on the call count
double Rng::gaussian() {
  double u1 = 1.0 - uniform();
  double u2 = uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(kTwoPi * u2);
}

int Rng::bit() { return static_cast<int>(next() >> 63); }

std::vector<double> awgn_llr(const Bits& bits, const Channel& channel, Rng& rng) {
  double ebn0 = std::pow(10.0, channel.ebn0_db / 10.0);
  double variance = 1.0 / (2.0 * channel.rate * ebn0);
  double sigma = std::sqrt(variance);
  std::vector<double> llr(bits.size());
  for (size_t i = 0; i < bits.size(); i++) {
    double y = (bits[i] ? -1.0 : 1.0) + sigma * rng.gaussian();
    llr[i] = 2.0 * y / variance;
  }
  return llr;
}

Llrs quantize(const std::vector<double>& llr, double llr_scale) {
  Llrs out(llr.size());
  for (size_t i = 0; i < llr.size(); i++) {
    double value = std::round(llr[i] * llr_scale);
    out[i] = static_cast<int>(std::clamp(value, -16.0, 15.0));
  }
  return out;
}

// A flipped 0 becomes -1 and a flipped -16 becomes +15, so the sign bit always changes
void inject_sign_errors(Llrs& llr, double p, Rng& rng) {
  for (int& value : llr) {
    if (rng.uniform() >= p) continue;
    if (value == 0) {
      value = -1;
    } else if (value == -16) {
      value = 15;
    } else {
      value = -value;
    }
  }
}

uint64_t seed_of(const std::string& name) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (unsigned char c : name) {
    hash ^= c;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

Channel accuracy_channel(double ebn0_db) {
  Profile profile = default_profile();
  Channel channel;
  channel.ebn0_db = ebn0_db;
  channel.rate = static_cast<double>(profile.k()) / profile.n();
  channel.llr_scale = kAccuracyLlrScale;
  return channel;
}

std::vector<Llrs> accuracy_channel_codewords(int count, double ebn0_db, uint64_t seed, std::vector<Bits>* info) {
  Profile profile = default_profile();
  Channel channel = accuracy_channel(ebn0_db);
  Rng rng(seed);
  std::vector<Llrs> llrs;
  if (info) info->clear();
  for (int i = 0; i < count; i++) {
    Bits bits(profile.k());
    for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
    Bits codeword = encode(profile, bits);
    llrs.push_back(quantize(awgn_llr(codeword, channel, rng), channel.llr_scale));
    if (info) info->push_back(std::move(bits));
  }
  return llrs;
}

Llrs named_channel_codeword(const std::string& name, double ebn0_db, const FramerSettings* framer) {
  Profile profile = default_profile();
  Channel channel = accuracy_channel(ebn0_db);
  Rng rng(seed_of(name));
  Bits bits(profile.k());
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
  int aw_len = framer ? framer->aw_len : 0;
  for (int i = 0; i < aw_len; i++) bits[i] = framer->aw[i];
  Llrs llr = quantize(awgn_llr(encode(profile, bits), channel, rng), channel.llr_scale);

  // Pin the alignment positions as the receive framer does
  for (int i = 0; i < aw_len; i++) llr[i] = framer->aw[i] ? -15 : 15;
  return llr;
}

}  // namespace czf
