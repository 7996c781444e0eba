// Reset and switch probes

#include <algorithm>
#include <cstdio>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

uint64_t below(czf::Rng& rng, uint64_t limit) { return limit ? rng.next() % limit : 0; }

// Reset values of the interface specification
constexpr uint32_t kLayoutStatusAfterReset = 0x00060098;
constexpr uint32_t kFramerCfgAfterReset = 0x00420840;
constexpr uint32_t kAwWordsAfterReset[4] = {0x1E2DB478, 0xC3A569F0, 0xE1D24B87, 0x5A0F3C96};
constexpr uint32_t kStTxNoProfile = 1u << 17;
constexpr uint32_t kStRxNoProfile = 1u << 18;

czf::FramerSettings random_settings(czf::Rng& rng, int k) {
  czf::FramerSettings framer = czf::default_framer_settings();
  for (auto& bit : framer.aw) bit = static_cast<uint8_t>(rng.bit());
  framer.aw_len = 32 + static_cast<int>(below(rng, static_cast<uint64_t>(std::min(128, k - 1) - 31)));
  framer.tolerance = static_cast<int>(below(rng, 32));
  framer.presync = 1 + static_cast<int>(below(rng, 15));
  framer.loss = 1 + static_cast<int>(below(rng, 15));
  return framer;
}

void load(Bench& b, int slot, const czf::Profile& profile) {
  b.write_profile(slot, profile);
  int code = b.commit_profile(slot);
  b.require(code == czf::kValid, "profile " + std::to_string(slot) + " not valid in the RTL, code " + std::to_string(code));
}

// Every register the specification gives a reset value for
void check_reset_values(Bench& b, uint32_t irq_enable, const std::string& label) {
  auto expect = [&](uint16_t addr, uint32_t want, const char* name) {
    uint32_t seen = b.read(addr);
    b.check(seen == want, label + ": " + name + " reads " + hex(seen) + ", expected " + hex(want));
  };
  expect(kRegStatus, kLayoutStatusAfterReset, "STATUS");
  expect(kRegCtrl, 0, "CTRL");
  expect(kRegFramerCfg, kFramerCfgAfterReset, "FRAMER_CFG");
  for (int w = 0; w < 4; ++w)
    expect(static_cast<uint16_t>(kRegAwWord0 + 4 * w), kAwWordsAfterReset[w], ("AW_WORD" + std::to_string(w)).c_str());
  expect(kRegIrqStatus, 0, "IRQ_STATUS");
  expect(kRegIrqEnable, irq_enable, "IRQ_ENABLE");
  expect(kRegTxSelect, 0, "TX_SELECT");
  expect(kRegRxSelect, 0, "RX_SELECT");
  b.check(b.top()->irq == 0, label + ": irq high after reset");
  expect(profile_reg(0, kProfStatus), czf::kBadZ, "profile 0 P_STATUS");
  expect(profile_reg(0, kProfZ), 256, "profile 0 P_Z");
  for (int p = 1; p < 4; ++p) {
    std::string name = "profile " + std::to_string(p);
    expect(profile_reg(p, kProfStatus), czf::kUncommitted, (name + " P_STATUS").c_str());
    expect(profile_reg(p, kProfZ), 0, (name + " P_Z").c_str());
    expect(profile_reg(p, kProfDim), 0, (name + " P_DIM").c_str());
  }
  b.compare_stats(RegStats(), b.read_stats(), label);
}

// Reset of the block in mid-traffic on the transmit side, with an access in the first cycle after
// each reset ends, then a clean transmit run from scratch

enum ResetState { kRunning, kStopPending, kSwitchPending, kValidating, kResetStates };
const char* const kStateNames[kResetStates] = {"running", "stop pending on a dry source",
                                               "switch pending on a dry source", "validation running"};

