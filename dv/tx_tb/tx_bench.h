// Transmit unit bench

#ifndef TX_BENCH_H
#define TX_BENCH_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vczf_tx_harness.h"
#include "czf_model.h"
#include "verilated.h"

namespace txtb {

constexpr int kLineW = 256;

// Seeds are named, and the name is hashed into the generator seed
uint64_t named_seed(const std::string& name);

// Small valid profiles with the dual-diagonal parity part
struct ProfileShape {
  int z = 64;
  int mb = 4;
  int nb = 16;
  int max_col_weight = 4;  // systematic columns
  bool full_row = false;   // base row 0 gets weight 32
  bool max_shift = false;  // a = Z-1 and one systematic shift of Z-1
};
czf::Profile make_profile(const ProfileShape& shape, czf::Rng& rng);

czf::FramerSettings framer_settings(int aw_len, czf::Rng& rng);

// Run of superframes with one profile, ended by a stop or a switch
struct Segment {
  czf::Profile profile;
  czf::FramerSettings framer;
  long superframes = 0;
  bool stop_after = false;
};

struct Mark {
  long beat = 0;
  int offset = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& seed_name);
  ~Bench();

  double offer_rate = 1.0;  // chance a new payload beat is offered
  double ready_rate = 1.0;  // chance the line is ready
  long offer_limit = -1;    // payload beats offered in all, -1 for no limit
  long stops_in_pulse = 0;  // disable pulses that stopped the side at a boundary
  bool expect_restart = false;  // a stop with the enable set again starts a new segment
  long restarts_seen = 0;
  std::function<bool(long)> ready_pattern;  // line ready by cycle, in place of ready_rate when set

  // Clocking
  void step();
  void reset(int cycles);
  bool wait_for(bool (*done)(Vczf_tx_harness*), long limit, const char* what);

  // Side control, tracking the segments that the line must hold
  bool load_profile(const czf::Profile& profile, bool disable_while_held = false);
  void broadcast(const czf::Profile& profile);
  void set_framer(const czf::FramerSettings& framer);
  void enable();
  bool running() const { return running_; }
  const czf::FramerSettings& framer() const { return framer_; }
  bool stop(long limit);
  void disable_pulse(int cycles);
  void stop_and_restart_seen();
  bool run_superframes(long count, long limit);

  // Line rate over a window of cycles while the side runs
  double measure_rate(long cycles);

  // Compare the collected line against the model
  bool check(std::string* why);

  void forget_traffic();
  long cycle() const { return cycle_; }
  long marks_seen() const { return static_cast<long>(marks_.size()); }
  const std::vector<Mark>& marks() const { return marks_; }
  long line_bits() const { return static_cast<long>(line_.size()); }
  long payload_beats() const { return static_cast<long>(transfers_.size()); }
  long transfer_cycle(long beat) const { return transfers_.at(beat); }
  long line_beats() const { return static_cast<long>(line_cycles_.size()); }
  long line_cycle(long beat) const { return line_cycles_.at(beat); }

  // Runs that check() expects, for cases that drive the control inputs themselves
  void set_segments(const std::vector<Segment>& segments) { segments_ = segments; }
  Vczf_tx_harness* dut() { return dut_.get(); }
  bool failed() const { return !error_.empty(); }
  const std::string& error() const { return error_; }
  void fail(const std::string& why);

 private:
  std::unique_ptr<Vczf_tx_harness> dut_;
  czf::Rng rng_;
  long cycle_ = 0;
  int errors_at_start_ = 0;

  // Payload source
  bool txp_valid_ = false;
  long offered_ = 0;
  std::vector<uint32_t> txp_beat_;
  czf::Bits payload_;
  std::vector<long> transfers_;

  // Line sink
  czf::Bits line_;
  std::vector<Mark> marks_;
  std::vector<long> line_cycles_;
  long txc_beats_ = 0;
  long valid_cycles_ = 0;

  // Expected structure
  czf::Profile profile_;
  czf::FramerSettings framer_;
  bool running_ = false;
  long open_marks_ = 0;
  std::vector<Segment> segments_;

  std::string error_;

  bool stopping_seen_ = false;

  void open_segment();
  void close_segment(bool stop_after);
  long open_segment_start() const;
  bool pulse_cuts(long low_from, long high_from, long* superframes);
};

}  // namespace txtb

#endif
