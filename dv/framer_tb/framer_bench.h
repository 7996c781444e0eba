// Framer testbench line source, core stand-ins and bench

#ifndef FRAMER_BENCH_H
#define FRAMER_BENCH_H

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "../cover/cover_dump.h"
#include "Vczf_framer_harness.h"
#include "czf_model.h"
#include "verilated.h"

namespace framer_tb {

constexpr int kBeat = 256;
constexpr int kLlrBits = 5;
// Built at full size unless the build names the layout configuration's sizes
#ifndef FRAMER_TB_CORES
#define FRAMER_TB_CORES 6
#endif
#ifndef FRAMER_TB_Z_MAX
#define FRAMER_TB_Z_MAX 256
#endif
constexpr int kCores = FRAMER_TB_CORES;
constexpr int kLanes = 8;
constexpr int kZmax = FRAMER_TB_Z_MAX;
constexpr int kHistory = 8;
constexpr int kOff = 0;
constexpr int kHunt = 1;
constexpr int kPresync = 2;
constexpr int kLock = 3;
constexpr long kWatchdogCycles = 800000;

uint64_t seed_of(const std::string& name) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (unsigned char c : name) {
    hash ^= c;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

czf::Profile geometry(int z, int mb, int nb) {
  czf::Profile profile;
  profile.z = z;
  profile.mb = mb;
  profile.nb = nb;
  return profile;
}

// Line source with the alignment word at each superframe start and random LLRs elsewhere
class Line {
 public:
  Line(const czf::Profile& profile, const czf::FramerSettings& framer, uint64_t seed)
      : profile_(profile), framer_(framer), rng_(seed) {}

  void skip_bits(int count) {
    skipped_ += count;
    for (int i = 0; i < count; i++) llr_.push_back(random_llr(rng_.bit()));
  }
  // Copy of the alignment word outside the superframe grid
  void add_word() {
    skipped_ += framer_.aw_len;
    for (int i = 0; i < framer_.aw_len; i++) llr_.push_back(random_llr(framer_.aw[i]));
  }
  void set_error_rate(double rate) { error_rate_ = rate; }
  // Switch the line to another profile from a superframe on, and keep its LLRs for a model
  void switch_at(long index, const czf::Profile& profile) {
    switch_index_ = index;
    next_profile_ = profile;
  }
  void prepare(long superframes) {
    while (superframes_ < superframes) add_superframe();
  }
  const czf::Llrs& tail() const { return tail_; }
  // Superframes whose alignment word is inverted, counted from the first
  void corrupt(long superframe) { corrupt_.insert(superframe); }
  long superframes() const { return superframes_; }
  long bits_sent() const { return bits_sent_; }
  long skipped() const { return skipped_; }

  czf::Llrs next_beat() {
    while (static_cast<int>(llr_.size()) < kBeat) add_superframe();
    czf::Llrs beat(llr_.begin(), llr_.begin() + kBeat);
    llr_.erase(llr_.begin(), llr_.begin() + kBeat);
    bits_sent_ += kBeat;
    return beat;
  }

 private:
  int random_llr(int bit) {
    int magnitude = static_cast<int>(rng_.next() % 16);
    return bit ? -1 - magnitude : magnitude;
  }

  void add_superframe() {
    if (switch_index_ >= 0 && superframes_ == switch_index_) profile_ = next_profile_;
    long bits = 8L * profile_.n();
    bool inverted = corrupt_.count(superframes_) != 0;
    czf::Llrs llr(bits);
    for (long i = 0; i < bits; i++) {
      int bit = i < framer_.aw_len ? (framer_.aw[i] ^ (inverted ? 1 : 0)) : rng_.bit();
      llr[i] = random_llr(bit);
    }
    if (error_rate_ > 0) czf::inject_sign_errors(llr, error_rate_, rng_);
    llr_.insert(llr_.end(), llr.begin(), llr.end());
    if (switch_index_ >= 0 && superframes_ >= switch_index_) tail_.insert(tail_.end(), llr.begin(), llr.end());
    superframes_++;
  }

  czf::Profile profile_;
  czf::FramerSettings framer_;
  czf::Rng rng_;
  std::deque<int> llr_;
  std::set<long> corrupt_;
  double error_rate_ = 0;
  long switch_index_ = -1;
  czf::Profile next_profile_;
  czf::Llrs tail_;
  long superframes_ = 0;
  long bits_sent_ = 0;
  long skipped_ = 0;
};

// Decoder core as the dispatcher sees it, with a buffer, a decode slot and a queue slot
struct CoreStub {
  std::vector<int> buffer = std::vector<int>(64 * 256, 0);
  std::vector<int> written = std::vector<int>(64, 0);
  bool owned = false;
  bool decoding = false;
  bool queued = false;
  int decode_tag = 0;
  int queued_tag = 0;
  long done_at = 0;
  long free_at = 0;
  bool ibuf_free(long now) const { return now >= free_at; }
  bool idle() const { return !decoding && !queued; }
};

struct StatusRecord {
  long cycle = -1;
  uint32_t free = 0;
  uint32_t idle = 0;
  std::array<int, 6> tag{};
};

struct ExpectedCodeword {
  czf::Llrs llr;
  int cw_index = 0;
};

class Bench {
 public:
  Bench() : dut_(std::make_unique<Vczf_framer_harness>()), rng_(seed_of("seed_framer_bench")) {
    dut_->rst_n = 1;
    dut_->clk = 0;
    dut_->beat_ready = 1;
    dut_->rx_enable = 0;
    dut_->rx_hold = 0;
    dut_->s_axis_llr_tvalid = 0;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;
    tick();
  }

  ~Bench() {
    dut_->final();
    czf_cover::dump(dut_->contextp(), "framer");
  }

  // Settings and profile, written while the framer is off
  void configure(const czf::Profile& profile, const czf::FramerSettings& framer) {
    profile_ = profile;
    framer_ = framer;
    for (int w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (int i = 0; i < 32; i++) word |= static_cast<uint32_t>(framer.aw[32 * w + i] & 1) << i;
      dut_->aw_word[w] = word;
    }
    dut_->aw_len = framer.aw_len;
    dut_->tolerance = framer.tolerance;
    dut_->presync = framer.presync;
    dut_->loss = framer.loss;
    dut_->hdr_z = profile.z;
    dut_->hdr_mb = profile.mb;
    dut_->hdr_nb = profile.nb;
  }

  void start(Line* line) {
    if (!superframe_.empty()) fail("partial superframe left at the stop");
    if (compare_ && !event_errors_.empty()) fail("superframe event without its superframe");
    superframe_.clear();
    run_open_ = false;
    expected_.clear();
    expected_cw_.clear();
    got_cw_.clear();
    event_errors_.clear();
    accepted_ = 0;
    dropped_at_start_ = 0;
    lock_beats_ = -1;
    delivered_ = 0;
    line_ = line;
    model_ = std::make_unique<czf::RxFramer>(profile_, framer_);
    model_superframes_ = 0;
    rtl_locks_ = rtl_losses_ = 0;
    dut_->rx_enable = 1;
  }

  // Clear the enable and wait for the framer to go idle
  bool stop(long limit = 200000) {
    dut_->rx_enable = 0;
    for (long i = 0; i < limit && !watchdog_; i++) {
      if (dut_->rx_idle) {
        line_ = nullptr;
        return true;
      }
      tick();
    }
    line_ = nullptr;
    return false;
  }

  void tick() {
    ++cycles_;
    if (++case_cycles_ > kWatchdogCycles) {
      watchdog_ = true;
      return;
    }

    // Core status for this cycle
    uint32_t free_bits = 0;
    uint32_t idle_bits = 0;
    uint32_t tag_bits = 0;
    for (int c = 0; c < kCores; c++) {
      CoreStub& core = cores_[c];
      if (core.decoding && cycles_ >= core.done_at) {
        core.decoding = false;
        if (core.queued) {
          core.queued = false;
          core.decoding = true;
          core.decode_tag = core.queued_tag;
          core.free_at = cycles_ + 1 + static_cast<long>(rng_.next() % free_spread_);
          core.done_at = core.free_at + static_cast<long>(rng_.next() % decode_spread_);
        }
      }
      free_bits |= static_cast<uint32_t>(core.ibuf_free(cycles_)) << c;
      idle_bits |= static_cast<uint32_t>(core.idle()) << c;
      tag_bits |= static_cast<uint32_t>(core.decoding ? core.decode_tag : core.queued_tag) << (5 * c);
    }
    dut_->core_ibuf_free = free_bits;
    dut_->core_idle = idle_bits;
    dut_->core_decode_tag = tag_bits;
    StatusRecord& record = history_[cycles_ % kHistory];
    record.cycle = cycles_;
    record.free = free_bits;
    record.idle = idle_bits;
    for (int c = 0; c < kCores; c++) record.tag[c] = static_cast<int>(tag_bits >> (5 * c) & 31);
    dut_->dispatch_mode = dispatch_;

    // Source and sink for this cycle
    if (!in_valid_ && line_ && feed_ && rng_.uniform() >= gap_) {
      in_beat_ = line_->next_beat();
      in_valid_ = true;
    }
    dut_->s_axis_llr_tvalid = in_valid_;
    if (in_valid_) {
      for (int w = 0; w < kBeat * kLlrBits / 32; w++) dut_->s_axis_llr_tdata[w] = 0;
      for (int i = 0; i < kBeat; i++) {
        uint32_t value = static_cast<uint32_t>(in_beat_[i]) & 0x1F;
        int bit = kLlrBits * i;
        dut_->s_axis_llr_tdata[bit / 32] |= value << (bit % 32);
        if (bit % 32 > 27) dut_->s_axis_llr_tdata[bit / 32 + 1] |= value >> (32 - bit % 32);
      }
    }
    dut_->beat_ready = rng_.uniform() >= stall_;
    dut_->clk = 0;
    dut_->eval();

    // Sample before the edge, with no transfer in reset
    if (!dut_->rst_n) {
      held_before_ = false;
      dut_->clk = 1;
      dut_->eval();
      return;
    }
    bool in_fire = dut_->s_axis_llr_tvalid && dut_->s_axis_llr_tready;
    bool loaded = dut_->input_loaded;
    bool out_fire = dut_->beat_taken;
    if (dispatch_) check_dispatch();
    int state = dut_->rx_state;
    if (trace_) {
      std::printf("%6ld st=%d in=%d/%d out=%d/%d cnt=%d s=%d l=%d i=%d idle=%d\n", cycles_, state,
                  dut_->s_axis_llr_tvalid, dut_->s_axis_llr_tready, dut_->beat_valid, dut_->beat_ready,
                  dut_->beat_count, dut_->beat_cw_start, dut_->beat_cw_last, dut_->beat_cw_index, dut_->rx_idle);
    }
    if (dut_->ev_superframe && compare_) event_errors_.push_back(dut_->ev_aw_errors);
    if (out_fire) take_beat();
    if (dut_->ev_lock_gained && rtl_locks_++ == 0) lock_beats_ = accepted_;
    if (dut_->ev_lock_lost) rtl_losses_++;
    if (dut_->rx_held && dut_->beat_valid) fail("beat offered while rx_held");

    // Check that a held framer stays held until the hold falls, which the switch relies on
    if (held_before_ && !dut_->rx_held) fail("rx_held fell at cycle " + std::to_string(cycles_) + " with rx_hold high");
    held_before_ = dut_->rx_hold && dut_->rx_held;

    dut_->clk = 1;
    dut_->eval();

    if (in_fire) {
      taken_total_++;
      if (!loaded && accepted_ == 0) dropped_at_start_++;
      in_valid_ = false;
      if (loaded) accepted_++;
      if (loaded && model_) {
        model_->push_beat(in_beat_);
        collect_model();
      }
    }
  }

  void run(long count) {
    for (long i = 0; i < count && !watchdog_; i++) tick();
  }

  bool run_until(const std::function<bool()>& done, long limit) {
    for (long i = 0; i < limit && !watchdog_; i++) {
      if (done()) return true;
      tick();
    }
    return done();
  }

  // Deliver every superframe the model has delivered so far
  bool drain(long limit = 400000) {
    long target = model_superframes_;
    return run_until([&] { return delivered_ >= target; }, limit);
  }

  void fail(const std::string& what) {
    failures_++;
    if (errors_.size() < 8) errors_.push_back(what);
  }

  Vczf_framer_harness* dut() { return dut_.get(); }
  czf::RxFramer* model() { return model_.get(); }
  void set_gap(double gap) { gap_ = gap; }
  void set_stall(double stall) { stall_ = stall; }
  void set_feed(bool feed) { feed_ = feed; }
  void set_compare(bool compare) { compare_ = compare; }
  void set_dispatch(bool dispatch, long decode_spread, long free_spread) {
    dispatch_ = dispatch;
    decode_spread_ = decode_spread;
    free_spread_ = free_spread;
    committed_ = 0;
    matched_ = 0;
    choices_ = 0;
    expected_cw_.clear();
    got_cw_.clear();
    for (auto& core : cores_) core = CoreStub();
  }
  long committed() const { return committed_; }
  long choices() const { return choices_; }
  void detach_model() { model_.reset(); }
  void set_expected(std::deque<czf::RxSuperframe> expected) { expected_ = std::move(expected); }
  size_t expected_left() const { return expected_.size(); }
  long matched() const { return matched_; }
  long lock_beats() const { return lock_beats_; }
  long delivered() const { return delivered_; }
  long model_superframes() const { return model_superframes_; }
  long rtl_locks() const { return rtl_locks_; }
  long rtl_losses() const { return rtl_losses_; }
  long beats_taken() const { return accepted_; }
  long taken_total() const { return taken_total_; }
  long last_first_beat() const { return last_first_beat_; }
  long dropped_at_start() const { return dropped_at_start_; }
  long cycles() const { return cycles_; }
  bool watchdog() const { return watchdog_; }
  const std::vector<std::string>& errors() const { return errors_; }
  long failures() const { return failures_; }
  void clear_errors() {
    errors_.clear();
    failures_ = 0;
    case_cycles_ = 0;
    watchdog_ = false;
    delivered_ = 0;
  }

  // Asynchronous reset for a few cycles with traffic running
  void pulse_reset(int cycles) {
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) tick();
    model_.reset();
    expected_.clear();
    event_errors_.clear();
    superframe_.clear();
    run_open_ = false;
    next_tag_ = 0;
    starts_.clear();
    start_count_ = 0;
    claim_from_.fill(-1);
    choice_from_ = cycles_ + 4;
    dut_->rst_n = 1;
  }

 private:
  void collect_model() {
    auto& queue = model_->delivered();
    while (!queue.empty()) {
      const czf::Llrs& llr = queue.front().llr;
      for (int index = 0; index < 8; index++) {
        ExpectedCodeword codeword;
        codeword.llr.assign(llr.begin() + index * profile_.n(), llr.begin() + (index + 1) * profile_.n());
        codeword.cw_index = index;
        expected_cw_.push_back(std::move(codeword));
      }
      match_codewords();
      last_first_beat_ = queue.front().first_beat;
      expected_.push_back(std::move(queue.front()));
      queue.pop_front();
      model_superframes_++;
    }
  }

  // Input buffer writes and commits against the model's codewords
  void check_dispatch() {
    int z = profile_.z;
    uint32_t valid = dut_->ibuf_wr_valid;
    if (valid & (valid - 1)) fail("write to two cores at once");
    for (int c = 0; c < kCores && valid; c++) {
      if (!(valid >> c & 1)) continue;
      CoreStub& core = cores_[c];
      if (!core.owned) {
        if (!core.ibuf_free(cycles_)) fail("codeword started on core " + std::to_string(c) + " without a free buffer");
        check_choice(c);
        claim_from_[c] = cycles_;
        claim_to_[c] = 1L << 60;
        starts_.push_back({cycles_ - 1, c});
        if (starts_.size() > 8) starts_.pop_front();
        start_count_++;
        core.owned = true;
        std::fill(core.written.begin(), core.written.end(), 0);
      }
      for (int lane = 0; lane < kLanes; lane++) {
        if (!(dut_->ibuf_wr_enable >> lane & 1)) continue;
        int address = static_cast<int>((dut_->ibuf_wr_address >> (3 * lane)) & 7);
        int block = 8 * address + lane;
        if (block >= profile_.nb) fail("write to block " + std::to_string(block) + " past nb");
        if (block >= profile_.nb) continue;
        core.written[block]++;
        for (int t = 0; t < z; t++) {
          int bit = kLlrBits * (lane * kZmax + t);
          uint64_t pair = dut_->ibuf_wr_llr[bit / 32];
          if (bit / 32 + 1 < kLanes * kZmax * kLlrBits / 32) {
            pair |= static_cast<uint64_t>(dut_->ibuf_wr_llr[bit / 32 + 1]) << 32;
          }
          int value = static_cast<int>((pair >> (bit % 32)) & 0x1F);
          core.buffer[block * z + t] = value >= 16 ? value - 32 : value;
        }
      }
    }

    uint32_t commit = dut_->ibuf_commit;
    if (commit & (commit - 1)) fail("commit to two cores at once");
    for (int c = 0; c < kCores && commit; c++) {
      if (!(commit >> c & 1)) continue;
      CoreStub& core = cores_[c];
      committed_++;
      int tag = dut_->desc_tag;
      if (tag != next_tag_) fail("tag " + std::to_string(tag) + " where " + std::to_string(next_tag_));
      next_tag_ = (tag + 1) % 32;
      for (int b = 0; b < profile_.nb; b++) {
        if (core.written[b] != 1) {
          fail("block " + std::to_string(b) + " written " + std::to_string(core.written[b]) + " times");
          break;
        }
      }
      ExpectedCodeword got;
      got.llr.assign(core.buffer.begin(), core.buffer.begin() + profile_.n());
      got.cw_index = dut_->desc_cw_index;
      int align = got.cw_index == 0 ? framer_.aw_len : 0;
      if (dut_->desc_align_len != align || dut_->desc_z != profile_.z || dut_->desc_nb != profile_.nb ||
          dut_->desc_kb != profile_.nb - profile_.mb) {
        fail("descriptor wrong for codeword " + std::to_string(committed_ - 1));
      }
      got_cw_.push_back(std::move(got));
      match_codewords();

      // The core takes the codeword from the next cycle on
      claim_to_[c] = cycles_;
      core.owned = false;
      if (core.decoding) {
        core.queued = true;
        core.queued_tag = tag;
        core.free_at = 1L << 60;
      } else {
        core.decoding = true;
        core.decode_tag = tag;
        core.free_at = cycles_ + 2 + static_cast<long>(rng_.next() % free_spread_);
        core.done_at = core.free_at + static_cast<long>(rng_.next() % decode_spread_);
      }
    }
  }

  // Check the core choice against the status three cycles before the first write, because the
  // choice is registered twice. The rule picks an idle core with a free buffer, lowest first, else
  // the busy one decoding the oldest tag.
  void check_choice(int chosen) {
    long at = cycles_ - 3;
    const StatusRecord& record = history_[at % kHistory];
    if (at < choice_from_ || record.cycle != at) return;
    long starts_before = start_count_;
    uint32_t taken = 0;
    for (const auto& start : starts_) {
      if (start.first >= at) starts_before--;
      if (start.first == at) taken |= 1u << start.second;
    }
    int next_tag = static_cast<int>(starts_before % 32);
    uint32_t usable = 0;
    for (int c = 0; c < kCores; c++) {
      bool claimed = claim_from_[c] >= 0 && claim_from_[c] <= at && at <= claim_to_[c];
      if ((record.free >> c & 1) && !claimed && !(taken >> c & 1)) usable |= 1u << c;
    }
    int want = -1;
    uint32_t idle = usable & record.idle;
    uint32_t busy = usable & ~record.idle;
    if (idle) {
      for (want = 0; !(idle >> want & 1); want++) {
      }
    } else {
      int best_age = -1;
      for (int c = 0; c < kCores; c++) {
        int age = (next_tag - record.tag[c] + 32) % 32;
        if ((busy >> c & 1) && age > best_age) {
          best_age = age;
          want = c;
        }
      }
    }
    choices_++;
    if (want != chosen) {
      fail("codeword started on core " + std::to_string(chosen) + " where the rule gives " + std::to_string(want));
    }
  }

  // The model delivers whole superframes, so committed codewords wait for it
  void match_codewords() {
    while (!got_cw_.empty() && !expected_cw_.empty()) {
      const ExpectedCodeword& got = got_cw_.front();
      const ExpectedCodeword& want = expected_cw_.front();
      if (got.llr != want.llr) {
        size_t at = 0;
        while (at < got.llr.size() && got.llr[at] == want.llr[at]) at++;
        fail("codeword " + std::to_string(matched_) + " differs at LLR " + std::to_string(at));
      }
      if (got.cw_index != want.cw_index) fail("cw_index wrong for codeword " + std::to_string(matched_));
      matched_++;
      got_cw_.pop_front();
      expected_cw_.pop_front();
    }
  }

  // A run of whole superframes starts at the marked LLR of a beat and ends at the marked LLR of a
  // later beat, or at the end of the beat before the next run starts
  void take_beat() {
    int count = dut_->beat_count;
    bool first = dut_->beat_cw_start;
    bool last = dut_->beat_cw_last;
    long frame = 8L * profile_.n();

    // Marks and sidebands
    if (first && last) fail("run start and run end in one beat");
    if (first && run_open_ && !superframe_.empty()) fail("run started inside a superframe");
    if (!first && !run_open_) fail("beat delivered outside a run");
    if (count < 1 || count > kBeat || (last && count == kBeat)) fail("count " + std::to_string(count) + " out of range");
    if (!first && !last && count != kBeat) fail("count " + std::to_string(count) + " on a beat inside a run");
    int align = dut_->beat_align_len;
    if (align != (first ? framer_.aw_len : 0)) fail("align_len wrong");
    if (first) run_open_ = true;

    // The dispatcher clamps -16, so the comparison does too
    int from = first ? kBeat - count : 0;
    int to = last ? count : kBeat;
    for (int i = from; i < to; i++) {
      int bit = kLlrBits * i;
      uint64_t pair = dut_->beat_llr[bit / 32];
      if (bit / 32 + 1 < kBeat * kLlrBits / 32) pair |= static_cast<uint64_t>(dut_->beat_llr[bit / 32 + 1]) << 32;
      int value = static_cast<int>((pair >> (bit % 32)) & 0x1F);
      if (value >= 16) value -= 32;
      superframe_.push_back(std::max(value, -15));
    }
    while (static_cast<long>(superframe_.size()) >= frame) compare_superframe(frame);
    if (last) {
      if (!superframe_.empty()) fail("run ended inside a superframe");
      superframe_.clear();
      run_open_ = false;
    }
  }

  // Whole superframe against the model
  void compare_superframe(long frame) {
    czf::Llrs got(superframe_.begin(), superframe_.begin() + frame);
    superframe_.erase(superframe_.begin(), superframe_.begin() + frame);
    delivered_++;
    if (!compare_) return;
    if (expected_.empty()) {
      fail("superframe delivered that the model did not deliver");
      return;
    }
    const czf::RxSuperframe& want_sf = expected_.front();
    if (want_sf.llr != got) {
      size_t at = 0;
      while (at < got.size() && at < want_sf.llr.size() && got[at] == want_sf.llr[at]) at++;
      fail("superframe " + std::to_string(delivered_ - 1) + " differs at LLR " + std::to_string(at));
    }
    if (event_errors_.empty()) {
      fail("superframe without its event");
    } else {
      if (event_errors_.front() != want_sf.aw_errors) {
        fail("aw_errors " + std::to_string(event_errors_.front()) + " where " + std::to_string(want_sf.aw_errors));
      }
      event_errors_.pop_front();
    }
    expected_.pop_front();
  }

  std::unique_ptr<Vczf_framer_harness> dut_;
  czf::Rng rng_;
  czf::Profile profile_;
  czf::FramerSettings framer_;
  Line* line_ = nullptr;
  std::unique_ptr<czf::RxFramer> model_;
  std::deque<czf::RxSuperframe> expected_;
  std::deque<int> event_errors_;
  czf::Llrs in_beat_;
  bool in_valid_ = false;
  bool feed_ = true;
  bool compare_ = true;
  bool dispatch_ = false;
  long decode_spread_ = 100;
  long committed_ = 0;
  std::array<CoreStub, 6> cores_;
  std::deque<ExpectedCodeword> expected_cw_;
  std::deque<ExpectedCodeword> got_cw_;
  long matched_ = 0;
  int next_tag_ = 0;
  std::array<StatusRecord, kHistory> history_;
  std::array<long, 6> claim_from_{-1, -1, -1, -1, -1, -1};
  std::array<long, 6> claim_to_{};
  std::deque<std::pair<long, int>> starts_;
  long start_count_ = 0;
  long choice_from_ = 0;
  long choices_ = 0;
  long free_spread_ = 20;
  bool trace_ = std::getenv("FRAMER_TB_TRACE") != nullptr;
  long accepted_ = 0;
  long taken_total_ = 0;
  long dropped_at_start_ = 0;
  long last_first_beat_ = 0;
  long lock_beats_ = -1;
  double gap_ = 0;
  double stall_ = 0;
  std::deque<int> superframe_;
  bool run_open_ = false;
  long delivered_ = 0;
  long model_superframes_ = 0;
  long rtl_locks_ = 0;
  long rtl_losses_ = 0;
  long cycles_ = 0;
  long case_cycles_ = 0;
  bool watchdog_ = false;
  bool held_before_ = false;
  long failures_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace framer_tb

#endif