void reset_tx_traffic(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Rng& rng = b.rng;
  const czf::Profile profiles[2] = {make_profile(17, 4, 8, 2, b.data_rng), make_profile(64, 5, 16, 3, b.data_rng)};
  const int low_cycles[kResetStates] = {1, 2, 5, 1 + static_cast<int>(below(rng, 40))};

  for (int round = 0; round < kResetStates; ++round) {
    const ResetState state = static_cast<ResetState>(round);
    // Cut the long profile's superframes well inside their payload when the source runs dry
    const bool dry = state == kStopPending || state == kSwitchPending;
    const czf::Profile& profile = profiles[dry ? 1 : 0];
    const czf::Profile& other = profiles[dry ? 0 : 1];
    std::string label = "round " + std::to_string(round);

    // Move the settings away from their reset values, load both profiles and start traffic
    czf::FramerSettings framer = random_settings(b.data_rng, std::min(profile.k(), other.k()));
    b.write_framer(framer);
    b.write(kRegIrqEnable, kIrqAll);
    load(b, 1, profile);
    load(b, 2, other);
    b.select(true, 1);
    b.select(false, 1);
    b.clear_records();
    const long offered_base = b.txp.offered;
    b.txc.stall = 0.3;
    b.txp.gap = state == kRunning ? 0.0 : 0.7;
    b.txp.on = true;
    b.write(kRegCtrl, 3);
    b.run(300 + static_cast<long>(below(rng, 1500)));

    // Bring the transmit side into the round's state
    if (state == kStopPending || state == kSwitchPending) {
      const long per_superframe = 8L * profile.k() - framer.aw_len;
      long beats = static_cast<long>(b.txp.taken.size()) / kLine + 1;
      while ((beats * kLine) % per_superframe < 3 * kLine || (beats * kLine) % per_superframe > per_superframe - 3 * kLine)
        ++beats;
      b.txp.limit = offered_base + beats;
      b.wait_for([&] { return static_cast<long>(b.txp.taken.size()) >= beats * kLine; }, 20000);
      b.run(50);
      if (state == kStopPending) b.write(kRegCtrl, 2);
      else b.write(kRegTxSelect, 2);
      b.run(200);
      uint32_t status = b.read(kRegStatus);
      uint32_t mask = state == kStopPending ? kStTxIdle : kStTxSwitchPending;
      uint32_t want = state == kStopPending ? 0u : static_cast<uint32_t>(kStTxSwitchPending);
      b.check((status & mask) == want, label + ": not " + kStateNames[state] + " before the reset: STATUS " + hex(status));
    } else if (state == kValidating) {
      b.write_profile(3, profile);
      b.apb_start(true, profile_reg(3, kProfCommit), 1);
      b.apb_finish();
      b.run(static_cast<long>(below(rng, 20)));
    }
    std::printf("  %s: reset for %d cycles, %s, %zu line beats out\n", label.c_str(), low_cycles[round],
                kStateNames[state], b.txc.line.size() / kLine);

    // Reset with payload offered from the first cycle after it, and start an access in that cycle
    b.set_reset(true);
    b.run(low_cycles[round]);
    b.clear_records();
    b.txp.limit = -1;
    b.txp.gap = 0.0;
    b.txc.stall = 0.0;
    b.set_reset(false);
    long released = b.cycle;
    const bool write_first = round % 2 == 1;
    b.apb_start(write_first, write_first ? kRegIrqEnable : kRegStatus, write_first ? static_cast<uint32_t>(kIrqTxSwitchDone) : 0u);
    ApbResult first = b.apb_finish(2000);
    long took = b.cycle - released;
    b.check(took <= 702, label + ": first access took " + std::to_string(took) + " cycles (limit 700)");
    b.check(!first.error, label + ": first access after reset got pslverr");
    if (!write_first)
      b.check(first.data == kLayoutStatusAfterReset, label + ": first STATUS read after reset " + hex(first.data));
    std::printf("  %s: first access (%s) completed %ld cycles after the reset ended\n", label.c_str(),
                write_first ? "IRQ_ENABLE write" : "STATUS read", took);

    // Check that nothing is taken or sent with the side disabled, and every reset value
    b.run(200);
    b.check(b.txp.taken.empty(), label + ": payload taken after reset with the transmit side disabled");
    b.check(b.txc.line.empty(), label + ": line beats after reset");
    check_reset_values(b, write_first ? static_cast<uint32_t>(kIrqTxSwitchDone) : 0u, label + " after reset");

    // Run from line bit 0 with the payload taken after the enable
    b.write(kRegIrqStatus, kIrqAll);
    b.write_framer(framer);
    load(b, 1, profile);
    b.select(true, 1);
    b.txc.stall = 0.2;
    b.write(kRegCtrl, 1);
    long sf_bits = 8L * profile.n();
    b.wait_for([&] { return static_cast<long>(b.txc.line.size()) >= 3 * sf_bits; }, 100000);
    b.write(kRegCtrl, 0);
    b.wait_status(kStTxIdle, kStTxIdle, 100000, "TX_IDLE after the run");
    b.txp.on = false;
    b.run(100);
    size_t superframes = check_stopped_runs(b, {&profile}, framer, {0}, label + " after reset").size();
    b.check(superframes >= 3, label + ": " + std::to_string(superframes) + " superframes after reset");

    // Free the profile slots for the next round
    b.set_reset(true);
    b.run(3);
    b.set_reset(false);
    b.wait_ready();
  }
}

// Switches requested on both sides back to back, with STATUS and IRQ_STATUS read in turn

