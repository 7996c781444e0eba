// Decoder core drivers and monitors

#ifndef CORE_HARNESS_H
#define CORE_HARNESS_H

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "core_size.h"
#include "czf_model.h"

class VerilatedContext;
class Vczf_core_harness;

namespace core_tb {

enum class WritePattern { kBurst, kTrickle, kScrambled };
enum class ReadPattern { kFast, kScattered };

// One input buffer write cycle, block per lane or -1
struct WriteBeat {
  std::array<int, kLanes> block;
};

struct Job {
  std::string name;
  czf::Llrs llr;
  czf::DecodeResult expect;
  int tag = 0;
  int cw_index = 0;
  int align_len = 0;
  WritePattern write = WritePattern::kBurst;
  ReadPattern read = ReadPattern::kFast;
  int commit_delay = 0;
  int release_delay = 0;

  long commit_cycle = -1;
  bool idle_at_commit = false;
  long result_cycle = -1;
  long checked_cycle = -1;
  long release_cycle = -1;
  long first_write_cycle = -1;
  int z = 0;
  int nb = 0;
  int kb = 0;
  bool lost = false;
  std::vector<std::string> errors;
};

class CoreHarness {
 public:
  CoreHarness(VerilatedContext* context, uint64_t seed);
  ~CoreHarness();

  // Clocking and reset
  void step();
  void run(long cycles);
  void set_reset(bool asserted);
  void reset(int cycles);
  long cycle() const { return cycle_; }

  // Profile broadcast, with the core drained
  void load_profile(const czf::Profile& profile, bool wait = true);
  void switch_profile(const czf::Profile& profile);
  const czf::Profile& profile() const { return profile_; }

  // Codewords
  void queue(Job job);
  bool run_until_done(long watchdog);
  bool drained() const;
  std::vector<Job>& finished() { return finished_; }
  int next_tag();

  // Observations
  std::vector<long>& pulses() { return pulses_; }
  std::vector<std::string> take_errors();
  bool res_valid() const;
  bool ibuf_free() const;
  bool idle() const;
  int code_cycles_per_iter() const;
  long earliest_write() const { return earliest_write_; }
  size_t outstanding() const { return outstanding_.size(); }
  bool writer_busy() const { return writing_ != nullptr || !pending_.empty(); }
  bool result_held() const { return reading_ != nullptr; }

  // Read and release timing, for the held output case
  void hold_release(bool hold) { hold_release_ = hold; }

 private:
  struct ReadSlot {
    std::array<int, kLanes> block;
  };
  enum class ReadPhase { kIdle, kReading, kHolding, kRereading, kReleasing };

  void broadcast(const czf::Profile& profile, bool wait);
  void sample();
  void drive();
  void drive_writer();
  void drive_reader();
  void randomize_idle_inputs();
  void start_result();
  void finish_result();
  void take_check();
  void plan_reads();
  void check_assertions();
  void error(const std::string& text);

  std::unique_ptr<Vczf_core_harness> top_;
  VerilatedContext* context_;
  czf::Rng rng_;
  czf::Profile profile_;
  long cycle_ = 0;
  bool in_reset_ = false;
  int tag_counter_ = 0;

  // Schedule broadcast
  std::deque<czf::Entry> sched_entries_;
  std::deque<std::array<int, 3>> sched_keys_;
  long earliest_write_ = 0;

  // Writer
  std::deque<std::unique_ptr<Job>> pending_;
  std::unique_ptr<Job> writing_;
  std::vector<WriteBeat> beats_;
  size_t beat_index_ = 0;
  int commit_wait_ = 0;
  long last_commit_ = -10;
  std::deque<std::unique_ptr<Job>> outstanding_;

  // Reader
  std::unique_ptr<Job> reading_;
  ReadPhase reader_phase_ = ReadPhase::kIdle;
  std::deque<ReadSlot> read_plan_;
  std::array<int, kLanes> read_pending_{};
  bool read_in_flight_ = false;
  std::vector<int> hard_seen_;
  std::vector<int> hard_reread_;
  int release_wait_ = 0;
  bool hold_release_ = false;
  long released_at_ = -10;
  std::array<long, 10> res_fields_{};
  bool checked_seen_ = false;
  long no_outstanding_since_ = 0;

  std::vector<Job> finished_;
  std::vector<long> pulses_;
  std::vector<std::string> errors_;
  std::map<std::string, int> repeats_;
};

}  // namespace core_tb

#endif
