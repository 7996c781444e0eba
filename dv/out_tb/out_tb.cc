// Output unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "../cover/cover_dump.h"
#include "Vczf_output_harness.h"
#include "czf_model.h"
#include "verilated.h"

namespace {

constexpr int kCores = 6;
constexpr int kLanes = 8;
constexpr int kZMax = 256;
constexpr int kLine = 256;
constexpr int kWordW = 3;
constexpr int kTags = 32;
constexpr int kOutstanding = 12;

int below(czf::Rng& rng, uint64_t count) { return static_cast<int>(rng.next() % count); }

// Bit fields of Verilator ports, narrow or wide
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    T bit = static_cast<T>(1) << (lsb + i);
    port = ((value >> i) & 1u) ? (port | bit) : (port & ~bit);
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    uint32_t bit = 1u << (pos % 32);
    if ((value >> i) & 1u)
      port[pos / 32] |= bit;
    else
      port[pos / 32] &= ~bit;
  }
}

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    value |= static_cast<uint64_t>((port[pos / 32] >> (pos % 32)) & 1u) << i;
  }
  return value;
}

struct Codeword {
  int tag = 0;
  int cw_index = 0;
  int align = 0;
  int z = 0;
  int nb = 0;
  int kb = 0;
  int iterations = 1;
  int uncorrectable = 0;
  int corrected = 0;
  std::vector<uint8_t> bits;  // hard decisions of the kb*z information bits
};

struct Shape {
  int z;
  int mb;
  int nb;
};

struct Settings {
  double ready_rate = 1.0;
  int max_delay = 0;        // cycles a core waits before it shows its next result
  int max_check = 0;        // cycles a result waits for its final check
  int fixed_check = -1;     // exact final check wait when not negative
  bool one_at_a_time = false;  // a result shows only once the previous one is released
  bool no_gap = false;      // every packet must go out in consecutive beats
  long hold_cycles = 0;     // sink held off at the start
  bool one_shape = false;   // same shape for every codeword
  bool round_robin = false; // cores in turn instead of at random
  std::vector<Shape> shapes;  // shapes to pick from, all shapes when empty
  Shape shape{256, 8, 40};
};

struct Core {
  std::deque<int> queue;
  bool showing = false;
  int delay = 0;
  int check_wait = 0;
  std::vector<std::vector<uint8_t>> data = std::vector<std::vector<uint8_t>>(kLanes, std::vector<uint8_t>(kZMax, 0));
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& seed, const Settings& settings)
      : dut_(new Vczf_output_harness(context)), rng_(czf::seed_of(seed)), settings_(settings) {
    errors_at_start_ = context->errorCount();
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->m_axis_pay_tready = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) step(false);
    dut_->rst_n = 1;
  }
  ~Bench() {
    dut_->final();
    czf_cover::dump(dut_->contextp(), "out");
  }

  bool run(long codewords, long watchdog);
  const std::string& error() const { return error_; }
  double cycles_per_codeword() const { return per_codeword_; }

 private:
  std::unique_ptr<Vczf_output_harness> dut_;
  czf::Rng rng_;
  Settings settings_;
  long cycle_ = 0;
  int errors_at_start_ = 0;
  std::string error_;
  Core cores_[kCores];
  std::vector<Codeword> codewords_;
  long issued_ = 0;
  long released_ = 0;
  long checked_ = 0;
  long events_ = 0;
  Shape shape_{256, 8, 40};
  std::vector<uint8_t> packet_;
  long packet_first_ = 0;
  uint64_t packet_user_ = 0;
  bool other_flags_ = false;
  std::vector<long> ends_;
  double per_codeword_ = 0.0;

  void fail(const std::string& why) {
    if (error_.empty()) error_ = "cycle " + std::to_string(cycle_) + ": " + why;
  }
  Shape random_shape();
  void make_codeword();
  void drive();
  void step(bool check);
  void check_packet(const Codeword& word, uint64_t last_user);
};

Shape Bench::random_shape() {
  if (!settings_.shapes.empty()) return settings_.shapes[below(rng_, settings_.shapes.size())];
  static const int sizes[] = {16, 17, 20, 24, 31, 32, 33, 36, 42, 43, 51, 52, 63, 64, 65, 85, 86, 100, 127, 128, 129, 200, 255, 256};
  for (;;) {
    Shape shape;
    shape.z = sizes[below(rng_, sizeof(sizes) / sizeof(sizes[0]))];
    shape.mb = 4 + static_cast<int>(below(rng_, 13));
    if (2 * shape.mb > 64) continue;
    shape.nb = 2 * shape.mb + static_cast<int>(below(rng_, 64 - 2 * shape.mb + 1));
    if ((shape.nb - shape.mb) * shape.z > 129) return shape;
  }
}