struct SwitchTrace {
  bool loading_seen = false;
  bool done_seen = false;
  bool cause_seen = false;
};

// Follow both switches until neither is pending and both causes are set. A cause rises in
// the same cycle as its pending flag falls, so no read after a set cause may show the flag,
// and no read after a clear flag may miss the cause.
void trace_switches(Bench& b, int tx_to, int rx_to, long limit, const std::string& label) {
  SwitchTrace tx;
  SwitchTrace rx;
  long end = b.cycle + limit;
  int reads = 0;
  while (!(tx.done_seen && rx.done_seen && tx.cause_seen && rx.cause_seen)) {
    b.require(b.cycle < end, label + ": switches not done within " + std::to_string(limit) + " cycles");
    uint32_t status = b.read(kRegStatus);
    uint32_t causes = b.read(kRegIrqStatus);
    ++reads;
    struct Side {
      SwitchTrace& trace;
      bool pending;
      int active;
      int pending_profile;
      bool no_profile;
      bool cause;
      int to;
      const char* name;
    };
    Side sides[2] = {{tx, (status & kStTxSwitchPending) != 0, tx_active_of(status), tx_pending_of(status),
                      (status & kStTxNoProfile) != 0, (causes & kIrqTxSwitchDone) != 0, tx_to, "transmit"},
                     {rx, (status & kStRxSwitchPending) != 0, rx_active_of(status), rx_pending_of(status),
                      (status & kStRxNoProfile) != 0, (causes & kIrqRxSwitchDone) != 0, rx_to, "receive"}};
    for (Side& side : sides) {
      std::string what = label + ", " + side.name + " side: STATUS " + hex(status) + ", IRQ_STATUS " + hex(causes);
      if (side.pending) {
        b.check(!side.trace.done_seen && !side.trace.cause_seen, what + ": pending again after the switch ended");
        b.check(side.pending_profile == side.to, what + ": pending profile is not " + std::to_string(side.to));
        if (side.active == side.to) side.trace.loading_seen = true;
      } else {
        side.trace.done_seen = true;
        b.check(side.active == side.to, what + ": switch ended with another profile active");
      }
      b.check(!(side.no_profile && side.active != 0), what + ": no-profile flag with a profile active");
      b.check(!(side.active == side.to && side.no_profile), what + ": no-profile flag after the profile started to load");
      if (side.cause) side.trace.cause_seen = true;
    }

    // Check the order of each flag and its cause against the next read
    uint32_t later = b.read(kRegStatus);
    b.check(!((causes & kIrqTxSwitchDone) && (later & kStTxSwitchPending)),
            label + ": TX_SWITCH_DONE set while the switch is still pending");
    b.check(!((causes & kIrqRxSwitchDone) && (later & kStRxSwitchPending)),
            label + ": RX_SWITCH_DONE set while the switch is still pending");
    uint32_t causes_after = b.read(kRegIrqStatus);
    b.check(!(!(status & kStTxSwitchPending) && !(causes_after & kIrqTxSwitchDone)),
            label + ": transmit switch ended without TX_SWITCH_DONE");
    b.check(!(!(status & kStRxSwitchPending) && !(causes_after & kIrqRxSwitchDone)),
            label + ": receive switch ended without RX_SWITCH_DONE");
  }
  b.check(tx.loading_seen, label + ": TX_ACTIVE did not change before the transmit switch ended");
  b.check(rx.loading_seen, label + ": RX_ACTIVE did not change before the receive switch ended");
  std::printf("  %s: both switches done after %d reads\n", label.c_str(), reads);
}

void select_both(Bench& b, int tx_to, int rx_to) {
  ApbResult tx = b.apb(true, kRegTxSelect, static_cast<uint32_t>(tx_to));
  ApbResult rx = b.apb(true, kRegRxSelect, static_cast<uint32_t>(rx_to));
  b.check(!tx.error && !rx.error, "select refused: transmit " + std::to_string(tx.error) + ", receive " +
                                      std::to_string(rx.error) + ", SELECT_STATUS " +
                                      std::to_string(b.read(kRegSelectStatus)));
}

