// Statistics unit testbench

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../cover/cover_dump.h"
#include "Vstats_tb.h"
#include "Vstats_tb___024root.h"
#include "verilated.h"

namespace {

// Register map and widths
constexpr uint16_t kStatDecoded = 0x0100;
constexpr uint16_t kStatUncorrectable = 0x0104;
constexpr uint16_t kStatCorrectedLo = 0x0108;
constexpr uint16_t kStatCorrectedHi = 0x010C;
constexpr uint16_t kStatCodeBitsLo = 0x0110;
constexpr uint16_t kStatCodeBitsHi = 0x0114;
constexpr uint16_t kStatSuperframes = 0x0118;
constexpr uint16_t kStatAwErrors = 0x011C;
constexpr uint16_t kStatLockLosses = 0x0120;
constexpr uint16_t kStatIterHist0 = 0x0140;
constexpr uint64_t kMask32 = 0xFFFFFFFFull;
constexpr uint64_t kMask48 = (1ull << 48) - 1;
constexpr int kBins = 16;

// Port fields: rx_event is {lock_gained, lock_lost, superframe, aw_errors[7:0]},
// cw_event is {uncorrectable, iterations[4:0], corrected[14:0], code_bits[14:0]}
constexpr int kCwBitsW = 15;
constexpr int kAwErrorsW = 8;

// Counter values in register terms
struct Counters {
  uint64_t decoded = 0;
  uint64_t uncorrectable = 0;
  uint64_t corrected = 0;
  uint64_t code_bits = 0;
  uint64_t superframes = 0;
  uint64_t aw_errors = 0;
  uint64_t lock_losses = 0;
  uint64_t hist[kBins] = {};

  void wrap() {
    decoded &= kMask32;
    uncorrectable &= kMask32;
    corrected &= kMask48;
    code_bits &= kMask48;
    superframes &= kMask32;
    aw_errors &= kMask32;
    lock_losses &= kMask32;
    for (auto& bin : hist) bin &= kMask32;
  }
};

struct Codeword {
  bool uncorrectable = false;
  int iterations = 1;
  int corrected = 0;
  int code_bits = 0;
};

// Expected counters after one codeword or superframe, from the register description
void count_codeword(Counters& c, const Codeword& cw) {
  ++c.decoded;
  c.uncorrectable += cw.uncorrectable;
  c.corrected += static_cast<uint64_t>(cw.corrected);
  c.code_bits += static_cast<uint64_t>(cw.code_bits);
  if (cw.iterations >= 1 && cw.iterations <= kBins) ++c.hist[cw.iterations - 1];
  c.wrap();
}

void count_superframe(Counters& c, int aw_errors) {
  ++c.superframes;
  c.aw_errors += static_cast<uint64_t>(aw_errors);
  c.wrap();
}

class Bench {
 public:
  explicit Bench(const std::string& name) : name_(name) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randSeed(7);
    top_ = std::make_unique<Vstats_tb>(context_.get(), "top");
    top_->clk = 0;
    top_->rst_n = 0;
    idle_inputs();
    top_->eval();
    run(4);
    top_->rst_n = 1;
    run(2);
  }
  ~Bench() {
    top_->final();
    czf_cover::dump(top_->contextp(), "stats");
  }

  int errors = 0;

  void check(bool ok, const std::string& what) {
    if (ok) return;
    if (++errors <= 12) std::printf("  %s: cycle %ld: %s\n", name_.c_str(), cycle_, what.c_str());
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError()) throw std::runtime_error("RTL assertion at cycle " + std::to_string(cycle_));
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  void idle_inputs() {
    top_->rx_event = 0;
    top_->cw_event_valid = 0;
    top_->cw_event = 0;
    top_->snapshot = 0;
    top_->clear = 0;
    top_->read_address = 0;
  }

  // Drive the events and commands of one cycle, then clock it
  void cycle(const Codeword* cw, int superframe_errors, bool lock_lost, bool snapshot, bool clear) {
    idle_inputs();
    if (cw) {
      uint64_t event = static_cast<uint64_t>(cw->code_bits) | static_cast<uint64_t>(cw->corrected) << kCwBitsW |
                       static_cast<uint64_t>(cw->iterations) << (2 * kCwBitsW) |
                       static_cast<uint64_t>(cw->uncorrectable) << (2 * kCwBitsW + 5);
      top_->cw_event_valid = 1;
      top_->cw_event = event;
    }
    uint32_t rx = 0;
    if (superframe_errors >= 0) rx |= (1u << kAwErrorsW) | static_cast<uint32_t>(superframe_errors);
    if (lock_lost) rx |= 1u << (kAwErrorsW + 1);
    top_->rx_event = rx;
    top_->snapshot = snapshot;
    top_->clear = clear;
    tick();
    idle_inputs();
  }