// Next codeword in sequence order, with a new shape now and then at a superframe start
void Bench::make_codeword() {
  Codeword word;
  long index = static_cast<long>(codewords_.size());
  word.tag = static_cast<int>(index % kTags);
  word.cw_index = static_cast<int>(index % 8);
  if (word.cw_index == 0 && !settings_.one_shape && (index == 0 || below(rng_, 3) == 0)) shape_ = random_shape();
  if (settings_.one_shape) shape_ = settings_.shape;
  word.z = shape_.z;
  word.nb = shape_.nb;
  word.kb = shape_.nb - shape_.mb;
  int k = word.kb * word.z;
  if (word.cw_index == 0) word.align = std::min(32 + static_cast<int>(below(rng_, 97)), k - 1);
  word.iterations = 1 + static_cast<int>(below(rng_, 16));
  word.uncorrectable = static_cast<int>(below(rng_, 2));
  word.corrected = static_cast<int>(below(rng_, word.nb * word.z + 1));
  word.bits.resize(k);
  for (auto& bit : word.bits) bit = static_cast<uint8_t>(rng_.bit());
  codewords_.push_back(std::move(word));
}

void Bench::drive() {
  auto* d = dut_.get();
  d->res_valid = 0;
  for (int c = 0; c < kCores; c++) {
    const Core& core = cores_[c];
    if (core.showing) {
      const Codeword& word = codewords_[core.queue.front()];
      put_bits(d->res_valid, c, 1, 1);
      put_bits(d->res_tag, 5 * c, 5, word.tag);
      put_bits(d->res_cw_index, 3 * c, 3, word.cw_index);
      put_bits(d->res_align_len, 8 * c, 8, word.align);
      put_bits(d->res_z, 9 * c, 9, word.z);
      put_bits(d->res_nb, 7 * c, 7, word.nb);
      put_bits(d->res_kb, 7 * c, 7, word.kb);
      put_bits(d->res_iterations, 5 * c, 5, word.iterations);

      // The uncorrectable flag is garbage until the check ends
      bool checked = core.check_wait == 0;
      put_bits(d->res_checked, c, 1, checked);
      put_bits(d->res_uncorrectable, c, 1, checked ? word.uncorrectable : below(rng_, 2));
      put_bits(d->res_corrected, 15 * c, 15, word.corrected);
    } else {
      // Garbage while no result is shown, which the output must ignore
      put_bits(d->res_tag, 5 * c, 5, below(rng_, kTags));
      put_bits(d->res_kb, 7 * c, 7, below(rng_, 64));
    }
    for (int l = 0; l < kLanes; l++) {
      for (int w = 0; w < kZMax / 32; w++) {
        uint32_t value = 0;
        for (int b = 0; b < 32; b++) value |= static_cast<uint32_t>(core.data[l][32 * w + b]) << b;
        d->obuf_data[(c * kLanes + l) * (kZMax / 32) + w] = value;
      }
    }
  }
  bool held = cycle_ < settings_.hold_cycles;
  d->m_axis_pay_tready = !held && rng_.uniform() < settings_.ready_rate;
}

void Bench::check_packet(const Codeword& word, uint64_t last_user) {
  std::string where = "codeword " + std::to_string(checked_);
  int k = word.kb * word.z;
  int payload = k - word.align;
  int beats = (payload + kLine - 1) / kLine;
  int last_bits = payload - kLine * (beats - 1);
  if (static_cast<int>(packet_.size()) != beats * kLine) {
    fail(where + ": " + std::to_string(packet_.size() / kLine) + " beats, expected " + std::to_string(beats));
    return;
  }
  for (int i = 0; i < beats * kLine; i++) {
    int expect = i < payload ? word.bits[word.align + i] : 0;
    if (packet_[i] != expect) {
      fail(where + ": payload bit " + std::to_string(i) + " differs (Z " + std::to_string(word.z) + ", kb " +
           std::to_string(word.kb) + ", align " + std::to_string(word.align) + ")");
      return;
    }
  }
  // The uncorrectable flag is given on the last beat only
  uint64_t user = static_cast<uint64_t>(word.cw_index) | (static_cast<uint64_t>(word.iterations) << 4) |
                  (static_cast<uint64_t>(word.corrected & 0xFFFF) << 9) | (static_cast<uint64_t>(last_bits) << 25);
  uint64_t flag = static_cast<uint64_t>(word.uncorrectable) << 3;
  if (beats > 1 && packet_user_ != user) fail(where + ": tuser of the first beat differs from the codeword status");
  if (last_user != (user | flag)) fail(where + ": tuser of the last beat differs from the codeword status");
  if (beats > 1 && other_flags_) fail(where + ": uncorrectable set on a beat other than the last");
}