void switch_both_sides_status(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  const czf::Profile first = make_profile(24, 4, 12, 2, b.data_rng);
  const czf::Profile second = make_profile(32, 6, 18, 2, b.data_rng);
  czf::FramerSettings framer = random_settings(b.data_rng, std::min(first.k(), second.k()));
  b.write_framer(framer);
  load(b, 2, first);
  load(b, 3, second);
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegIrqEnable, kIrqTxSwitchDone | kIrqRxSwitchDone);
  uint32_t status = b.read(kRegStatus);
  b.check(status == kLayoutStatusAfterReset, "STATUS before the first switches " + hex(status));

  // Switch both stopped sides to their first profile
  select_both(b, 2, 2);
  trace_switches(b, 2, 2, 20000, "first switches");
  b.check(b.top()->irq == 1, "irq low with both switch causes set");
  b.write(kRegIrqStatus, kIrqTxSwitchDone);
  b.check(b.read(kRegIrqStatus) == kIrqRxSwitchDone && b.top()->irq == 1, "irq after clearing TX_SWITCH_DONE");
  b.write(kRegIrqStatus, kIrqRxSwitchDone);
  b.check(b.read(kRegIrqStatus) == 0 && b.top()->irq == 0, "irq after clearing both causes");

  // Hold the transmit side mid-superframe on a dry source, so its switch waits while the receive switch ends
  b.clear_records();
  const long offered_base = b.txp.offered;
  b.txp.limit = offered_base + 2;
  b.txp.on = true;
  b.write(kRegCtrl, 1);
  b.wait_for([&] { return b.txp.taken.size() >= 2 * kLine; }, 2000);
  b.run(100);
  select_both(b, 3, 3);
  b.wait_status(kStRxSwitchPending, 0, 20000, "receive switch beside a waiting transmit switch");
  status = b.read(kRegStatus);
  b.check((status & kStTxSwitchPending) && tx_pending_of(status) == 3 && tx_active_of(status) == 2,
          "transmit switch not waiting for its boundary: STATUS " + hex(status));
  b.check(rx_active_of(status) == 3, "RX_ACTIVE after the receive switch: STATUS " + hex(status));
  b.check(b.read(kRegIrqStatus) == kIrqRxSwitchDone && b.top()->irq == 1,
          "causes with only the receive switch done: IRQ_STATUS " + hex(b.read(kRegIrqStatus)));
  b.check(b.read(kRegTxSelect) == 3 && b.read(kRegRxSelect) == 3, "TX_SELECT or RX_SELECT after the selects");

  // Try the refused accesses while the transmit switch is pending
  b.write_refused(kRegTxSelect, 2);
  b.check(b.read(kRegSelectStatus) == 3, "SELECT_STATUS after a select on a pending side");
  b.write_refused(profile_reg(3, kProfZ), 32);
  b.write_refused(profile_reg(2, kProfZ), 24);
  b.write_refused(profile_reg(3, kProfCommit), 1);
  b.check((b.read(kRegStatus) & kStTxSwitchPending) != 0, "transmit switch ended on a dry source");

  // Let the payload in again, so the switch lands at the boundary and the line stays whole
  b.write(kRegIrqStatus, kIrqRxSwitchDone);
  b.txp.limit = -1;
  b.txp.gap = 0.5;
  b.wait_status(kStTxSwitchPending, 0, 40000, "transmit switch after the payload returned");
  b.check(b.read(kRegIrqStatus) == kIrqTxSwitchDone && b.top()->irq == 1, "TX_SWITCH_DONE after the transmit switch");
  b.wait_for([&] { return b.txc.marks.size() >= 4; }, 40000);
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 40000, "TX_IDLE after the switch");
  b.txp.on = false;
  b.run(100);
  TxCheck line = check_tx_line(b, {&first, &second}, framer, b.txp.taken, 0, b.txc.line, b.txc.marks, 0,
                               static_cast<long>(b.txc.line.size()), "across the switch");
  b.check(line.superframes >= 4, std::to_string(line.superframes) + " superframes on the line");
  b.check(b.txc.marks.size() >= 2 && b.txc.marks[1] == 8L * first.n(),
          "the first superframe after the switch does not follow the old one");
  std::printf("  %d superframes across the transmit switch match the model\n", line.superframes);
}

// Layout configuration: no profile after reset, and the register rules that depend on it

uint32_t framer_cfg(int aw_len) { return static_cast<uint32_t>(aw_len | (8 << 8) | (2 << 16) | (4 << 20)); }

