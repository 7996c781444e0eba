// Chuzhou-FEC reference model

#ifndef CZF_MODEL_H
#define CZF_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

namespace czf {

using Bits = std::vector<uint8_t>;  // one bit per element, 0 or 1
using Llrs = std::vector<int>;      // one LLR per element

// Code profile, as written over APB
struct Entry {
  int column = 0;
  int shift = 0;
};

struct Profile {
  int z = 0;
  int mb = 0;
  int nb = 0;
  int iter_limit = 0;
  int offset = 0;
  std::array<int, 16> order{};   // processing position -> base row
  std::array<int, 16> weight{};  // row weight per base row
  std::array<std::array<Entry, 32>, 16> entry{};  // [base row][entry]

  int kb() const { return nb - mb; }
  int n() const { return nb * z; }
  int k() const { return kb() * z; }
};

// Validation status codes
enum Status : int {
  kValid = 0,
  kUncommitted = 1,
  kBusy = 2,
  kBadZ = 3,
  kBadMb = 4,
  kBadNb = 5,
  kBadIter = 6,
  kBadOrder = 7,
  kBadRowWeight = 8,
  kBadShift = 9,
  kBadColumn = 10,
  kDupColumn = 11,
  kBadColWeight = 12,
  kBadParity = 13
};

Profile default_profile();
int validate(const Profile& profile);

// Encoder: info has k bits, the result n bits
Bits encode(const Profile& profile, const Bits& info);
bool syndrome_ok(const Profile& profile, const Bits& codeword);

// Bit-exact layered offset min-sum decoder; llr values in -15..15
// An input of -16 is taken as -15, which is what the framer delivers for it.
struct DecodeResult {
  Bits hard;  // n hard decisions
  int iterations = 0;
  bool uncorrectable = false;
  int corrected = 0;
  int stop_position = -1;  // processing position of the deciding layer, -1 at the limit
  std::vector<int> app;    // final APP values
};
DecodeResult decode(const Profile& profile, const Llrs& llr);

// Decoded at the iteration limit with no early stop, so at least one layer flag was clear there, and every check
// holds at the limit although one iteration fewer would have left the codeword uncorrectable
bool late_corrected(const Profile& profile, const Llrs& llr);

// Framer settings
struct FramerSettings {
  std::array<uint8_t, 128> aw{};  // alignment word bits
  int aw_len = 64;
  int tolerance = 8;
  int presync = 2;
  int loss = 4;
};
FramerSettings default_framer_settings();

// Transmit: one superframe of 8*n line bits from 8*k - aw_len payload bits
Bits tx_superframe(const Profile& profile, const FramerSettings& framer, const Bits& payload);

// Payload bits of a decoded codeword (alignment bits dropped for index 0)
Bits payload_of(const Profile& profile, int aw_len, int cw_index, const Bits& hard);

// Receive framer, fed beat by beat with 256 LLRs
struct RxSuperframe {
  Llrs llr;  // 8*n LLRs, alignment bits pinned, -16 clamped to -15
  int aw_errors = 0;
  long first_beat = 0;  // index of the input beat holding bit 0
};

class RxFramer {
 public:
  RxFramer(const Profile& profile, const FramerSettings& framer);
  void push_beat(const Llrs& beat);  // 256 LLRs, -16..15
  // Completed receive switch. In lock the new profile applies from the next
  // alignment position not yet checked, so call it before pushing the beat
  // that completes that word. Otherwise hunt restarts at the next pushed beat.
  void switch_profile(const Profile& profile);
  enum State { kHunt = 1, kPresync = 2, kLock = 3 };
  State state() const;
  long lock_count() const;   // times lock was gained
  long loss_count() const;   // times lock was lost
  long beats() const;        // beats pushed so far
  std::deque<RxSuperframe>& delivered();

 private:
  struct Impl;
  std::shared_ptr<Impl> impl_;
};

// Statistics, as the registers count them
struct Stats {
  uint64_t decoded = 0;
  uint64_t uncorrectable = 0;
  uint64_t corrected = 0;
  uint64_t code_bits = 0;
  uint64_t superframes = 0;
  uint64_t aw_errors = 0;
  uint64_t lock_losses = 0;
  std::array<uint64_t, 16> iter_hist{};
  void add_codeword(const Profile& profile, const DecodeResult& result);
  void add_superframe(const RxSuperframe& superframe);
  void add_lock_loss();
};

// Line models
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  double uniform();   // [0, 1)
  double gaussian();  // N(0, 1)
  int bit();

 private:
  std::array<uint64_t, 4> state_;
};

struct Channel {
  double ebn0_db = 3.0;
  double rate = 0.8;
  double llr_scale = 1.0;  // quantizer LLR units per natural LLR unit
};

// BPSK over AWGN, returning float LLRs (positive favors 0)
std::vector<double> awgn_llr(const Bits& bits, const Channel& channel, Rng& rng);
// Quantizer standing in for the equalizer: round and saturate to -16..15
Llrs quantize(const std::vector<double>& llr, double llr_scale);
// Sign-error injection: each LLR negated with probability p (0 becomes -1, -16 becomes 15)
void inject_sign_errors(Llrs& llr, double p, Rng& rng);

// Floating-point layered sum-product decoder (accuracy reference)
struct FloatResult {
  Bits hard;
  int iterations = 0;
  bool converged = false;
};
FloatResult decode_float(const Profile& profile, const std::vector<double>& llr, int max_iterations);

// Seed from a readable name (FNV-1a)
uint64_t seed_of(const std::string& name);

// Accuracy run channel, as chosen by make accuracy
inline constexpr double kAccuracyLlrScale = 2.0;
inline constexpr int kAccuracyOffset = 1;
Channel accuracy_channel(double ebn0_db);

// Encoded random default codewords through the accuracy channel, LLRs in -16..15
std::vector<Llrs> accuracy_channel_codewords(int count, double ebn0_db, uint64_t seed,
                                             std::vector<Bits>* info);

// One default codeword through the accuracy channel from a named seed. With framer settings the first aw_len
// information bits carry the alignment word and their LLRs are pinned as the receive framer pins them.
Llrs named_channel_codeword(const std::string& name, double ebn0_db, const FramerSettings* framer);

}  // namespace czf

#endif