void Bench::step(bool check) {
  auto* d = dut_.get();
  drive();
  d->clk = 0;
  d->eval();

  if (check) {
    // Output buffer reads, answered one cycle later
    std::vector<std::vector<std::vector<uint8_t>>> next(kCores);
    for (int c = 0; c < kCores; c++) {
      next[c] = cores_[c].data;
      for (int l = 0; l < kLanes; l++) {
        if (!get_bits(d->obuf_enable, c * kLanes + l, 1)) continue;
        if (!cores_[c].showing) {
          fail("read from core " + std::to_string(c) + " without a result");
          continue;
        }
        const Codeword& word = codewords_[cores_[c].queue.front()];
        int block = kLanes * static_cast<int>(get_bits(d->obuf_address, kWordW * (c * kLanes + l), kWordW)) + l;
        for (int t = 0; t < kZMax; t++)
          next[c][l][t] = (block < word.kb && t < word.z) ? word.bits[block * word.z + t] : 0;
      }
    }

    // Payload beats and statistics events
    if (d->m_axis_pay_tvalid && d->m_axis_pay_tready) {
      uint64_t user = d->m_axis_pay_tuser;
      if (packet_.empty()) {
        packet_first_ = cycle_;
        packet_user_ = user;
        other_flags_ = false;
      }
      if (!d->m_axis_pay_tlast && ((user >> 3) & 1)) other_flags_ = true;
      for (int i = 0; i < kLine; i++) packet_.push_back((d->m_axis_pay_tdata[i / 32] >> (i % 32)) & 1u);
      if (d->m_axis_pay_tlast) {
        if (checked_ >= static_cast<long>(codewords_.size())) {
          fail("packet without a codeword");
        } else {
          const Codeword& word = codewords_[checked_];
          check_packet(word, user);
          long beats = static_cast<long>(packet_.size()) / kLine;
          if (settings_.no_gap && cycle_ - packet_first_ != beats - 1) {
            fail("codeword " + std::to_string(checked_) + " took " + std::to_string(cycle_ - packet_first_ + 1) +
                 " cycles for " + std::to_string(beats) + " beats");
          }
          if (!d->cw_event_valid) fail("no statistics event at a last beat");
          if (d->event_iterations != word.iterations || d->event_uncorrectable != word.uncorrectable ||
              static_cast<int>(d->event_corrected) != word.corrected ||
              static_cast<int>(d->event_code_bits) != word.nb * word.z)
            fail("statistics event differs from codeword " + std::to_string(checked_));
        }
        ends_.push_back(cycle_);
        checked_++;
        packet_.clear();
      }
    }
    if (d->cw_event_valid) events_++;
    if (d->cw_event_valid && !(d->m_axis_pay_tvalid && d->m_axis_pay_tready && d->m_axis_pay_tlast))
      fail("statistics event without a last beat");

    // Releases
    for (int c = 0; c < kCores; c++) {
      if (!get_bits(d->res_release, c, 1)) continue;
      if (!cores_[c].showing) {
        fail("release of core " + std::to_string(c) + " without a result");
        continue;
      }
      if (cores_[c].check_wait > 0) fail("release of core " + std::to_string(c) + " before its final check");
      cores_[c].showing = false;
      cores_[c].queue.pop_front();
      cores_[c].delay = settings_.max_delay ? static_cast<int>(below(rng_, settings_.max_delay + 1)) : 0;
      released_++;
    }
    for (int c = 0; c < kCores; c++) {
      cores_[c].data = next[c];
      if (cores_[c].showing && cores_[c].check_wait > 0) cores_[c].check_wait--;
    }
  }

  d->clk = 1;
  d->eval();
  cycle_++;
  if (Verilated::threadContextp()->errorCount() > errors_at_start_) fail("RTL assertion failed (see log above)");
}

bool Bench::run(long codewords, long watchdog) {
  while (checked_ < codewords) {
    if (cycle_ > watchdog) {
      fail("watchdog: " + std::to_string(checked_) + " of " + std::to_string(codewords) + " packets");
      break;
    }

    // Hand new codewords to random cores, in sequence order
    while (issued_ < codewords && issued_ - checked_ < kOutstanding) {
      make_codeword();
      int core = settings_.round_robin ? static_cast<int>(issued_ % kCores) : below(rng_, kCores);
      cores_[core].queue.push_back(static_cast<int>(issued_));
      issued_++;
    }
    bool any_showing = false;
    for (const auto& core : cores_) any_showing = any_showing || core.showing;
    for (auto& core : cores_) {
      if (core.showing || core.queue.empty()) continue;
      if (settings_.one_at_a_time && (any_showing || core.queue.front() != released_)) continue;
      if (core.delay > 0) {
        core.delay--;
      } else {
        core.showing = true;
        core.check_wait = settings_.max_check ? static_cast<int>(below(rng_, settings_.max_check + 1)) : 0;
        if (settings_.fixed_check >= 0) core.check_wait = settings_.fixed_check;
        any_showing = true;
      }
    }
    step(true);
    if (!error_.empty()) break;
  }
  for (int i = 0; i < 50 && error_.empty(); i++) step(true);
  if (error_.empty() && events_ != checked_) fail("statistics events do not match the packets");
  if (error_.empty() && packet_.size()) fail("beats after the last packet");

  // Whole superframes only, because codeword 0 is shorter by its alignment bits
  long first = 8;
  long last = (static_cast<long>(ends_.size()) - 1) / 8 * 8;
  if (last > first) per_codeword_ = static_cast<double>(ends_[last] - ends_[first]) / (last - first);
  return error_.empty();
}

