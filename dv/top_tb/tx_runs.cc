// Transmit run helpers

#include "tx_runs.h"

#include <algorithm>

namespace top_tb {

long round_up(long bits) { return (bits + kLine - 1) / kLine * kLine; }

long payload_per_superframe(const czf::Profile& profile, const czf::FramerSettings& framer) {
  return 8L * profile.k() - framer.aw_len;
}

long superframe_bits(const czf::Profile& profile) { return 8L * profile.n(); }

std::string describe(const czf::Profile& profile) {
  return "Z " + std::to_string(profile.z) + ", mb " + std::to_string(profile.mb) + ", nb " +
         std::to_string(profile.nb) + " (n " + std::to_string(profile.n()) + ", superframe " +
         std::to_string(superframe_bits(profile)) + " line bits)";
}

std::string describe(const czf::Profile& profile, const czf::FramerSettings& framer) {
  return describe(profile) + ", AW_LEN " + std::to_string(framer.aw_len) + ", " +
         std::to_string(payload_per_superframe(profile, framer)) + " payload bits a superframe";
}

std::string join(const std::vector<long>& values) {
  std::string text;
  for (long value : values) text += (text.empty() ? "" : ", ") + std::to_string(value);
  return text.empty() ? "none" : text;
}

void start_fresh(Bench& b, const czf::FramerSettings& framer, const std::vector<const czf::Profile*>& profiles) {
  b.txp.on = false;
  b.txp.limit = -1;
  b.txp.gap = 0.0;
  b.txc.stall = 0.0;
  b.txc.hold = false;
  b.reset_and_wait_ready();
  b.write_framer(framer);
  for (size_t i = 0; i < profiles.size(); ++i)
    if (profiles[i]) use_profile(b, static_cast<int>(i) + 1, *profiles[i], i == 0, false);
  b.clear_records();
}

void offer(Bench& b, long count) {
  b.txp.limit = count < 0 ? -1 : b.txp.offered + count;
  b.txp.on = true;
}

long beats_taken(const Bench& b) { return static_cast<long>(b.txp.cycles.size()); }

long transfer_cycle(const Bench& b, long bit) {
  size_t beat = static_cast<size_t>(bit / kLine);
  return beat < b.txp.cycles.size() ? b.txp.cycles[beat] : kNever;
}

// Wait until every offered beat is taken and the line has been quiet for 64 cycles
void wait_line_stalled(Bench& b) {
  b.require(b.wait_for([&] { return !b.txp.valid && b.txp.offered >= b.txp.limit; }, kSettleLimit),
            "the offered payload beats were not all taken (" + b.describe() + ")");
  size_t beats = b.txc.cycles.size();
  long quiet_since = b.cycle;
  long end = b.cycle + kSettleLimit;
  while (b.cycle - quiet_since < 64) {
    b.require(b.cycle < end, "the line never stalled for the missing payload");
    b.tick();
    if (b.txc.cycles.size() != beats) {
      beats = b.txc.cycles.size();
      quiet_since = b.cycle;
    }
  }
}

bool wait_tx_idle(Bench& b, long limit) {
  long end = b.cycle + limit;
  while (b.cycle < end)
    if (b.read(kRegStatus) & kStTxIdle) return true;
  return false;
}

bool wait_switch_done(Bench& b, long limit) {
  long end = b.cycle + limit;
  while (b.cycle < end)
    if (!(b.read(kRegStatus) & kStTxSwitchPending)) return true;
  return false;
}

long timed_access(Bench& b, bool write, uint16_t addr, uint32_t data, const std::function<void()>& step,
                  ApbResult& result) {
  b.apb_start(write, addr, data);
  long done = -1;
  while (b.apb_busy()) {
    step();
    done = b.cycle - 1;
  }
  result = b.apb_finish();
  return done;
}

long timed_write(Bench& b, uint16_t addr, uint32_t data, const std::function<void()>& step) {
  const std::function<void()> tick = step ? step : std::function<void()>([&b] { b.tick(); });
  ApbResult result;
  long done = timed_access(b, true, addr, data, tick, result);
  b.check(!result.error, "write of " + hex(data) + " to " + hex(addr) + " got pslverr");
  return done;
}

RunWant repeat(const czf::Profile& profile, int count) {
  RunWant want;
  want.superframes.assign(std::max(count, 0), &profile);
  return want;
}

std::string compare_runs(const Bench& b, const czf::FramerSettings& framer, const std::vector<long>& starts,
                         const std::vector<RunWant>& wants) {
  const Bits& line = b.txc.line;
  const Bits& payload = b.txp.taken;
  long payload_at = 0;
  for (size_t r = 0; r < starts.size(); ++r) {
    const long begin = starts[r];
    const long end = r + 1 < starts.size() ? starts[r + 1] : static_cast<long>(line.size());
    const std::string run = starts.size() > 1 ? "run " + std::to_string(r) + ": " : "";
    if (end > static_cast<long>(line.size()))
      return run + "line ends at bit " + std::to_string(line.size()) + " before the next run at " + std::to_string(end);
    std::vector<long> seen;
    for (long mark : b.txc.marks)
      if (mark >= begin && mark < end) seen.push_back(mark);

    // Lay out the expected superframes
    const RunWant& want = wants[r];
    std::vector<const czf::Profile*> sequence = want.superframes;
    if (want.tail)
      while (sequence.size() < seen.size() || sequence.size() < want.superframes.size() + want.tail_min)
        sequence.push_back(want.tail);
    std::vector<long> expect;
    long at = begin;
    for (const czf::Profile* profile : sequence) {
      expect.push_back(at);
      at += superframe_bits(*profile);
    }
    if (seen != expect) return run + "superframes start at line bits " + join(seen) + ", expected " + join(expect);
    if (end != begin + round_up(at - begin))
      return run + "line ends at bit " + std::to_string(end) + ", expected " +
             std::to_string(begin + round_up(at - begin));

    // Compare every line bit with the model on the payload taken
    at = begin;
    for (size_t s = 0; s < sequence.size(); ++s) {
      const czf::Profile& profile = *sequence[s];
      long need = payload_per_superframe(profile, framer);
      if (payload_at + need > static_cast<long>(payload.size()))
        return run + "superframe " + std::to_string(s) + " needs payload up to bit " +
               std::to_string(payload_at + need) + ", " + std::to_string(payload.size()) + " bits were taken";
      Bits chunk(payload.begin() + payload_at, payload.begin() + payload_at + need);
      Bits model = czf::tx_superframe(profile, framer, chunk);
      for (size_t bit = 0; bit < model.size(); ++bit)
        if (model[bit] != line[at + static_cast<long>(bit)])
          return run + "superframe " + std::to_string(s) + " at line bit " + std::to_string(at) +
                 " differs from the model first at line bit " + std::to_string(at + static_cast<long>(bit));
      at += static_cast<long>(model.size());
      payload_at += need;
    }
    for (long bit = at; bit < end; ++bit)
      if (line[bit]) return run + "nonzero line bit " + std::to_string(bit) + " after the last superframe";
    payload_at = round_up(payload_at);
  }
  return "";
}

int rule_boundary(const Bench& b, long first_bit, long payload_bits, long event, bool select) {
  for (int boundary = -1;; ++boundary) {
    long transfer = transfer_cycle(b, first_bit + (boundary + 1) * payload_bits);
    if (select ? event < transfer : event <= transfer) return boundary;
  }
}

}  // namespace top_tb
