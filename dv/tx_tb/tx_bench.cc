// Transmit unit bench

#include "tx_bench.h"

#include <algorithm>
#include <cstdio>
#include <numeric>
#include <stdexcept>

#include "../cover/cover_dump.h"

namespace txtb {

namespace {

constexpr int kWords = kLineW / 32;
constexpr int kSuperframeCodewords = 8;

int pick(czf::Rng& rng, int n) { return static_cast<int>(rng.next() % static_cast<uint64_t>(n)); }

template <typename T>
void shuffle(std::vector<T>& items, czf::Rng& rng) {
  for (int i = static_cast<int>(items.size()) - 1; i > 0; i--) std::swap(items[i], items[pick(rng, i + 1)]);
}

long round_up(long bits) { return (bits + kLineW - 1) / kLineW * kLineW; }

}  // namespace

uint64_t named_seed(const std::string& name) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (char c : name) {
    hash ^= static_cast<uint8_t>(c);
    hash *= 0x100000001b3ull;
  }
  return hash;
}

czf::Profile make_profile(const ProfileShape& shape, czf::Rng& rng) {
  czf::Profile profile;
  profile.z = shape.z;
  profile.mb = shape.mb;
  profile.nb = shape.nb;
  profile.iter_limit = 8;
  profile.offset = 1;
  int kb = shape.nb - shape.mb;

  // Parity part
  std::vector<std::vector<czf::Entry>> rows(shape.mb);
  int a = shape.max_shift ? shape.z - 1 : pick(rng, shape.z);
  int x = 1 + pick(rng, shape.mb - 2);
  rows[0].push_back({kb, a});
  rows[x].push_back({kb, 0});
  rows[shape.mb - 1].push_back({kb, a});
  for (int j = 0; j < shape.mb - 1; j++) {
    rows[j].push_back({kb + 1 + j, 0});
    rows[j + 1].push_back({kb + 1 + j, 0});
  }

  // Systematic part
  std::vector<std::vector<bool>> used(shape.mb, std::vector<bool>(kb, false));
  if (shape.full_row) {
    for (int c = 0; c < kb && rows[0].size() < 32; c++) {
      rows[0].push_back({c, pick(rng, shape.z)});
      used[0][c] = true;
    }
  }
  std::vector<int> row_order(shape.mb);
  std::iota(row_order.begin(), row_order.end(), 0);
  for (int c = 0; c < kb; c++) {
    int have = 0;
    for (int r = 0; r < shape.mb; r++) have += used[r][c] ? 1 : 0;
    int want = 1 + pick(rng, std::min(shape.max_col_weight, shape.mb));
    shuffle(row_order, rng);
    for (int r : row_order) {
      if (have >= want) break;
      if (used[r][c] || rows[r].size() >= 32) continue;
      rows[r].push_back({c, pick(rng, shape.z)});
      used[r][c] = true;
      have++;
    }
    if (have == 0) throw std::runtime_error("make_profile: no room for a systematic column");
  }
  if (shape.max_shift) {
    for (auto& entry : rows[shape.mb - 1]) {
      if (entry.column < kb) {
        entry.shift = shape.z - 1;
        break;
      }
    }
  }

  for (int r = 0; r < shape.mb; r++) {
    shuffle(rows[r], rng);
    profile.weight[r] = static_cast<int>(rows[r].size());
    for (size_t e = 0; e < rows[r].size(); e++) profile.entry[r][e] = rows[r][e];
  }
  std::vector<int> order(shape.mb);
  std::iota(order.begin(), order.end(), 0);
  shuffle(order, rng);
  for (int p = 0; p < shape.mb; p++) profile.order[p] = order[p];
  return profile;
}

czf::FramerSettings framer_settings(int aw_len, czf::Rng& rng) {
  czf::FramerSettings framer = czf::default_framer_settings();
  framer.aw_len = aw_len;
  for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  return framer;
}

Bench::Bench(VerilatedContext* context, const std::string& seed_name)
    : dut_(new Vczf_tx_harness(context)), rng_(named_seed(seed_name)), txp_beat_(kWords, 0) {
  errors_at_start_ = context->errorCount();
  auto* d = dut_.get();
  d->clk = 0;
  d->rst_n = 1;
  d->tx_enable = 0;
  d->tx_hold = 1;
  d->sched_valid = 0;
  d->s_axis_txp_tvalid = 0;
  d->m_axis_txc_tready = 1;
  set_framer(czf::default_framer_settings());
  d->eval();
}