  void codeword(const Codeword& cw) { cycle(&cw, -1, false, false, false); }
  void superframe(int aw_errors) { cycle(nullptr, aw_errors, false, false, false); }
  void lock_loss() { cycle(nullptr, -1, true, false, false); }
  void snapshot() {
    cycle(nullptr, -1, false, true, false);
    run(4);
  }

  // Hold the address over one edge, so a registered read returns the same data as a direct one
  uint32_t read(uint16_t address) {
    top_->read_address = address;
    tick();
    check(top_->read_hit, "no read hit at " + hex(address));
    uint32_t data = top_->read_data;
    top_->read_address = 0;
    return data;
  }

  Counters read_all() {
    Counters c;
    c.decoded = read(kStatDecoded);
    c.uncorrectable = read(kStatUncorrectable);
    c.corrected = read(kStatCorrectedLo) | static_cast<uint64_t>(read(kStatCorrectedHi)) << 32;
    c.code_bits = read(kStatCodeBitsLo) | static_cast<uint64_t>(read(kStatCodeBitsHi)) << 32;
    c.superframes = read(kStatSuperframes);
    c.aw_errors = read(kStatAwErrors);
    c.lock_losses = read(kStatLockLosses);
    for (int i = 0; i < kBins; ++i) c.hist[i] = read(static_cast<uint16_t>(kStatIterHist0 + 4 * i));
    return c;
  }

  void compare(const Counters& want, const Counters& seen, const std::string& label) {
    auto one = [&](const std::string& field, uint64_t expected, uint64_t got) {
      check(expected == got, label + " " + field + ": expected " + hex(expected) + ", seen " + hex(got));
    };
    one("STAT_DECODED", want.decoded, seen.decoded);
    one("STAT_UNCORRECTABLE", want.uncorrectable, seen.uncorrectable);
    one("STAT_CORRECTED", want.corrected, seen.corrected);
    one("STAT_CODE_BITS", want.code_bits, seen.code_bits);
    one("STAT_SUPERFRAMES", want.superframes, seen.superframes);
    one("STAT_AW_ERRORS", want.aw_errors, seen.aw_errors);
    one("STAT_LOCK_LOSSES", want.lock_losses, seen.lock_losses);
    for (int i = 0; i < kBins; ++i) one("STAT_ITER_HIST" + std::to_string(i), want.hist[i], seen.hist[i]);
  }

  // Load every live counter, laid out as the packed struct declares them, most significant first
  void preset(const Counters& c) {
    auto& count = top_->rootp->czf_stats__DOT__count;
    int top_bit = 32 * 5 + 48 * 2 + 32 * kBins;
    auto put = [&](int width, uint64_t value) {
      top_bit -= width;
      for (int i = 0; i < width; ++i) {
        int pos = top_bit + i;
        uint32_t bit = 1u << (pos % 32);
        if ((value >> i) & 1)
          count[pos / 32] |= bit;
        else
          count[pos / 32] &= ~bit;
      }
    };
    put(32, c.decoded);
    put(32, c.uncorrectable);
    put(48, c.corrected);
    put(48, c.code_bits);
    put(32, c.superframes);
    put(32, c.aw_errors);
    put(32, c.lock_losses);
    for (int i = kBins - 1; i >= 0; --i) put(32, c.hist[i]);
    top_->eval();
  }

  static std::string hex(uint64_t value) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

 private:
  std::string name_;
  long cycle_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vstats_tb> top_;
};

Counters near_top(uint64_t below32, uint64_t below48) {
  Counters c;
  c.decoded = kMask32 - below32;
  c.uncorrectable = kMask32 - below32;
  c.corrected = kMask48 - below48;
  c.code_bits = kMask48 - below48;
  c.superframes = kMask32 - below32;
  c.aw_errors = kMask32 - below32;
  c.lock_losses = kMask32 - below32;
  for (int i = 0; i < kBins; ++i) c.hist[i] = kMask32 - below32 - static_cast<uint64_t>(i % 3);
  return c;
}