VerilatedContext* g_context = nullptr;

struct Result {
  bool pass;
  std::string detail;
};

Result random_case(const std::string& seed, long codewords, const Settings& settings) {
  Bench bench(g_context, seed, settings);
  bool ok = bench.run(codewords, 400 * codewords + 20000);
  return {ok, bench.error()};
}

// Cycles per codeword with the sink always ready and every result waiting.
// Consecutive codewords sit in different cores, as the dispatcher places them.
Result rate_case(const Shape& shape, double* per_codeword) {
  Settings settings;
  settings.one_shape = true;
  settings.round_robin = true;
  settings.shape = shape;
  Bench bench(g_context, "seed_out_rate", settings);
  bool ok = bench.run(200, 200000);
  *per_codeword = bench.cycles_per_codeword();
  int kb = shape.nb - shape.mb;
  int group = 1;
  for (int count = 2; count <= kLanes; count++)
    if (count * shape.z <= kLine) group = count;
  int reads = (kb + group - 1) / group;
  std::printf("out:   Z %d, kb %d: %.2f cycles per codeword, %d reads\n", shape.z, kb, *per_codeword, reads);
  if (ok && *per_codeword > reads + 1e-9)
    return {false, "idle cycles between codewords (" + std::to_string(*per_codeword) + " cycles per codeword)"};
  return {ok, bench.error()};
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  g_context = context.get();

  Settings backpressure;
  backpressure.ready_rate = 0.7;
  backpressure.max_delay = 20;
  backpressure.max_check = 40;

  // Final checks that end after the packet could have gone out
  Settings late_check;
  late_check.max_check = 120;
  late_check.shapes = {{32, 4, 9}, {17, 4, 12}, {256, 8, 40}, {64, 4, 8}};
  // Default code at the limit, each result shown as the output unit turns to it, with
  // the check ending W_total + 4 = 24 cycles later
  Settings default_limit;
  default_limit.one_shape = true;
  default_limit.one_at_a_time = true;
  default_limit.fixed_check = 24;
  default_limit.no_gap = true;

  Settings stalled;
  stalled.hold_cycles = 3000;
  stalled.ready_rate = 0.5;
  Settings streaming;

  // Codewords read in one or two groups, so several are in the pipeline at once
  Settings short_words;
  short_words.shapes = {{32, 4, 9}, {32, 4, 12}, {24, 4, 12}, {17, 4, 12}, {20, 4, 11}, {16, 4, 13}, {64, 4, 8}};

  std::vector<std::pair<std::string, std::function<Result()>>> cases = {
      {"random_backpressure", [&] { return random_case("seed_out_random_backpressure", 2000, backpressure); }},
      {"random_streaming", [&] { return random_case("seed_out_random_streaming", 2000, streaming); }},
      {"stalled_then_drained", [&] { return random_case("seed_out_stalled", 300, stalled); }},
      {"short_codewords", [&] { return random_case("seed_out_short_codewords", 2000, short_words); }},
      {"late_final_check", [&] { return random_case("seed_out_late_check", 600, late_check); }},
      {"default_limit_no_gap", [&] { return random_case("seed_out_default_limit", 64, default_limit); }},
      {"rate_default_code",
       [] {
         double rate = 0;
         return rate_case({256, 8, 40}, &rate);
       }},
      {"rate_z64",
       [] {
         double rate = 0;
         return rate_case({64, 4, 32}, &rate);
       }},
      {"rate_z17",
       [] {
         double rate = 0;
         return rate_case({17, 4, 20}, &rate);
       }},
  };

  int passed = 0;
  int failed = 0;
  for (const auto& [name, run] : cases) {
    context->errorCount(0);
    std::printf("out: %s: running\n", name.c_str());
    std::fflush(stdout);
    Result result = run();
    if (result.pass) {
      passed++;
      std::printf("out: %s: PASS\n", name.c_str());
    } else {
      failed++;
      std::printf("out: %s: FAIL: %s\n", name.c_str(), result.detail.c_str());
    }
    std::fflush(stdout);
  }
  std::printf("out: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
