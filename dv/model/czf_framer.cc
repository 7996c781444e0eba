// Superframe transmit and receive framer

#include <algorithm>
#include <stdexcept>

#include "czf_model.h"

namespace czf {

namespace {

constexpr int kBeatBits = 256;
constexpr int kCodewordsPerSuperframe = 8;

// Reset alignment word, AW_WORD3 down to AW_WORD0
constexpr uint32_t kResetWord[4] = {0x1E2DB478u, 0xC3A569F0u, 0xE1D24B87u, 0x5A0F3C96u};

void check_alignment(const Profile& profile, const FramerSettings& framer) {
  if (framer.aw_len < 32 || framer.aw_len > 128) throw std::invalid_argument("framer: aw_len outside 32..128");
  if (framer.aw_len >= profile.k()) throw std::invalid_argument("framer: aw_len not below k");
}

}  // namespace

FramerSettings default_framer_settings() {
  FramerSettings framer;
  for (int i = 0; i < 128; i++) framer.aw[i] = kResetWord[i / 32] >> (i % 32) & 1u;
  framer.aw_len = 64;
  framer.tolerance = 8;
  framer.presync = 2;
  framer.loss = 4;
  return framer;
}

Bits tx_superframe(const Profile& profile, const FramerSettings& framer, const Bits& payload) {
  check_alignment(profile, framer);
  int k = profile.k();
  int length = framer.aw_len;
  if (static_cast<int>(payload.size()) != kCodewordsPerSuperframe * k - length) {
    throw std::invalid_argument("tx_superframe: payload is not 8*k - aw_len bits");
  }
  Bits line;
  line.reserve(static_cast<size_t>(kCodewordsPerSuperframe) * profile.n());
  Bits info(k);
  auto next = payload.begin();
  for (int index = 0; index < kCodewordsPerSuperframe; index++) {
    int start = index == 0 ? length : 0;
    if (index == 0) std::copy(framer.aw.begin(), framer.aw.begin() + length, info.begin());
    std::copy(next, next + (k - start), info.begin() + start);
    next += k - start;
    Bits codeword = encode(profile, info);
    line.insert(line.end(), codeword.begin(), codeword.end());
  }
  return line;
}

Bits payload_of(const Profile& profile, int aw_len, int cw_index, const Bits& hard) {
  int k = profile.k();
  if (static_cast<int>(hard.size()) < k) throw std::invalid_argument("payload_of: fewer than k bits");
  int start = cw_index == 0 ? aw_len : 0;
  return Bits(hard.begin() + start, hard.begin() + k);
}

struct RxFramer::Impl {
  Profile profile;
  FramerSettings framer;
  long superframe_bits = 0;

  // Received LLRs from line position base on
  std::vector<int> buffer;
  long base = 0;
  long beats = 0;

  State state = kHunt;
  long hunt_position = 0;
  long expected = 0;
  int presync_count = 0;
  int miss_count = 0;
  long locks = 0;
  long losses = 0;

  struct Pending {
    long position;
    long length;
    int aw_errors;
  };
  std::deque<Pending> pending;
  std::deque<RxSuperframe> delivered;

  long end() const { return base + static_cast<long>(buffer.size()); }
  int at(long position) const { return buffer[position - base]; }

  int mismatches(long position, int limit) const {
    int errors = 0;
    for (int i = 0; i < framer.aw_len; i++) {
      errors += (at(position + i) < 0) != (framer.aw[i] != 0);
      if (errors > limit) break;
    }
    return errors;
  }

  long next_beat_start(long position) const { return (position / kBeatBits + 1) * kBeatBits; }

  void advance() {
    int length = framer.aw_len;
    for (;;) {
      if (state == kHunt) {
        if (hunt_position + length > end()) break;
        if (mismatches(hunt_position, framer.tolerance) <= framer.tolerance) {
          state = kPresync;
          presync_count = 0;
          expected = hunt_position + superframe_bits;
        } else {
          hunt_position++;
        }
        continue;
      }
      if (expected + length > end()) break;
      int errors = mismatches(expected, length);
      bool match = errors <= framer.tolerance;
      if (state == kPresync) {
        if (!match) {
          state = kHunt;
          hunt_position = next_beat_start(expected);
          continue;
        }
        if (++presync_count >= framer.presync) {
          state = kLock;
          miss_count = 0;
          locks++;
          pending.push_back({expected, superframe_bits, errors});
        }
        expected += superframe_bits;
        continue;
      }

      // Locked
      miss_count = match ? 0 : miss_count + 1;
      if (miss_count >= framer.loss) {
        losses++;
        state = kHunt;
        hunt_position = next_beat_start(expected);
        continue;
      }
      pending.push_back({expected, superframe_bits, errors});
      expected += superframe_bits;
    }

    // Deliver complete superframes
    while (!pending.empty() && pending.front().position + pending.front().length <= end()) {
      const Pending& next = pending.front();
      RxSuperframe superframe;
      superframe.llr.assign(buffer.begin() + (next.position - base),
                            buffer.begin() + (next.position - base + next.length));
      for (int& value : superframe.llr) value = std::max(value, -15);
      for (int i = 0; i < length; i++) superframe.llr[i] = framer.aw[i] ? -15 : 15;
      superframe.aw_errors = next.aw_errors;
      superframe.first_beat = next.position / kBeatBits;
      delivered.push_back(std::move(superframe));
      pending.pop_front();
    }

    // Drop input no longer needed
    long keep = state == kHunt ? hunt_position : expected;
    if (!pending.empty()) keep = std::min(keep, pending.front().position);
    keep = std::min(keep, end());
    if (keep - base > (1l << 20)) {
      buffer.erase(buffer.begin(), buffer.begin() + (keep - base));
      base = keep;
    }
  }
};

RxFramer::RxFramer(const Profile& profile, const FramerSettings& framer) : impl_(std::make_shared<Impl>()) {
  check_alignment(profile, framer);
  if (framer.tolerance < 0 || framer.tolerance > 31 || framer.presync < 1 || framer.presync > 15 ||
      framer.loss < 1 || framer.loss > 15) {
    throw std::invalid_argument("RxFramer: framer setting out of range");
  }
  impl_->profile = profile;
  impl_->framer = framer;
  impl_->superframe_bits = static_cast<long>(kCodewordsPerSuperframe) * profile.n();
}

void RxFramer::push_beat(const Llrs& beat) {
  if (beat.size() != kBeatBits) throw std::invalid_argument("RxFramer: beat is not 256 LLRs");
  for (int value : beat) {
    if (value < -16 || value > 15) throw std::invalid_argument("RxFramer: LLR outside -16..15");
  }
  impl_->buffer.insert(impl_->buffer.end(), beat.begin(), beat.end());
  impl_->beats++;
  impl_->advance();
}

void RxFramer::switch_profile(const Profile& profile) {
  check_alignment(profile, impl_->framer);
  impl_->profile = profile;
  impl_->superframe_bits = static_cast<long>(kCodewordsPerSuperframe) * profile.n();
  if (impl_->state != kLock) {
    impl_->state = kHunt;
    impl_->hunt_position = impl_->end();
  }
}

RxFramer::State RxFramer::state() const { return impl_->state; }
long RxFramer::lock_count() const { return impl_->locks; }
long RxFramer::loss_count() const { return impl_->losses; }
long RxFramer::beats() const { return impl_->beats; }
std::deque<RxSuperframe>& RxFramer::delivered() { return impl_->delivered; }

}  // namespace czf