void layout_no_profile_rules(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  b.check(b.read(kRegStatus) == kLayoutStatusAfterReset, "STATUS after reset");
  b.check(b.read(kRegIrqStatus) == 0, "interrupt cause set after reset");

  // Read back the default code in profile 0, marked BAD_Z
  const czf::Profile code = czf::default_profile();
  int wrong = 0;
  auto field = [&](uint16_t offset, uint32_t want, const std::string& name) {
    ApbResult result = b.apb(false, profile_reg(0, offset), 0);
    bool entry = offset >= kProfEntry0;
    bool ok = !result.error && result.data == want && result.waits == (entry ? 1 : 0);
    if (!ok && ++wrong <= 4)
      b.check(false, "profile 0 " + name + " reads " + hex(result.data) + " with " + std::to_string(result.waits) +
                         " wait states, expected " + hex(want));
  };
  field(kProfZ, static_cast<uint32_t>(code.z), "P_Z");
  field(kProfDim, static_cast<uint32_t>(code.mb | (code.nb << 8)), "P_DIM");
  field(kProfDecode, static_cast<uint32_t>(code.iter_limit | (code.offset << 8)), "P_DECODE");
  uint32_t order[2] = {};
  for (int i = 0; i < 16; ++i) order[i / 8] |= static_cast<uint32_t>(code.order[i] & 15) << (4 * (i % 8));
  field(kProfOrderLo, order[0], "P_ORDER_LO");
  field(kProfOrderHi, order[1], "P_ORDER_HI");
  int entries = 0;
  for (int row = 0; row < 16; ++row) {
    field(static_cast<uint16_t>(kProfWeight0 + 4 * row), static_cast<uint32_t>(code.weight[row]),
          "P_WEIGHT[" + std::to_string(row) + "]");
    for (int e = 0; row < code.mb && e < code.weight[row]; ++e, ++entries) {
      const czf::Entry& entry = code.entry[row][e];
      field(static_cast<uint16_t>(kProfEntry0 + 4 * (32 * row + e)),
            static_cast<uint32_t>(entry.column | (entry.shift << 16)),
            "P_ENTRY[" + std::to_string(row) + "][" + std::to_string(e) + "]");
    }
  }
  field(kProfStatus, czf::kBadZ, "P_STATUS");
  std::printf("  profile 0 read back: header, weights and %d entries, %d differ\n", entries, wrong);

  // Try each enable without a profile
  for (uint32_t ctrl = 1; ctrl <= 3; ++ctrl) b.write_refused(kRegCtrl, ctrl);
  b.check(b.read(kRegCtrl) == 0, "CTRL changed by a refused write");

  // Load a short profile into profile 0 like any other slot, and a longer one into slot 1
  const czf::Profile small = make_profile(17, 4, 8, 2, b.data_rng);
  const czf::Profile large = make_profile(32, 4, 12, 2, b.data_rng);
  load(b, 0, small);
  load(b, 1, large);
  b.check((b.read(kRegIrqStatus) & kIrqValidationDone) != 0, "VALIDATION_DONE not set");
  b.write(kRegIrqStatus, kIrqAll);

  // Write AW_LEN 100 with no side in use, which no profile limits
  b.write(kRegFramerCfg, framer_cfg(100));
  b.write(kRegFramerCfg, framer_cfg(64));

  // Enable the transmit side while its first switch is pending, but not the receive side
  b.write(kRegTxSelect, 1);
  ApbResult enable = b.apb(true, kRegCtrl, 1);
  ApbResult both = b.apb(true, kRegCtrl, 3);
  uint32_t status = b.read(kRegStatus);
  b.require((status & kStTxSwitchPending) != 0, "transmit switch ended before the enable writes: STATUS " + hex(status));
  b.check(!enable.error, "transmit enable refused while the first transmit switch was pending");
  b.check(both.error, "receive enable accepted with no receive profile");
  b.wait_status(kStTxSwitchPending, 0, 5000, "first transmit switch");
  status = b.read(kRegStatus);
  b.check(tx_active_of(status) == 1 && !(status & kStTxNoProfile) && (status & kStRxNoProfile),
          "STATUS after the first transmit switch " + hex(status));
  b.check(b.read(kRegCtrl) == 1, "CTRL after the enable writes");
  b.check(b.read(kRegIrqStatus) == kIrqTxSwitchDone, "causes after the first transmit switch");
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle, kStTxIdle, 5000, "TX_IDLE with no payload offered");

  // Check AW_LEN against the transmit profile only, although RX_ACTIVE reads 0 (k 68)
  ApbResult longer = b.apb(true, kRegFramerCfg, framer_cfg(100));
  b.check(!longer.error, "AW_LEN 100 refused with k 256 on the transmit side and no receive profile");
  b.write_refused(kRegRxSelect, 0);
  b.check(b.read(kRegSelectStatus) == 2, "SELECT_STATUS after a receive select with k below AW_LEN");
  b.write_refused(kRegRxSelect, 2);
  b.check(b.read(kRegSelectStatus) == 1, "SELECT_STATUS after a receive select of an uncommitted profile");

  // Give the receive side profile 0, after which AW_LEN 100 is refused
  b.write(kRegFramerCfg, framer_cfg(64));
  b.select(false, 0);
  status = b.read(kRegStatus);
  b.check(!(status & (kStTxNoProfile | kStRxNoProfile)) && rx_active_of(status) == 0,
          "STATUS after the first receive switch " + hex(status));
  b.check((b.read(kRegIrqStatus) & kIrqRxSwitchDone) != 0, "RX_SWITCH_DONE not set after the first receive switch");
  b.write_refused(kRegFramerCfg, framer_cfg(100));
  b.check(b.read(kRegFramerCfg) == framer_cfg(64), "FRAMER_CFG changed by a refused write");
}

