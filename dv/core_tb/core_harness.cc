// Decoder core drivers and monitors

#include "core_harness.h"

#include <algorithm>
#include <cstdio>
#include <limits>
#include <stdexcept>
#include <type_traits>

#include "../cover/cover_dump.h"
#include "core_profiles.h"
#include "Vczf_core_harness.h"
#include "verilated.h"

namespace core_tb {

namespace {

constexpr int kLlrWidth = 5;
constexpr int kWordWidth = 3;
constexpr int kRowWidth = 4;
constexpr int kWeightWidth = 6;
constexpr int kTagMask = 31;

// Field access on narrow and wide Verilator ports
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void put(T& target, int lsb, int width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  target = static_cast<T>((static_cast<uint64_t>(target) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void put(VlWide<N>& target, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      target[bit / 32] |= mask;
    } else {
      target[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
int bit_of(const VlWide<N>& source, int bit) {
  return static_cast<int>((source[bit / 32] >> (bit % 32)) & 1u);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
int bit_of(T source, int bit) {
  return static_cast<int>((static_cast<uint64_t>(source) >> bit) & 1u);
}

// Random value of a port field
uint64_t random_bits(czf::Rng& rng, int width) { return width >= 64 ? rng.next() : rng.next() & ((1ull << width) - 1); }

template <std::size_t N>
void fill_random(VlWide<N>& target, czf::Rng& rng) {
  for (std::size_t i = 0; i < N; i++) target[i] = static_cast<uint32_t>(rng.next());
}

std::vector<WriteBeat> plan_writes(WritePattern pattern, int nb, czf::Rng& rng) {
  std::vector<WriteBeat> beats;
  WriteBeat empty;
  empty.block.fill(-1);

  // Burst: eight blocks a cycle in column order
  if (pattern == WritePattern::kBurst) {
    for (int word = 0; word * kLanes < nb; word++) {
      WriteBeat beat = empty;
      for (int lane = 0; lane < kLanes; lane++) {
        if (word * kLanes + lane < nb) beat.block[lane] = word * kLanes + lane;
      }
      beats.push_back(beat);
    }
    return beats;
  }

  // Trickle: one block a cycle in column order, with gaps
  if (pattern == WritePattern::kTrickle) {
    for (int block = 0; block < nb; block++) {
      WriteBeat beat = empty;
      beat.block[block % kLanes] = block;
      beats.push_back(beat);
      for (int gap = below(rng, 3); gap > 0; gap--) beats.push_back(empty);
    }
    return beats;
  }

  // Scrambled: random order, random lane subsets, with gaps
  std::vector<int> blocks(nb);
  for (int block = 0; block < nb; block++) blocks[block] = block;
  for (int i = nb - 1; i > 0; i--) std::swap(blocks[i], blocks[below(rng, i + 1)]);
  std::deque<int> left(blocks.begin(), blocks.end());
  while (!left.empty()) {
    WriteBeat beat = empty;
    std::deque<int> later;
    while (!left.empty()) {
      int block = left.front();
      left.pop_front();
      if (beat.block[block % kLanes] < 0 && below(rng, 4) != 0) {
        beat.block[block % kLanes] = block;
      } else {
        later.push_back(block);
      }
    }
    left = later;
    if (std::any_of(beat.block.begin(), beat.block.end(), [](int block) { return block >= 0; })) beats.push_back(beat);
    if (below(rng, 3) == 0) beats.push_back(empty);
  }
  return beats;
}

}  // namespace

CoreHarness::CoreHarness(VerilatedContext* context, uint64_t seed)
    : top_(new Vczf_core_harness{context}), context_(context), rng_(seed) {
  if (sizeof(top_->obuf_data) * 8 != static_cast<size_t>(kLanes * kZMax)) {
    throw std::runtime_error("core harness: built for a core size other than " + std::to_string(kLanes) + " lanes of Z_MAX " +
                             std::to_string(kZMax));
  }
  top_->clk = 0;
  top_->rst_n = 1;
  randomize_idle_inputs();
  top_->eval();
  tag_counter_ = below(rng_, 32);
}

CoreHarness::~CoreHarness() {
  top_->final();
  czf_cover::dump(top_->contextp(), "core");
}

int CoreHarness::next_tag() { return tag_counter_++ & kTagMask; }

bool CoreHarness::res_valid() const { return top_->res_valid; }
bool CoreHarness::ibuf_free() const { return top_->status_ibuf_free; }
bool CoreHarness::idle() const { return top_->status_idle; }
// The reduced build drives the layout top, which has no port for the default code's figure
int CoreHarness::code_cycles_per_iter() const {
#ifdef CORE_TB_REDUCED
  return -1;
#else
  return top_->code_cycles_per_iter;
#endif
}

std::vector<std::string> CoreHarness::take_errors() {
  std::vector<std::string> taken;
  taken.swap(errors_);
  repeats_.clear();
  return taken;
}

void CoreHarness::error(const std::string& text) {
  if (++repeats_[text] > 3) return;
  errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

void CoreHarness::check_assertions() {
  if (!context_->gotError()) return;
  errors_.push_back("cycle " + std::to_string(cycle_) + ": RTL assertion failed (message above)");
  context_->gotError(false);
  context_->gotFinish(false);
  context_->errorCount(0);
}

void CoreHarness::step() {
  sample();
  drive();
  top_->eval();
  check_assertions();
  top_->clk = 1;
  top_->eval();
  cycle_++;
  top_->clk = 0;
  top_->eval();
  check_assertions();
}

void CoreHarness::run(long cycles) {
  for (long i = 0; i < cycles; i++) step();
}

void CoreHarness::set_reset(bool asserted) {
  // Reset is asserted and released between clock edges
  top_->rst_n = asserted ? 0 : 1;
  top_->eval();
  check_assertions();
  if (!asserted) {
    in_reset_ = false;
    no_outstanding_since_ = cycle_;
    return;
  }

  // Every codeword in the core is lost
  in_reset_ = true;
  auto drop = [this](std::unique_ptr<Job>& job) {
    if (!job) return;
    job->lost = true;
    finished_.push_back(*job);
    job.reset();
  };
  drop(writing_);
  drop(reading_);
  for (auto& job : outstanding_) drop(job);
  for (auto& job : pending_) drop(job);
  outstanding_.clear();
  pending_.clear();
  sched_entries_.clear();
  sched_keys_.clear();
  read_plan_.clear();
  read_in_flight_ = false;
  reader_phase_ = ReadPhase::kIdle;
  earliest_write_ = std::numeric_limits<long>::max();
}

void CoreHarness::reset(int cycles) {
  set_reset(true);
  run(cycles);
  set_reset(false);
}

void CoreHarness::load_profile(const czf::Profile& profile, bool wait) {
  if (!drained()) throw std::logic_error("load_profile: core not drained");
  broadcast(profile, wait);
}

// A switch needs only an idle core with a free input buffer, as the profile unit checks
void CoreHarness::switch_profile(const czf::Profile& profile) {
  if (writing_ || !pending_.empty() || !top_->status_idle || !top_->status_ibuf_free) {
    throw std::logic_error("switch_profile: core not idle");
  }
  broadcast(profile, true);
}

void CoreHarness::broadcast(const czf::Profile& profile, bool wait) {
  profile_ = profile;

  // Header from the first broadcast cycle on, unused slots random
  top_->hdr_z = static_cast<uint16_t>(profile.z);
  top_->hdr_mb = static_cast<uint8_t>(profile.mb);
  top_->hdr_nb = static_cast<uint8_t>(profile.nb);
  top_->hdr_kb = static_cast<uint8_t>(profile.kb());
  top_->hdr_iter_limit = static_cast<uint8_t>(profile.iter_limit);
  top_->hdr_offset = static_cast<uint8_t>(profile.offset);
  for (int i = 0; i < kMbMax; i++) {
    bool used = i < profile.mb;
    put(top_->hdr_order, i * kRowWidth, kRowWidth, used ? profile.order[i] : below(rng_, 16));
    put(top_->hdr_weight, i * kWeightWidth, kWeightWidth, used ? profile.weight[i] : below(rng_, 64));
  }

  // Broadcast in processing order
  for (int position = 0; position < profile.mb; position++) {
    int row = profile.order[position];
    for (int e = 0; e < profile.weight[row]; e++) {
      sched_entries_.push_back(profile.entry[row][e]);
      sched_keys_.push_back({position, row, e});
    }
  }
  if (!wait) return;
  while (!sched_entries_.empty()) step();

  // The dispatcher resumes one cycle after the hold drops
  earliest_write_ = cycle_ + 1;
}

void CoreHarness::queue(Job job) { pending_.push_back(std::make_unique<Job>(std::move(job))); }

bool CoreHarness::drained() const {
  return pending_.empty() && !writing_ && outstanding_.empty() && !reading_ && sched_entries_.empty();
}

bool CoreHarness::run_until_done(long watchdog) {
  long progress_cycle = cycle_;
  size_t progress_mark = finished_.size() + outstanding_.size() + pending_.size();
  while (!drained()) {
    step();
    size_t mark = finished_.size() * 4096 + outstanding_.size() * 64 + pending_.size() + (reading_ ? 1 : 0) * 7919;
    if (mark != progress_mark) {
      progress_mark = mark;
      progress_cycle = cycle_;
    }
    if (cycle_ - progress_cycle > watchdog) {
      error("watchdog: no progress for " + std::to_string(watchdog) + " cycles");
      return false;
    }
  }
  return true;
}

void CoreHarness::randomize_idle_inputs() {
  top_->sched_valid = 0;
  top_->sched_position = static_cast<uint8_t>(below(rng_, 16));
  top_->sched_row = static_cast<uint8_t>(below(rng_, 16));
  top_->sched_index = static_cast<uint8_t>(below(rng_, 32));
  top_->sched_column = static_cast<uint8_t>(below(rng_, 64));
  top_->sched_shift = static_cast<uint8_t>(random_bits(rng_, kShiftWidth));
  top_->sched_last = static_cast<uint8_t>(below(rng_, 2));

  top_->ibuf_wr_valid = 0;
  top_->ibuf_enable = static_cast<uint8_t>(random_bits(rng_, kLanes));
  top_->ibuf_address = static_cast<uint32_t>(random_bits(rng_, kLanes * kWordWidth));
  fill_random(top_->ibuf_llr, rng_);
  top_->ibuf_commit = 0;
  top_->desc_tag = static_cast<uint8_t>(below(rng_, 32));
  top_->desc_cw_index = static_cast<uint8_t>(below(rng_, 8));
  top_->desc_align_len = static_cast<uint8_t>(below(rng_, 256));
  top_->desc_z = static_cast<uint16_t>(random_bits(rng_, kZWidth));
  top_->desc_nb = static_cast<uint8_t>(below(rng_, 128));
  top_->desc_kb = static_cast<uint8_t>(below(rng_, 128));

  top_->res_release = 0;
  top_->obuf_enable = 0;
  top_->obuf_address = static_cast<uint32_t>(random_bits(rng_, kLanes * kWordWidth));
}

void CoreHarness::sample() {
  if (top_->iteration_start && !in_reset_) {
    pulses_.push_back(cycle_);
    if (top_->status_idle) error("idle high at an iteration start");
  }

  // Output buffer data from the previous cycle's reads
  if (read_in_flight_) {
    std::vector<int>& target = reader_phase_ == ReadPhase::kRereading ? hard_reread_ : hard_seen_;
    const int z = reading_ ? reading_->z : profile_.z;
    for (int lane = 0; lane < kLanes; lane++) {
      int block = read_pending_[lane];
      if (block < 0) continue;
      bool high_bits = false;
      for (int t = 0; t < kZMax; t++) {
        int bit = bit_of(top_->obuf_data, lane * kZMax + t);
        if (t < z) {
          target[block * z + t] = bit;
        } else if (bit) {
          high_bits = true;
        }
      }
      if (high_bits && reading_) reading_->errors.push_back("output buffer bits at and above Z not zero in block " + std::to_string(block));
    }
    read_in_flight_ = false;
  }

  if (in_reset_) {
    if (top_->res_valid) error("res_valid high during reset");
    return;
  }

  // Result port
  if (!reading_) {
    if (top_->res_valid && cycle_ > released_at_) start_result();
  } else {
    std::array<long, 10> fields = {top_->res_tag,     top_->res_cw_index,   top_->res_align_len,     top_->res_z,
                                   top_->res_nb,      top_->res_kb,         top_->res_iterations,    checked_seen_ ? top_->res_uncorrectable : 0,
                                   top_->res_corrected, top_->res_valid};
    if (fields != res_fields_) error("result changed or res_valid fell before res_release");
    if (checked_seen_ && !top_->res_checked) error("checked fell before res_release");
    if (!checked_seen_ && top_->res_checked) take_check();
  }

  // Status after a commit and while codewords are held
  if (cycle_ == last_commit_ + 1) {
    if (top_->status_ibuf_free) error("ibuf_free high in the cycle after a commit");
  }
  if (!outstanding_.empty() || (reading_ && !checked_seen_)) {
    no_outstanding_since_ = cycle_;
  }
  if (!outstanding_.empty()) {
    if (cycle_ == last_commit_ + 1 && top_->status_idle) error("idle high in the cycle after a commit");

    // A committed codeword keeps the core busy through its unload, up to its result
    if (cycle_ > last_commit_ + 1 && top_->status_idle && !top_->res_valid) {
      error("idle high before the result of codeword " + std::to_string(outstanding_.front()->tag));
    }

    // The tag names the codeword decoding or queued
    bool known = std::any_of(outstanding_.begin(), outstanding_.end(),
                             [this](const std::unique_ptr<Job>& job) { return job->tag == top_->status_decode_tag; });
    if (reading_ && cycle_ - reading_->result_cycle < 2 && reading_->tag == top_->status_decode_tag) known = true;
    if (!known && !top_->status_idle) {
      std::string tags;
      for (const auto& job : outstanding_) tags += " " + std::to_string(job->tag);
      error("decode_tag " + std::to_string(top_->status_decode_tag) + " names no codeword in the core (held:" + tags + ")");
    }
  } else if (cycle_ - no_outstanding_since_ > 4 && !top_->status_idle && sched_entries_.empty()) {
    error("idle low with no codeword in the core");
  }
}

void CoreHarness::start_result() {
  if (outstanding_.empty()) {
    error("res_valid with no codeword committed");
    reading_ = std::make_unique<Job>();
    reading_->name = "unexpected result";
    reading_->lost = true;
  } else {
    reading_ = std::move(outstanding_.front());
    outstanding_.pop_front();
  }
  Job& job = *reading_;
  job.result_cycle = cycle_;
  res_fields_ = {top_->res_tag,     top_->res_cw_index,   top_->res_align_len,     top_->res_z,
                 top_->res_nb,      top_->res_kb,         top_->res_iterations,    0,
                 top_->res_corrected, top_->res_valid};
  checked_seen_ = false;

  // Descriptor and counts
  if (!job.lost) {
    auto expect = [&job](const char* name, long seen, long wanted) {
      if (seen != wanted) {
        job.errors.push_back(std::string(name) + " expected " + std::to_string(wanted) + " seen " + std::to_string(seen));
      }
    };
    expect("tag", top_->res_tag, job.tag);
    expect("cw_index", top_->res_cw_index, job.cw_index);
    expect("align_len", top_->res_align_len, job.align_len);
    expect("z", top_->res_z, job.z);
    expect("nb", top_->res_nb, job.nb);
    expect("kb", top_->res_kb, job.kb);
    expect("iterations", top_->res_iterations, job.expect.iterations);
    expect("corrected", top_->res_corrected, job.expect.corrected);
  }
  if (top_->res_checked) take_check();

  hard_seen_.assign(job.kb * job.z, -1);
  hard_reread_.assign(job.kb * job.z, -1);
  reader_phase_ = job.lost ? ReadPhase::kReleasing : ReadPhase::kReading;
  plan_reads();
}

// The final check outcome arrives with the result or later, and then holds
void CoreHarness::take_check() {
  Job& job = *reading_;
  checked_seen_ = true;
  res_fields_[7] = top_->res_uncorrectable;
  job.checked_cycle = cycle_;
  if (job.lost) return;
  if (top_->res_uncorrectable != (job.expect.uncorrectable ? 1 : 0)) {
    job.errors.push_back("uncorrectable expected " + std::to_string(job.expect.uncorrectable ? 1 : 0) + " seen " +
                         std::to_string(top_->res_uncorrectable));
  }
  if (job.expect.stop_position >= 0 && job.checked_cycle != job.result_cycle) {
    job.errors.push_back("a stopped codeword was not checked at its result");
  }
}

void CoreHarness::plan_reads() {
  read_plan_.clear();
  std::array<std::deque<int>, kLanes> lanes;
  for (int block = 0; block < reading_->kb; block++) lanes[block % kLanes].push_back(block);
  if (reading_->read == ReadPattern::kScattered) {
    for (auto& blocks : lanes) {
      for (int i = static_cast<int>(blocks.size()) - 1; i > 0; i--) std::swap(blocks[i], blocks[below(rng_, i + 1)]);
    }
  }
  bool left = true;
  while (left) {
    ReadSlot slot;
    slot.block.fill(-1);
    left = false;
    for (int lane = 0; lane < kLanes; lane++) {
      if (lanes[lane].empty()) continue;
      if (reading_->read == ReadPattern::kFast || below(rng_, 3) != 0) {
        slot.block[lane] = lanes[lane].front();
        lanes[lane].pop_front();
      }
      left = left || !lanes[lane].empty();
    }
    read_plan_.push_back(slot);
  }
}

void CoreHarness::finish_result() {
  Job& job = *reading_;
  job.release_cycle = cycle_;
  released_at_ = cycle_;
  if (!job.lost) {
    auto compare = [&job, this](const std::vector<int>& seen, const char* what) {
      int wrong = 0;
      int first = -1;
      for (int v = 0; v < job.kb * job.z; v++) {
        if (seen[v] != job.expect.hard[v]) {
          if (first < 0) first = v;
          wrong++;
        }
      }
      if (wrong) {
        job.errors.push_back(std::string(what) + ": " + std::to_string(wrong) + " systematic bits differ, first at bit " +
                             std::to_string(first));
      }
    };
    compare(hard_seen_, "hard decisions");
    if (job.release_delay > 0) compare(hard_reread_, "hard decisions read again before release");
    finished_.push_back(job);
  }
  reading_.reset();
  reader_phase_ = ReadPhase::kIdle;
}

void CoreHarness::drive() {
  randomize_idle_inputs();
  if (in_reset_) return;

  // Schedule broadcast, with gaps
  if (!sched_entries_.empty() && below(rng_, 4) != 0) {
    const czf::Entry& entry = sched_entries_.front();
    const std::array<int, 3>& key = sched_keys_.front();
    top_->sched_valid = 1;
    top_->sched_position = static_cast<uint8_t>(key[0]);
    top_->sched_row = static_cast<uint8_t>(key[1]);
    top_->sched_index = static_cast<uint8_t>(key[2]);
    top_->sched_column = static_cast<uint8_t>(entry.column);
    top_->sched_shift = static_cast<uint8_t>(entry.shift);
    top_->sched_last = sched_entries_.size() == 1;
    sched_entries_.pop_front();
    sched_keys_.pop_front();
  }

  drive_writer();
  drive_reader();
}

void CoreHarness::drive_writer() {
  // Start a codeword only while the input buffer is free
  if (!writing_) {
    if (pending_.empty() || cycle_ < earliest_write_ || !sched_entries_.empty()) return;
    if (!top_->status_ibuf_free || cycle_ <= last_commit_ + 1) return;
    writing_ = std::move(pending_.front());
    pending_.pop_front();
    beats_ = plan_writes(writing_->write, profile_.nb, rng_);
    writing_->first_write_cycle = cycle_;
    beat_index_ = 0;
    commit_wait_ = writing_->commit_delay;
  }

  Job& job = *writing_;
  const int z = profile_.z;
  if (beat_index_ < beats_.size()) {
    const WriteBeat& beat = beats_[beat_index_++];
    uint8_t enable = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      int block = beat.block[lane];
      if (block < 0) continue;
      enable |= static_cast<uint8_t>(1u << lane);
      put(top_->ibuf_address, lane * kWordWidth, kWordWidth, static_cast<uint64_t>(block / kLanes));
      for (int t = 0; t < z; t++) {
        put(top_->ibuf_llr, (lane * kZMax + t) * kLlrWidth, kLlrWidth, static_cast<uint64_t>(job.llr[block * z + t] & 0x1F));
      }
    }
    top_->ibuf_enable = enable;
    top_->ibuf_wr_valid = enable != 0;
    if (beat_index_ < beats_.size()) return;
    if (commit_wait_ > 0) return;
  } else if (--commit_wait_ > 0) {
    return;
  }

  // Commit with the descriptor
  top_->ibuf_commit = 1;
  top_->desc_tag = static_cast<uint8_t>(job.tag);
  top_->desc_cw_index = static_cast<uint8_t>(job.cw_index);
  top_->desc_align_len = static_cast<uint8_t>(job.align_len);
  job.z = profile_.z;
  job.nb = profile_.nb;
  job.kb = profile_.kb();
  top_->desc_z = static_cast<uint16_t>(job.z);
  top_->desc_nb = static_cast<uint8_t>(job.nb);
  top_->desc_kb = static_cast<uint8_t>(job.kb);
  job.commit_cycle = cycle_;
  job.idle_at_commit = outstanding_.empty() && !reading_;
  last_commit_ = cycle_;
  outstanding_.push_back(std::move(writing_));
}

void CoreHarness::drive_reader() {
  if (!reading_) return;
  Job& job = *reading_;

  // Read every systematic block, once and again after a held release
  if (reader_phase_ == ReadPhase::kReading || reader_phase_ == ReadPhase::kRereading) {
    if (!read_plan_.empty()) {
      ReadSlot slot = read_plan_.front();
      read_plan_.pop_front();
      uint8_t enable = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        if (slot.block[lane] < 0) continue;
        enable |= static_cast<uint8_t>(1u << lane);
        put(top_->obuf_address, lane * kWordWidth, kWordWidth, static_cast<uint64_t>(slot.block[lane] / kLanes));
      }
      top_->obuf_enable = enable;
      read_pending_ = slot.block;
      read_in_flight_ = true;
      return;
    }
    if (reader_phase_ == ReadPhase::kReading && job.release_delay > 0) {
      reader_phase_ = ReadPhase::kHolding;
      release_wait_ = job.release_delay;
      return;
    }
    reader_phase_ = ReadPhase::kReleasing;
  }

  if (reader_phase_ == ReadPhase::kHolding) {
    if (--release_wait_ > 0 || hold_release_) return;
    reader_phase_ = ReadPhase::kRereading;
    plan_reads();
    return;
  }

  // Release once the final check has ended, as the output unit does
  if (reader_phase_ == ReadPhase::kReleasing && !hold_release_ && checked_seen_) {
    top_->res_release = 1;
    finish_result();
  }
}

}  // namespace core_tb