Bench::~Bench() {
  dut_->final();
  czf_cover::dump(dut_->contextp(), "tx");
}

void Bench::fail(const std::string& why) {
  if (error_.empty()) error_ = "cycle " + std::to_string(cycle_) + ": " + why;
}

void Bench::step() {
  auto* d = dut_.get();

  // Drive this cycle
  if (!txp_valid_ && (offer_limit < 0 || offered_ < offer_limit) && rng_.uniform() < offer_rate) {
    for (auto& word : txp_beat_) word = static_cast<uint32_t>(rng_.next());
    txp_valid_ = true;
    offered_++;
  }
  d->s_axis_txp_tvalid = txp_valid_;
  for (int w = 0; w < kWords; w++) d->s_axis_txp_tdata[w] = txp_beat_[w];
  d->m_axis_txc_tready = ready_pattern ? ready_pattern(cycle_) : rng_.uniform() < ready_rate;
  d->clk = 0;
  d->eval();

  // Sample the handshakes
  bool txp_fire = d->s_axis_txp_tvalid && d->s_axis_txp_tready;
  bool txc_fire = d->m_axis_txc_tvalid && d->m_axis_txc_tready;
  if (!d->rst_n && (d->s_axis_txp_tready || d->m_axis_txc_tvalid)) fail("stream port active in reset");
  if (d->m_axis_txc_tvalid) valid_cycles_++;
  if (txc_fire) {
    for (int i = 0; i < kLineW; i++) line_.push_back((d->m_axis_txc_tdata[i / 32] >> (i % 32)) & 1u);
    if (d->sf_start) {
      marks_.push_back({txc_beats_, static_cast<int>(d->sf_offset)});
    } else if (d->sf_offset != 0) {
      fail("sf_offset set without sf_start");
    }
    line_cycles_.push_back(cycle_);
    txc_beats_++;
  }

  d->clk = 1;
  d->eval();
  if (txp_fire) {
    for (int i = 0; i < kLineW; i++) payload_.push_back((txp_beat_[i / 32] >> (i % 32)) & 1u);
    transfers_.push_back(cycle_);
    txp_valid_ = false;
  }
  cycle_++;
  if (Verilated::threadContextp()->errorCount() > errors_at_start_) fail("RTL assertion failed (see log above)");

  // A stop while the enable is set comes only from a pulse or a late set
  bool stopping = d->framer_stopping;
  if (stopping && !stopping_seen_ && running_ && d->rst_n && !d->tx_hold) {
    if (expect_restart) {
      restarts_seen++;
      stop_and_restart_seen();
    } else if (d->tx_enable) {
      fail("the side stopped although no stop was asked for");
    }
  }
  stopping_seen_ = stopping;
}

void Bench::reset(int cycles) {
  auto* d = dut_.get();
  d->rst_n = 0;
  d->tx_hold = 1;
  d->tx_enable = 0;
  d->sched_valid = 0;
  for (int i = 0; i < cycles; i++) step();
  d->rst_n = 1;
  running_ = false;
}

bool Bench::wait_for(bool (*done)(Vczf_tx_harness*), long limit, const char* what) {
  for (long i = 0; i < limit; i++) {
    if (done(dut_.get())) return true;
    step();
    if (failed()) return false;
  }
  fail(std::string("watchdog: ") + what);
  return false;
}

void Bench::set_framer(const czf::FramerSettings& framer) {
  framer_ = framer;
  auto* d = dut_.get();
  d->aw_len = framer.aw_len;
  for (int w = 0; w < 4; w++) {
    uint32_t word = 0;
    for (int b = 0; b < 32; b++) word |= static_cast<uint32_t>(framer.aw[32 * w + b] & 1u) << b;
    d->aw_word[w] = word;
  }
}