// Transmit stop and switch requested a few cycles apart, so both take the same boundary, and
// restarts while a switch of the stopped side loads

void tx_stop_with_switch(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  czf::Rng& rng = b.rng;
  const czf::Profile profiles[3] = {make_profile(24, 4, 12, 2, b.data_rng), make_profile(17, 4, 8, 2, b.data_rng),
                                    make_profile(64, 5, 16, 3, b.data_rng)};
  int k = profiles[0].k();
  for (const czf::Profile& profile : profiles) k = std::min(k, profile.k());
  czf::FramerSettings framer = random_settings(b.data_rng, k);
  b.write_framer(framer);
  for (int p = 0; p < 3; ++p) load(b, p + 1, profiles[p]);
  b.select(true, 1);
  b.write(kRegIrqStatus, kIrqAll);

  b.clear_records();
  b.txp.gap = 0.6;
  b.txc.stall = 0.3;
  b.txp.on = true;
  int current = 0;
  int pending_restarts = 0;
  std::vector<long> starts;
  std::vector<int> first_profile;
  std::vector<int> switched_to;
  bool restart_pending = false;
  for (int round = 0; round < 10; ++round) {
    starts.push_back(static_cast<long>(b.txc.line.size()));
    first_profile.push_back(current);
    b.write(kRegCtrl, 1);
    if (restart_pending) {
      uint32_t status = b.read(kRegStatus);
      if (status & kStTxSwitchPending) ++pending_restarts;
      b.wait_status(kStTxSwitchPending, 0, 5000, "switch of the stopped side");
      b.write(kRegIrqStatus, kIrqTxSwitchDone);
    }
    b.run(100 + static_cast<long>(below(rng, 1400)));

    // Make both requests close together, in either order
    const int next = (current + 1 + static_cast<int>(below(rng, 2))) % 3;
    const bool stop_first = below(rng, 2) == 0;
    const long gap = static_cast<long>(below(rng, 8));
    ApbResult first = b.apb(true, stop_first ? kRegCtrl : kRegTxSelect, stop_first ? 0u : static_cast<uint32_t>(next + 1));
    b.run(gap);
    ApbResult second = b.apb(true, stop_first ? kRegTxSelect : kRegCtrl, stop_first ? static_cast<uint32_t>(next + 1) : 0u);
    b.check(!first.error && !second.error, "stop or select refused in round " + std::to_string(round));
    b.wait_status(kStTxIdle | kStTxSwitchPending, kStTxIdle, 100000, "stop and switch");
    uint32_t status = b.read(kRegStatus);
    b.check(tx_active_of(status) == next + 1, "TX_ACTIVE " + std::to_string(tx_active_of(status)) + " after a switch to " +
                                                  std::to_string(next + 1));
    b.check((b.read(kRegIrqStatus) & kIrqTxSwitchDone) != 0, "TX_SWITCH_DONE not set after a switch with a stop");
    b.write(kRegIrqStatus, kIrqTxSwitchDone);
    switched_to.push_back(next);
    std::printf("  round %d: %s then %s %ld cycles later, profile %d to %d\n", round, stop_first ? "stop" : "select",
                stop_first ? "select" : "stop", gap, current + 1, next + 1);
    current = next;

    // Select again on the stopped side now and then, and enable at once
    restart_pending = below(rng, 2) == 0;
    if (restart_pending) {
      current = (current + 1 + static_cast<int>(below(rng, 2))) % 3;
      b.write(kRegTxSelect, static_cast<uint32_t>(current + 1));
    }
  }
  b.wait_status(kStTxSwitchPending, 0, 5000, "last switch");
  b.txp.on = false;
  b.run(100);

  // Check that each run starts with its own profile and changes at most once, to the profile switched to
  const std::vector<const czf::Profile*> candidates = {&profiles[0], &profiles[1], &profiles[2]};
  std::vector<StoppedSuperframe> found = check_stopped_runs(b, candidates, framer, starts, "stop with switch");
  for (size_t i = 0; i < found.size(); ++i) {
    const StoppedSuperframe& sf = found[i];
    bool opens = i == 0 || found[i - 1].run != sf.run;
    std::string where = "run " + std::to_string(sf.run) + " at line bit " + std::to_string(sf.start);
    if (opens) {
      b.check(sf.profile == first_profile[sf.run], where + " starts with profile " + std::to_string(sf.profile + 1) +
                                                       ", expected " + std::to_string(first_profile[sf.run] + 1));
    } else if (sf.profile != found[i - 1].profile) {
      b.check(sf.profile == switched_to[sf.run] && found[i - 1].profile == first_profile[sf.run],
              where + " changes to profile " + std::to_string(sf.profile + 1));
    }
  }
  std::printf("  %zu superframes in %zu runs match the model, %d restarts while a switch was pending\n", found.size(),
              starts.size(), pending_restarts);
}

