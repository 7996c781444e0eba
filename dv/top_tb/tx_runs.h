// Transmit run helpers

#ifndef CZF_TOP_TX_RUNS_H
#define CZF_TOP_TX_RUNS_H

#include <cstdint>
#include <functional>
#include <limits>
#include <string>
#include <vector>

#include "bench.h"

namespace top_tb {

// Cycles allowed for a stop, a switch or a stalled line to settle
constexpr long kSettleLimit = 20000;
constexpr long kNever = std::numeric_limits<long>::max();

// Sizes and text
long round_up(long bits);
long payload_per_superframe(const czf::Profile& profile, const czf::FramerSettings& framer);
long superframe_bits(const czf::Profile& profile);
std::string describe(const czf::Profile& profile);
std::string describe(const czf::Profile& profile, const czf::FramerSettings& framer);
std::string join(const std::vector<long>& values);

// Reset, write the framer settings and load the profiles into slots 1 on, the first one active
void start_fresh(Bench& b, const czf::FramerSettings& framer, const std::vector<const czf::Profile*>& profiles);

// Offer exactly count more payload beats, or one every cycle from now on when count is negative
void offer(Bench& b, long count);
long beats_taken(const Bench& b);

// Cycle in which the payload beat that holds bit was transferred, kNever when it was not
long transfer_cycle(const Bench& b, long bit);

// Waits
void wait_line_stalled(Bench& b);
bool wait_tx_idle(Bench& b, long limit);
bool wait_switch_done(Bench& b, long limit);

// APB access clocked by step, returning the cycle of its completing edge
long timed_access(Bench& b, bool write, uint16_t addr, uint32_t data, const std::function<void()>& step,
                  ApbResult& result);
long timed_write(Bench& b, uint16_t addr, uint32_t data, const std::function<void()>& step = nullptr);

// Expected content of one run of the line: the listed superframes, then as many of the tail
// profile as the line shows, at least tail_min of them
struct RunWant {
  std::vector<const czf::Profile*> superframes;
  const czf::Profile* tail = nullptr;
  int tail_min = 0;
};

RunWant repeat(const czf::Profile& profile, int count);

// Compare the runs recorded since the records were cleared with the model and describe the first
// difference, or return an empty text. Run r starts at line bit starts[r] and takes the payload
// from the first whole beat after the one that the run before it used last.
std::string compare_runs(const Bench& b, const czf::FramerSettings& framer, const std::vector<long>& starts,
                         const std::vector<RunWant>& wants);

// Boundary at which a clear (or a select) completing in cycle event acts by the transfer rule, in a
// run whose payload starts at first_bit. Boundary -1 is the start of the run, boundary j the end of
// its superframe j. Every beat counts at its own transfer cycle, also one taken before the start.
// In the transfer cycle itself a clear still acts at the boundary and a select at the one after.
int rule_boundary(const Bench& b, long first_bit, long payload_bits, long event, bool select);

}  // namespace top_tb

#endif