bool Bench::load_profile(const czf::Profile& profile, bool disable_while_held) {
  auto* d = dut_.get();
  d->tx_hold = 1;
  if (!wait_for([](Vczf_tx_harness* t) { return t->tx_held != 0; }, 200000, "tx_held")) return false;

  // A side that was disabled before the boundary stops there instead of holding
  bool switched = running_;
  if (running_ && d->tx_idle) {
    close_segment(true);
    running_ = false;
    switched = false;
  } else if (running_) {
    close_segment(false);
  }
  if (disable_while_held) d->tx_enable = 0;
  broadcast(profile);
  d->tx_hold = 0;
  step();

  // Clearing the enable while held closes the partial beat and stops the side
  if (disable_while_held && running_) {
    running_ = false;
    step();
    if (!wait_for([](Vczf_tx_harness* t) { return t->tx_idle != 0; }, 2000, "tx_idle after hold")) return false;
    if (switched) segments_.back().stop_after = true;
  } else if (running_) {
    open_segment();
  }
  return !failed();
}

// Broadcast in processing order, header valid from the first entry on
void Bench::broadcast(const czf::Profile& profile) {
  auto* d = dut_.get();
  d->hdr_z = profile.z;
  d->hdr_mb = profile.mb;
  d->hdr_nb = profile.nb;
  int total = 0;
  for (int r = 0; r < profile.mb; r++) total += profile.weight[r];
  int sent = 0;
  for (int position = 0; position < profile.mb; position++) {
    int row = profile.order[position];
    for (int e = 0; e < profile.weight[row]; e++) {
      d->sched_valid = 1;
      d->sched_position = position;
      d->sched_row = row;
      d->sched_index = e;
      d->sched_column = profile.entry[row][e].column;
      d->sched_shift = profile.entry[row][e].shift;
      d->sched_last = (++sent == total);
      step();
      if (!d->tx_held) fail("tx_held fell during the broadcast");
    }
  }
  d->sched_valid = 0;
  d->sched_last = 0;
  profile_ = profile;
}

void Bench::open_segment() {
  Segment segment;
  segment.profile = profile_;
  segment.framer = framer_;
  segments_.push_back(segment);
  open_marks_ = marks_seen();
}

void Bench::close_segment(bool stop_after) {
  if (segments_.empty()) return;
  segments_.back().superframes = marks_seen() - open_marks_;
  segments_.back().stop_after = stop_after;
}

void Bench::enable() {
  dut_->tx_enable = 1;
  if (!running_) {
    running_ = true;
    open_segment();
  }
  step();
  step();
}

bool Bench::stop(long limit) {
  dut_->tx_enable = 0;
  step();
  step();
  if (!wait_for([](Vczf_tx_harness* t) { return t->tx_idle != 0; }, limit, "tx_idle")) return false;
  close_segment(true);
  running_ = false;
  return true;
}

// Payload bit at which the open segment starts
long Bench::open_segment_start() const {
  long ptr = 0;
  for (size_t s = 0; s + 1 < segments_.size(); s++) {
    const Segment& segment = segments_[s];
    ptr += segment.superframes * (kSuperframeCodewords * segment.profile.k() - segment.framer.aw_len);
    if (segment.stop_after) ptr = round_up(ptr);
  }
  return ptr;
}

// A clear from cycle low_from to high_from - 1 acts at the first boundary whose
// new superframe's first payload bit was transferred at low_from - 1 or later,
// and it stops the side there when the superframe before had its last payload
// bit transferred by high_from - 2
bool Bench::pulse_cuts(long low_from, long high_from, long* superframes) {
  const long start = open_segment_start();
  const long sf_payload = kSuperframeCodewords * profile_.k() - framer_.aw_len;
  const long taken = static_cast<long>(transfers_.size());
  auto transfer_of = [&](long bit) { return bit / kLineW < taken ? transfers_[bit / kLineW] : cycle_ + 1000000; };
  for (long j = 1;; j++) {
    long boundary = start + j * sf_payload;
    if (transfer_of(boundary) >= low_from - 1) {
      *superframes = j;
      return transfer_of(boundary - 1) <= high_from - 2;
    }
  }
}

void Bench::disable_pulse(int cycles) {
  if (marks_seen() == open_marks_) fail("test setup: disable pulse before the first superframe of the run");
  const long low_from = cycle_;
  dut_->tx_enable = 0;
  bool stopping = false;
  for (int i = 0; i < cycles; i++) {
    step();
    stopping = stopping || dut_->framer_stopping;
  }
  const long high_from = cycle_;

  // Stop at the boundary that the pulse reached, as a source would see it, and start again
  long superframes = 0;
  if (pulse_cuts(low_from, high_from, &superframes)) {
    stops_in_pulse++;
    if (!stop(200000)) return;
    if (segments_.back().superframes != superframes) {
      fail("disable pulse stopped the side after " + std::to_string(segments_.back().superframes) +
           " superframes, the rule gives " + std::to_string(superframes));
      return;
    }
    enable();
    return;
  }
  if (stopping) fail("a disable pulse stopped the side, which the rule does not allow for its cycles");
  dut_->tx_enable = 1;
}