// Profile write and select swept over the cycles around the end of a validation. An access in
// the cycle it ends may see either side, so each sweep must change from refused to accepted once,
// and an accepted write must leave the profile uncommitted.

int wait_validation(Bench& b, int slot) {
  long end = b.cycle + 2000;
  while (true) {
    int code = static_cast<int>(b.read(profile_reg(slot, kProfStatus)) & 15);
    if (code != czf::kBusy) return code;
    b.require(b.cycle < end, "validation of profile " + std::to_string(slot) + " never finished");
  }
}

// First offset of a sweep at which the access was accepted, or -1 when the sweep is not one change
long single_change(Bench& b, const std::vector<bool>& accepted, const std::string& what) {
  long change = -1;
  for (size_t d = 0; d < accepted.size(); ++d) {
    if (accepted[d] && change < 0) change = static_cast<long>(d);
    if (!accepted[d] && change >= 0) {
      b.check(false, what + " refused at offset " + std::to_string(d) + " after it was accepted at offset " +
                         std::to_string(change));
      return -1;
    }
  }
  b.check(change > 0, what + ": the sweep does not go from refused to accepted (first accepted at offset " +
                          std::to_string(change) + ")");
  return change;
}

void validation_end_race(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  const czf::Profile spare = make_profile(24, 4, 12, 2, b.data_rng);
  czf::Profile profile = make_profile(32, 6, 18, 2, b.data_rng);
  load(b, 2, spare);
  load(b, 1, profile);

  // Measure the validation time from the commit
  b.write(profile_reg(1, kProfCommit), 1);
  long committed = b.cycle;
  b.require(wait_validation(b, 1) == czf::kValid, "profile 1 not valid");
  const long window = b.cycle - committed + 4;
  std::printf("  validation seen done %ld cycles after the commit, sweeping offsets 0 to %ld\n", window - 4, window);

  // Write P_DECODE at each offset after a commit
  std::vector<bool> written;
  uint32_t decode = static_cast<uint32_t>(profile.iter_limit | (profile.offset << 8));
  for (long d = 0; d <= window; ++d) {
    b.write(profile_reg(1, kProfCommit), 1);
    b.run(d);
    uint32_t next = decode ^ (1u << 8);
    ApbResult write = b.apb(true, profile_reg(1, kProfDecode), next);
    int code = wait_validation(b, 1);
    uint32_t seen = b.read(profile_reg(1, kProfDecode));
    std::string at = "write at offset " + std::to_string(d);
    if (write.error) {
      b.check(code == czf::kValid && seen == decode, at + " refused, then P_STATUS " + std::to_string(code) +
                                                         " and P_DECODE " + hex(seen));
    } else {
      b.check(code == czf::kUncommitted && seen == next, at + " accepted, then P_STATUS " + std::to_string(code) +
                                                             " and P_DECODE " + hex(seen));
      decode = next;
      b.require(b.commit_profile(1) == czf::kValid, "profile 1 not valid after a recommit");
    }
    written.push_back(!write.error);
  }
  long write_change = single_change(b, written, "P_DECODE write");

  // Select the profile on the stopped transmit side at each offset after a commit
  std::vector<bool> selected;
  for (long d = 0; d <= window; ++d) {
    b.write(profile_reg(1, kProfCommit), 1);
    b.run(d);
    ApbResult select = b.apb(true, kRegTxSelect, 1);
    uint32_t result = b.read(kRegSelectStatus);
    std::string at = "select at offset " + std::to_string(d);
    if (select.error) {
      b.check(result == 1, at + " refused with SELECT_STATUS " + std::to_string(result));
      b.check(wait_validation(b, 1) == czf::kValid, at + ": profile 1 not valid after the validation");
    } else {
      b.check(result == 0, at + " accepted with SELECT_STATUS " + std::to_string(result));
      b.wait_status(kStTxSwitchPending, 0, 5000, "transmit switch to profile 1");
      b.check(tx_active_of(b.read(kRegStatus)) == 1, at + ": TX_ACTIVE is not 1 after the switch");
      b.check(wait_validation(b, 1) == czf::kValid, at + ": profile 1 not valid when selected");
      b.select(true, 2);
    }
    selected.push_back(!select.error);
  }
  long select_change = single_change(b, selected, "TX_SELECT");

  // Commit again at each offset after a commit, which starts a new validation once accepted
  std::vector<bool> committed_again;
  for (long d = 0; d <= window; ++d) {
    b.write(profile_reg(1, kProfCommit), 1);
    b.run(d);
    ApbResult again = b.apb(true, profile_reg(1, kProfCommit), 1);
    int code = static_cast<int>(b.read(profile_reg(1, kProfStatus)) & 15);
    if (!again.error)
      b.check(code == czf::kBusy, "commit at offset " + std::to_string(d) + " accepted, then P_STATUS " +
                                      std::to_string(code));
    b.check(wait_validation(b, 1) == czf::kValid, "profile 1 not valid after the commit at offset " + std::to_string(d));
    committed_again.push_back(!again.error);
  }
  long commit_change = single_change(b, committed_again, "P_COMMIT");
  std::printf("  accepted from offset %ld (write), %ld (select) and %ld (commit)\n", write_change, select_change,
              commit_change);
  long earliest = std::min({write_change, select_change, commit_change});
  long latest = std::max({write_change, select_change, commit_change});
  b.check(earliest < 0 || latest - earliest <= 1,
          "the accesses see the end of validation up to " + std::to_string(latest - earliest) + " cycles apart");
}