// Preset values come back through a snapshot
void preset_readback(Bench& b) {
  Counters c;
  c.decoded = 0x89ABCDEF;
  c.uncorrectable = 0x12345678;
  c.corrected = 0x8765'4321'0FEDull;
  c.code_bits = 0x0123'89AB'CDEFull;
  c.superframes = 0xCAFE0001;
  c.aw_errors = 0x0BADF00D;
  c.lock_losses = 0x7;
  for (int i = 0; i < kBins; ++i) c.hist[i] = 0x01010101u * static_cast<uint32_t>(i + 1);
  b.preset(c);
  b.snapshot();
  b.compare(c, b.read_all(), "preset");
}

// Every counter crosses its top
void wrap_all(Bench& b) {
  Counters want = near_top(2, 20000);
  b.preset(want);
  b.snapshot();
  b.compare(want, b.read_all(), "before the wrap");
  for (int round = 0; round < 3; ++round) {
    for (int iterations = 1; iterations <= kBins; ++iterations) {
      Codeword cw{iterations % 2 == 0, iterations, 16383 - iterations, 16384};
      b.codeword(cw);
      count_codeword(want, cw);
    }
    b.superframe(128);
    count_superframe(want, 128);
    b.lock_loss();
    ++want.lock_losses;
    want.wrap();
  }
  b.run(4);
  b.snapshot();
  Counters seen = b.read_all();
  b.compare(want, seen, "after the wrap");
  std::printf("  STAT_DECODED %s, STAT_CORRECTED %s, STAT_LOCK_LOSSES %s after the wrap\n",
              Bench::hex(seen.decoded).c_str(), Bench::hex(seen.corrected).c_str(),
              Bench::hex(seen.lock_losses).c_str());
}

// 48-bit sums carry across bit 32
void carry_32(Bench& b) {
  Counters want;
  want.corrected = 0xFFFFFFF0ull;
  want.code_bits = 0x1'FFFFFFFFull;
  b.preset(want);
  Codeword cw{false, 3, 100, 1};
  b.codeword(cw);
  count_codeword(want, cw);
  b.run(4);
  b.snapshot();
  b.compare(want, b.read_all(), "carry at bit 32");
}

// Event in the cycle of a clear counts after it, snapshot with clear keeps the old values
void clear_same_cycle(Bench& b) {
  Counters before = near_top(0, 0);
  b.preset(before);
  Codeword cw{true, 5, 77, 1024};
  b.cycle(&cw, 9, true, true, true);
  b.run(4);
  b.compare(before, b.read_all(), "snapshot with clear");
  Counters after;
  count_codeword(after, cw);
  count_superframe(after, 9);
  ++after.lock_losses;
  b.snapshot();
  b.compare(after, b.read_all(), "events in the clear cycle");
}

// Event in the cycle of a snapshot is counted exactly once over two snapshots
void snapshot_same_cycle(Bench& b) {
  Counters want = near_top(0, 5);
  b.preset(want);
  Codeword cw{false, 16, 9, 640};
  b.cycle(&cw, 3, false, true, false);
  b.run(4);
  Counters first = b.read_all();
  count_codeword(want, cw);
  count_superframe(want, 3);
  b.snapshot();
  b.compare(want, b.read_all(), "second snapshot");
  bool before = first.decoded == kMask32 && first.superframes == kMask32;
  bool after = first.decoded == 0 && first.superframes == 0;
  b.check(before || after, "first snapshot holds a part of the event: STAT_DECODED " + Bench::hex(first.decoded) +
                               ", STAT_SUPERFRAMES " + Bench::hex(first.superframes));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    void (*body)(Bench&);
  };
  const Case cases[] = {
      {"stats_preset_readback", preset_readback},
      {"stats_wrap_all", wrap_all},
      {"stats_carry_32", carry_32},
      {"stats_clear_same_cycle", clear_same_cycle},
      {"stats_snapshot_same_cycle", snapshot_same_cycle},
  };
  int failed = 0;
  for (const Case& test : cases) {
    std::printf("stats: %s: running\n", test.name);
    std::fflush(stdout);
    std::string reason;
    try {
      Bench bench(test.name);
      test.body(bench);
      if (bench.errors) reason = std::to_string(bench.errors) + " check(s) failed";
    } catch (const std::exception& error) {
      reason = error.what();
    }
    if (reason.empty()) {
      std::printf("stats: %s: PASS\n", test.name);
    } else {
      ++failed;
      std::printf("stats: %s: FAIL: %s\n", test.name, reason.c_str());
    }
  }
  std::printf("stats: %d passed, %d failed\n", static_cast<int>(sizeof cases / sizeof cases[0]) - failed, failed);
  return failed ? 1 : 0;
}