// The side stopped at a boundary and starts again by itself, because the
// enable is set again
void Bench::stop_and_restart_seen() {
  close_segment(true);
  open_segment();
}

bool Bench::run_superframes(long count, long limit) {
  long target = marks_seen() + count;
  for (long i = 0; i < limit; i++) {
    if (marks_seen() >= target) return true;
    step();
    if (failed()) return false;
  }
  fail("watchdog: superframes did not arrive");
  return false;
}

double Bench::measure_rate(long cycles) {
  long before = valid_cycles_;
  for (long i = 0; i < cycles && !failed(); i++) step();
  return static_cast<double>(valid_cycles_ - before) / static_cast<double>(cycles);
}

void Bench::forget_traffic() {
  payload_.clear();
  transfers_.clear();
  line_.clear();
  line_cycles_.clear();
  marks_.clear();
  txc_beats_ = 0;
  segments_.clear();
  open_marks_ = 0;
  running_ = false;
}

bool Bench::check(std::string* why) {
  long pos = 0;
  long ptr = 0;
  size_t mark = 0;
  long superframes = 0;
  // Walk every superframe of every segment in line order
  for (size_t s = 0; s < segments_.size(); s++) {
    const Segment& segment = segments_[s];
    const czf::Profile& profile = segment.profile;
    long n = profile.n();
    long k = profile.k();
    long payload_bits = kSuperframeCodewords * k - segment.framer.aw_len;
    for (long f = 0; f < segment.superframes; f++) {
      std::string where = "segment " + std::to_string(s) + " superframe " + std::to_string(f);
      if (mark >= marks_.size() || marks_[mark].beat != pos / kLineW || marks_[mark].offset != pos % kLineW) {
        *why = where + ": superframe start mark missing or misplaced";
        return false;
      }
      mark++;
      if (ptr + payload_bits > static_cast<long>(payload_.size()) ||
          pos + kSuperframeCodewords * n > static_cast<long>(line_.size())) {
        *why = where + ": line or payload shorter than a superframe";
        return false;
      }
      czf::Bits payload(payload_.begin() + ptr, payload_.begin() + ptr + payload_bits);
      czf::Bits expect = czf::tx_superframe(profile, segment.framer, payload);
      for (long i = 0; i < static_cast<long>(expect.size()); i++) {
        if (line_[pos + i] != expect[i]) {
          long cw = i / n;
          long bit = i % n;
          *why = where + ": line bit differs in codeword " + std::to_string(cw) + " bit " + std::to_string(bit) +
                 (bit < k ? " (systematic)" : " (parity)");
          return false;
        }
      }
      for (int cw = 0; cw < kSuperframeCodewords; cw++) {
        czf::Bits word(line_.begin() + pos + cw * n, line_.begin() + pos + (cw + 1) * n);
        if (!czf::syndrome_ok(profile, word)) {
          *why = where + ": codeword " + std::to_string(cw) + " fails a check";
          return false;
        }
      }
      pos += kSuperframeCodewords * n;
      ptr += payload_bits;
      superframes++;
    }
    // Expect zeros to the beat end and a fresh payload beat after a stop
    if (segment.stop_after) {
      long end = round_up(pos);
      if (end > static_cast<long>(line_.size())) {
        *why = "segment " + std::to_string(s) + ": last beat missing after the stop";
        return false;
      }
      for (long i = pos; i < end; i++) {
        if (line_[i] != 0) {
          *why = "segment " + std::to_string(s) + ": padding after the stop is not zero";
          return false;
        }
      }
      pos = end;
      ptr = round_up(ptr);
    }
  }
  if (superframes == 0) {
    *why = "no superframe reached the line";
    return false;
  }
  if (pos != static_cast<long>(line_.size()) || mark != marks_.size()) {
    *why = "line holds " + std::to_string(line_.size() - pos) + " bits and " + std::to_string(marks_.size() - mark) +
           " marks past the last superframe";
    return false;
  }
  return true;
}

}  // namespace txtb