// Validation of the largest profile the layout build takes, with APB busy on every profile window

void validation_time_busy_bus(Bench& b, const Options&) {
  b.reset_and_wait_ready();
  const czf::Profile largest = make_profile(kZMax, 16, 64, 8, b.data_rng);
  const czf::Profile other = make_profile(24, 4, 12, 2, b.data_rng);
  int entries = 0;
  for (int row = 0; row < largest.mb; ++row) entries += largest.weight[row];
  b.require(czf::validate(largest) == czf::kValid, "largest profile invalid in the model");
  load(b, 2, other);
  b.write_profile(1, largest);

  // Commit, then keep the bus busy until P_STATUS leaves BUSY
  b.write(profile_reg(1, kProfCommit), 1);
  const long committed = b.cycle;
  long done = -1;
  int refused_reads = 0;
  for (int step = 0; done < 0; ++step) {
    b.require(b.cycle - committed < 3000, "validation never finished");
    ApbResult status = b.apb(false, profile_reg(1, kProfStatus), 0);
    if ((status.data & 15) != czf::kBusy) {
      done = b.cycle;
      b.check(status.data == czf::kValid, "largest profile ends with status " + std::to_string(status.data));
      break;
    }
    int row = step % largest.mb;
    ApbResult entry = b.apb(false, entry_reg(1, row, step % std::max(largest.weight[row], 1)), 0);
    b.check(entry.error && entry.data == 0 && entry.waits == 0, "P_ENTRY read of the profile in validation: pslverr " +
                                                                    std::to_string(entry.error) + ", data " +
                                                                    hex(entry.data) + ", " +
                                                                    std::to_string(entry.waits) + " wait states");
    refused_reads += entry.error ? 1 : 0;
    ApbResult header = b.apb(false, profile_reg(1, kProfDim), 0);
    b.check(!header.error && header.data == static_cast<uint32_t>(largest.mb | (largest.nb << 8)),
            "P_DIM read during validation");
    ApbResult near = b.apb(false, entry_reg(2, 0, 0), 0);
    b.check(!near.error && near.waits == 1, "P_ENTRY read of another profile during validation");
    b.write(entry_reg(3, step % 16, step % 32), static_cast<uint32_t>(step & 63));
  }
  std::printf("  %d entries validated, P_STATUS left BUSY by %ld cycles after the commit, %d refused entry reads\n",
              entries, done - committed, refused_reads);
  b.check(done - committed <= 602, "validation took more than 600 cycles");
}

}  // namespace

const std::vector<TestCase>& probe_tests() {
  static const std::vector<TestCase> tests = {
      {"reset_tx_traffic_first_access", reset_tx_traffic, true, 400000, Build::kLayout},
      {"mode_switch_both_sides_status", switch_both_sides_status, true, 200000, Build::kLayout},
      {"layout_no_profile_rules", layout_no_profile_rules, true, 60000, Build::kLayout},
      {"mode_tx_stop_with_switch", tx_stop_with_switch, true, 400000, Build::kLayout},
      {"reg_validation_end_race", validation_end_race, true, 200000, Build::kLayout},
      {"reg_validation_time_busy_bus", validation_time_busy_bus, true, 60000, Build::kLayout},
  };
  return tests;
}

}  // namespace top_tb

