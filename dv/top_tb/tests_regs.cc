// Register and profile tests

#include <cstdio>
#include <functional>

#include "Vtop.h"
#include "tests.h"

namespace top_tb {
namespace {

constexpr uint32_t kFramerReset = 64 | (8 << 8) | (2 << 16) | (4 << 20);
constexpr uint32_t kAwReset[4] = {0x1E2DB478, 0xC3A569F0, 0xE1D24B87, 0x5A0F3C96};

uint32_t read_waits(Bench& b, uint16_t addr, int waits) {
  ApbResult result = b.apb(false, addr, 0);
  b.check(!result.error, "read of " + hex(addr) + " got pslverr");
  b.check(result.waits == waits, "read of " + hex(addr) + " took " + std::to_string(result.waits) +
                                     " wait states, expected " + std::to_string(waits));
  return result.data;
}

void expect_reg(Bench& b, uint16_t addr, uint32_t want, const std::string& name) {
  uint32_t got = b.read(addr);
  b.check(got == want, name + ": expected " + hex(want) + ", seen " + hex(got));
}

uint32_t entry_word(const czf::Entry& entry) {
  return static_cast<uint32_t>(entry.column | (entry.shift << 16));
}

// Compare a whole profile window with a model profile
void expect_profile(Bench& b, int index, const czf::Profile& p, const std::string& label) {
  expect_reg(b, profile_reg(index, kProfZ), p.z, label + " P_Z");
  expect_reg(b, profile_reg(index, kProfDim), p.mb | (p.nb << 8), label + " P_DIM");
  expect_reg(b, profile_reg(index, kProfDecode), p.iter_limit | (p.offset << 8), label + " P_DECODE");
  uint32_t lo = 0;
  uint32_t hi = 0;
  for (int i = 0; i < 8; ++i) lo |= static_cast<uint32_t>(p.order[i]) << (4 * i);
  for (int i = 0; i < 8; ++i) hi |= static_cast<uint32_t>(p.order[8 + i]) << (4 * i);
  expect_reg(b, profile_reg(index, kProfOrderLo), lo, label + " P_ORDER_LO");
  expect_reg(b, profile_reg(index, kProfOrderHi), hi, label + " P_ORDER_HI");
  for (int r = 0; r < 16; ++r)
    expect_reg(b, profile_reg(index, static_cast<uint16_t>(kProfWeight0 + 4 * r)), p.weight[r],
               label + " P_WEIGHT[" + std::to_string(r) + "]");
  for (int r = 0; r < p.mb && r < 16; ++r)
    for (int e = 0; e < p.weight[r] && e < 32; ++e) {
      uint32_t got = read_waits(b, entry_reg(index, r, e), 1);
      b.check(got == entry_word(p.entry[r][e]), label + " P_ENTRY[" + std::to_string(r) + "][" + std::to_string(e) +
                                                    "]: expected " + hex(entry_word(p.entry[r][e])) + ", seen " + hex(got));
    }
}

void start(Bench& b) {
  b.set_reset(true);
  b.run(5);
  b.set_reset(false);
  b.wait_ready();
}

// Small valid profile for the register tests
czf::Profile small_profile(Bench& b, int z, int mb, int nb) {
  czf::Profile p = make_profile(z, mb, nb, 2, b.data_rng);
  int code = czf::validate(p);
  b.require(code == czf::kValid, "test profile is not valid in the model (code " + std::to_string(code) + ")");
  return p;
}

// Reset values

void reset_values(Bench& b, const Options&) {
  b.set_reset(true);
  b.run(5);
  b.set_reset(false);

  // Access in the first cycle after reset completes only after the loader
  long start_cycle = b.cycle;
  ApbResult id = b.apb(false, kRegId, 0, 0xF, 2000);
  std::printf("  loader finished %ld cycles after reset, %d wait states\n", b.cycle - start_cycle, id.waits);
  b.check(!id.error && id.data == 0x435A4601, "ID: expected 0x435a4601, seen " + hex(id.data));
  b.check(b.cycle - start_cycle <= 702, "READY later than 700 cycles after reset");
  b.check(b.top()->irq == 0, "irq high after reset");

  uint32_t status = read_waits(b, kRegStatus, 0);
  b.check((status & ~0xCC00u) == (kStTxIdle | kStRxIdle | kStReady), "STATUS after reset: " + hex(status));
  read_waits(b, kRegId, 0);
  expect_reg(b, kRegCtrl, 0, "CTRL");
  expect_reg(b, kRegIrqStatus, 0, "IRQ_STATUS");
  expect_reg(b, kRegIrqEnable, 0, "IRQ_ENABLE");
  expect_reg(b, kRegTxSelect, 0, "TX_SELECT");
  expect_reg(b, kRegRxSelect, 0, "RX_SELECT");
  expect_reg(b, kRegSelectStatus, 0, "SELECT_STATUS");
  expect_reg(b, kRegFramerCfg, kFramerReset, "FRAMER_CFG");
  for (int w = 0; w < 4; ++w)
    expect_reg(b, static_cast<uint16_t>(kRegAwWord0 + 4 * w), kAwReset[w], "AW_WORD" + std::to_string(w));

  // Counters after a snapshot
  b.compare_stats(RegStats(), b.read_stats(true), "after reset");

  // Profile 0 holds the default code, the others are empty
  czf::Profile def = czf::default_profile();
  b.check(czf::validate(def) == czf::kValid, "model default profile is not valid");
  expect_profile(b, 0, def, "profile 0");
  expect_reg(b, profile_reg(0, kProfStatus), czf::kValid, "profile 0 P_STATUS");
  czf::Profile empty;
  for (int p = 1; p < 4; ++p) {
    std::string label = "profile " + std::to_string(p);
    expect_profile(b, p, empty, label);
    expect_reg(b, profile_reg(p, kProfStatus), czf::kUncommitted, label + " P_STATUS");
  }
}

// Access rules

void access_rules(Bench& b, const Options&) {
  start(b);

  // Address bits 1:0 are ignored
  expect_reg(b, 0x0002, 0x435A4601, "ID at 0x0002");

  // Read-only registers keep their value
  b.apb(true, kRegId, 0);
  expect_reg(b, kRegId, 0x435A4601, "ID after a write");
  uint32_t status = b.read(kRegStatus);
  b.apb(true, kRegStatus, 0xFFFFFFFF);
  expect_reg(b, kRegStatus, status, "STATUS after a write");
  b.apb(true, kRegSelectStatus, 3);
  expect_reg(b, kRegSelectStatus, 0, "SELECT_STATUS after a write");
  b.apb(true, kRegStatDecoded, 77);
  b.apb(true, kRegStatSuperframes, 77);
  b.compare_stats(RegStats(), b.read_stats(true), "after writes to counters");

  // Unlisted bits read as zero
  b.write(kRegIrqEnable, 0xFFFFFFFF);
  expect_reg(b, kRegIrqEnable, kIrqAll, "IRQ_ENABLE unlisted bits");
  b.write(kRegIrqEnable, 0x15);
  expect_reg(b, kRegIrqEnable, 0x15, "IRQ_ENABLE");
  b.write(kRegIrqEnable, 0);
  b.write(kRegCtrl, 0xFFFFFFFC);
  expect_reg(b, kRegCtrl, 0, "CTRL unlisted bits");

  // Receive enable and disable in hunt
  b.write(kRegCtrl, 2);
  expect_reg(b, kRegCtrl, 2, "CTRL");
  status = b.read(kRegStatus);
  b.check(rx_state_of(status) == 1 && !(status & kStRxIdle), "STATUS with RX enabled: " + hex(status));
  b.write(kRegCtrl, 0);
  status = b.read(kRegStatus);
  b.check(rx_state_of(status) == 0 && (status & kStRxIdle), "STATUS right after RX disabled in hunt: " + hex(status));
  for (int i = 0; i < 10 && !(status & kStRxIdle); ++i) status = b.read(kRegStatus);
  status = b.read(kRegStatus);
  b.check(rx_state_of(status) == 0 && (status & kStRxIdle), "STATUS 20 cycles after RX disabled in hunt: " + hex(status));

  // Unmapped addresses
  const uint16_t unmapped[] = {0x0024, 0x0028, 0x002C, 0x0034, 0x0038, 0x0050, 0x00FC, 0x0124,
                               0x013C, 0x0180, 0x0200, 0x0FFC, 0x100C, 0x1020, 0x1080, 0x1100,
                               0x17FC, 0x200C, 0x4400, 0x5000, 0x8000, 0xFFFC};
  for (uint16_t addr : unmapped) {
    ApbResult read = b.apb(false, addr, 0);
    b.check(read.error && read.data == 0, "read of unmapped " + hex(addr) + ": pslverr " +
                                              std::to_string(read.error) + ", data " + hex(read.data));
    ApbResult write = b.apb(true, addr, 0x12345678);
    b.check(write.error, "write of unmapped " + hex(addr) + " completed without pslverr");
  }

  // Partial strobes are refused
  b.write_refused(kRegIrqEnable, 0x3F, 0x7);
  b.write_refused(kRegIrqEnable, 0x3F, 0x0);
  b.write_refused(kRegIrqEnable, 0x3F, 0x1);
  expect_reg(b, kRegIrqEnable, 0, "IRQ_ENABLE after refused writes");
  b.write_refused(kRegCtrl, 2, 0xE);
  expect_reg(b, kRegCtrl, 0, "CTRL after a refused write");
  b.write_refused(profile_reg(1, kProfZ), 64, 0x3);
  expect_reg(b, profile_reg(1, kProfZ), 0, "P_Z after a refused write");
}

// Profile window

void profile_window(Bench& b, const Options&) {
  start(b);
  czf::Profile p = small_profile(b, 32, 4, 12);
  b.write_profile(1, p);
  expect_reg(b, profile_reg(1, kProfStatus), czf::kUncommitted, "P_STATUS after writes");
  expect_profile(b, 1, p, "profile 1");

  // Field masks
  b.write(profile_reg(1, kProfZ), 0xFFFFFFFF);
  expect_reg(b, profile_reg(1, kProfZ), 0x1FF, "P_Z mask");
  b.write(profile_reg(1, kProfDim), 0xFFFFFFFF);
  expect_reg(b, profile_reg(1, kProfDim), 0x7F1F, "P_DIM mask");
  b.write(profile_reg(1, kProfDecode), 0xFFFFFFFF);
  expect_reg(b, profile_reg(1, kProfDecode), 0xF1F, "P_DECODE mask");
  b.write(profile_reg(1, kProfWeight0 + 4 * 15), 0xFFFFFFFF);
  expect_reg(b, profile_reg(1, kProfWeight0 + 4 * 15), 0x3F, "P_WEIGHT mask");
  b.write(entry_reg(1, 15, 31), 0xFFFFFFFF);
  expect_reg(b, entry_reg(1, 15, 31), 0x01FF003F, "P_ENTRY mask");
  b.write_profile(1, p);

  // Commit and validation time
  b.write(kRegIrqStatus, kIrqAll);
  b.write(profile_reg(1, kProfCommit), 0);
  long committed = b.cycle;
  bool busy_seen = false;
  uint32_t code = czf::kBusy;
  while (code == czf::kBusy) {
    uint32_t status = b.read(kRegStatus);
    code = b.read(profile_reg(1, kProfStatus));
    if (code == czf::kBusy) {
      busy_seen = true;
      b.check((status & kStValidatorBusy) != 0, "VALIDATOR_BUSY clear while P_STATUS is BUSY");
    }
    b.require(b.cycle - committed < 2000, "validation never finished");
  }
  std::printf("  validation finished within %ld cycles\n", b.cycle - committed);
  b.check(b.cycle - committed <= 606, "validation took more than 600 cycles");
  b.check(busy_seen, "P_STATUS never read BUSY after commit");
  b.check(code == czf::kValid, "P_STATUS after commit: " + std::to_string(code));
  b.check((b.read(kRegIrqStatus) & kIrqValidationDone) != 0, "VALIDATION_DONE not set");
  b.check((b.read(kRegStatus) & kStValidatorBusy) == 0, "VALIDATOR_BUSY still set");

  // Any accepted write uncommits
  b.write(profile_reg(1, kProfDecode), p.iter_limit | (p.offset << 8));
  expect_reg(b, profile_reg(1, kProfStatus), czf::kUncommitted, "P_STATUS after a write");
  b.check(b.commit_profile(1) == czf::kValid, "recommit failed");
  b.write(entry_reg(1, 0, 0), entry_word(p.entry[0][0]));
  expect_reg(b, profile_reg(1, kProfStatus), czf::kUncommitted, "P_STATUS after an entry write");
}

// Validation status codes

void validation_codes(Bench& b, const Options&) {
  start(b);
  czf::Rng& rng = b.data_rng;
  czf::Profile base = small_profile(b, 32, 4, 12);
  czf::Profile tall = make_profile(16, 10, 24, 2, rng);
  b.require(czf::validate(tall) == czf::kValid, "tall base profile invalid in the model");

  struct Case {
    const char* name;
    czf::Profile profile;
    int code;
  };
  std::vector<Case> cases;
  const int kb = base.nb - base.mb;

  // Derive each case from the base profile, or from the tall one where given
  auto add = [&](const char* name, int code, const std::function<void(czf::Profile&)>& change,
                 const czf::Profile& from) {
    czf::Profile p = from;
    change(p);
    cases.push_back({name, p, code});
  };
  auto add_base = [&](const char* name, int code, const std::function<void(czf::Profile&)>& change) {
    add(name, code, change, base);
  };

  add_base("Z 15", czf::kBadZ, [](czf::Profile& p) { p.z = 15; });
  add_base("Z 257", czf::kBadZ, [](czf::Profile& p) { p.z = 257; });
  add_base("mb 3", czf::kBadMb, [](czf::Profile& p) { p.mb = 3; });
  add_base("mb 17", czf::kBadMb, [](czf::Profile& p) { p.mb = 17; });
  add_base("nb below 2*mb", czf::kBadNb, [](czf::Profile& p) { p.nb = 2 * p.mb - 1; });
  add_base("nb 65", czf::kBadNb, [](czf::Profile& p) { p.nb = 65; });
  add_base("iterations 0", czf::kBadIter, [](czf::Profile& p) { p.iter_limit = 0; });
  add_base("iterations 17", czf::kBadIter, [](czf::Profile& p) { p.iter_limit = 17; });
  add_base("order repeats a row", czf::kBadOrder, [](czf::Profile& p) { p.order[1] = p.order[0]; });
  add_base("row weight 0", czf::kBadRowWeight, [](czf::Profile& p) { p.weight[1] = 0; });
  add_base("row weight 33", czf::kBadRowWeight, [](czf::Profile& p) { p.weight[2] = 33; });
  add_base("shift equal to Z", czf::kBadShift, [&](czf::Profile& p) {
    for (int e = 0; e < p.weight[0]; ++e)
      if (p.entry[0][e].column < kb) {
        p.entry[0][e].shift = p.z;
        break;
      }
  });
  add_base("column nb", czf::kBadColumn, [&](czf::Profile& p) {
    for (int e = 0; e < p.weight[1]; ++e)
      if (p.entry[1][e].column < kb) {
        p.entry[1][e].column = p.nb;
        break;
      }
  });
  add_base("column twice in a row", czf::kDupColumn,
           [](czf::Profile& p) { p.entry[0][1].column = p.entry[0][0].column; });

  // Drop systematic column 0 from every row
  add_base("column in no row", czf::kBadColWeight, [](czf::Profile& p) {
    for (int r = 0; r < p.mb; ++r) {
      int w = 0;
      for (int e = 0; e < p.weight[r]; ++e)
        if (p.entry[r][e].column != 0) p.entry[r][w++] = p.entry[r][e];
      p.weight[r] = w;
    }
  });

  // Put systematic column 0 in nine rows
  add("column in nine rows", czf::kBadColWeight, [](czf::Profile& p) {
    for (int r = 0; r < 9; ++r) {
      bool has = false;
      for (int e = 0; e < p.weight[r]; ++e) has = has || p.entry[r][e].column == 0;
      if (!has) p.entry[r][p.weight[r]++] = {0, r};
    }
  }, tall);

  add_base("dual diagonal with shift 1", czf::kBadParity, [&](czf::Profile& p) {
    for (int r = 0; r < p.mb; ++r)
      for (int e = 0; e < p.weight[r]; ++e)
        if (p.entry[r][e].column == kb + 1) p.entry[r][e].shift = 1;
  });
  add_base("parity column shifts a and b", czf::kBadParity, [&](czf::Profile& p) {
    for (int e = 0; e < p.weight[p.mb - 1]; ++e)
      if (p.entry[p.mb - 1][e].column == kb) p.entry[p.mb - 1][e].shift = (p.entry[p.mb - 1][e].shift + 1) % p.z;
  });
  add_base("iterations 0 and a repeated column", czf::kBadIter, [](czf::Profile& p) {
    p.iter_limit = 0;
    p.entry[0][1].column = p.entry[0][0].column;
  });

  int slot = 1;
  for (const Case& c : cases) {
    int model = czf::validate(c.profile);
    if (model != c.code) {
      b.check(false, std::string("crafted profile '") + c.name + "' gets code " + std::to_string(model) +
                         " from the model, wanted " + std::to_string(c.code));
      continue;
    }
    b.write_profile(slot, c.profile);
    long committed = b.cycle;
    int code = b.commit_profile(slot);
    b.check(code == model, std::string("profile '") + c.name + "': expected status " + std::to_string(model) +
                               ", seen " + std::to_string(code));
    b.check(b.cycle - committed <= 610, std::string("profile '") + c.name + "' validation took too long");
    std::printf("  %s: status %d\n", c.name, code);
    slot = slot % 3 + 1;
  }

  // The default code commits clean in another slot
  czf::Profile def = czf::default_profile();
  b.write_profile(2, def);
  b.check(b.commit_profile(2) == czf::kValid, "default code in profile 2 not valid");
}

// Refused writes and commits

void profile_refusals(Bench& b, const Options&) {
  start(b);
  czf::Profile p = small_profile(b, 32, 4, 12);

  // Active profile
  b.write_refused(profile_reg(0, kProfZ), 64);
  expect_reg(b, profile_reg(0, kProfZ), 256, "profile 0 P_Z after a refused write");
  b.write_refused(entry_reg(0, 0, 0), 0);
  b.write_refused(profile_reg(0, kProfWeight0), 3);
  b.write_refused(profile_reg(0, kProfCommit), 1);
  expect_reg(b, profile_reg(0, kProfStatus), czf::kValid, "profile 0 P_STATUS");
  expect_profile(b, 0, czf::default_profile(), "profile 0");

  // Writes during validation and a second commit while busy
  b.write_profile(1, p);
  b.write_profile(2, p);
  b.write(profile_reg(1, kProfCommit), 1);
  uint32_t status = b.read(kRegStatus);
  b.check((status & kStValidatorBusy) != 0, "VALIDATOR_BUSY clear right after commit");
  b.write_refused(profile_reg(1, kProfZ), 16);
  b.write_refused(entry_reg(1, 0, 0), 0);
  b.write_refused(profile_reg(2, kProfCommit), 1);
  b.write_refused(profile_reg(1, kProfCommit), 1);
  int code = czf::kBusy;
  while (code == czf::kBusy) code = static_cast<int>(b.read(profile_reg(1, kProfStatus)));
  b.check(code == czf::kValid, "profile 1 status after the refused writes: " + std::to_string(code));
  expect_reg(b, profile_reg(1, kProfZ), p.z, "profile 1 P_Z");
  expect_reg(b, profile_reg(2, kProfStatus), czf::kUncommitted, "profile 2 status after a refused commit");
}

// Select rules

void select_rules(Bench& b, const Options&) {
  start(b);
  czf::Profile tiny = small_profile(b, 16, 4, 8);  // k = 64
  czf::Profile small = small_profile(b, 32, 4, 12);

  // Not valid
  ApbResult result = b.apb(true, kRegRxSelect, 2);
  b.check(result.error, "select of an uncommitted profile not refused");
  expect_reg(b, kRegSelectStatus, 1, "SELECT_STATUS after NOT_VALID");
  expect_reg(b, kRegRxSelect, 0, "RX_SELECT after a refused select");

  // Alignment word not shorter than k
  b.write_profile(1, tiny);
  b.check(b.commit_profile(1) == czf::kValid, "k 64 profile not valid");
  result = b.apb(true, kRegTxSelect, 1);
  b.check(result.error, "select with k equal to AW_LEN not refused");
  expect_reg(b, kRegSelectStatus, 2, "SELECT_STATUS after ALIGN_TOO_LONG");
  result = b.apb(true, kRegRxSelect, 1);
  b.check(result.error, "receive select with k equal to AW_LEN not refused");
  expect_reg(b, kRegTxSelect, 0, "TX_SELECT after a refused select");

  // Shorter word, then the select is accepted and completes on stopped sides
  czf::FramerSettings framer = framer_with_len(32);
  b.write_framer(framer);
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegTxSelect, 1);
  expect_reg(b, kRegSelectStatus, 0, "SELECT_STATUS after an accepted select");
  b.wait_status(kStTxSwitchPending, 0, 5000, "transmit switch on a stopped side");
  uint32_t status = b.read(kRegStatus);
  b.check(tx_active_of(status) == 1, "TX_ACTIVE after the switch: " + hex(status));
  expect_reg(b, kRegTxSelect, 1, "TX_SELECT");
  b.check((b.read(kRegIrqStatus) & kIrqTxSwitchDone) != 0, "TX_SWITCH_DONE not set");
  b.write(kRegRxSelect, 1);
  b.wait_status(kStRxSwitchPending, 0, 5000, "receive switch with the framer off");
  status = b.read(kRegStatus);
  b.check(rx_active_of(status) == 1, "RX_ACTIVE after the switch: " + hex(status));
  b.check((b.read(kRegIrqStatus) & kIrqRxSwitchDone) != 0, "RX_SWITCH_DONE not set");

  // Alignment length against the active profiles
  uint32_t cfg = 64 | (8 << 8) | (2 << 16) | (4 << 20);
  b.write_refused(kRegFramerCfg, cfg);
  b.check((b.read(kRegFramerCfg) & 0xFF) == 32, "AW_LEN changed by a refused write");
  b.write(kRegFramerCfg, (cfg & ~0xFFu) | 63);
  b.write(kRegCtrl, 2);
  expect_reg(b, kRegCtrl, 2, "CTRL with AW_LEN below k");
  b.write(kRegCtrl, 0);

  // Active profiles are locked
  b.write_refused(profile_reg(1, kProfZ), 16);
  b.write_refused(profile_reg(1, kProfCommit), 1);

  // Small profile in slot 2, switches back and a full switch to the active one
  b.write_profile(2, small);
  b.check(b.commit_profile(2) == czf::kValid, "profile 2 not valid");
  b.write(kRegTxSelect, 2);
  b.wait_status(kStTxSwitchPending, 0, 5000, "transmit switch to profile 2");
  b.write(kRegTxSelect, 0);
  b.wait_status(kStTxSwitchPending, 0, 5000, "transmit switch to profile 0");
  b.write(kRegRxSelect, 0);
  b.wait_status(kStRxSwitchPending, 0, 5000, "receive switch to profile 0");
  b.write(kRegIrqStatus, kIrqAll);
  b.write(kRegRxSelect, 0);
  b.wait_status(kStRxSwitchPending, 0, 5000, "full receive switch to the active profile");
  b.check((b.read(kRegIrqStatus) & kIrqRxSwitchDone) != 0, "RX_SWITCH_DONE not set by a full switch");
  status = b.read(kRegStatus);
  b.check(tx_active_of(status) == 0 && rx_active_of(status) == 0, "active profiles: " + hex(status));

  // Profile 1 is free again
  b.write(profile_reg(1, kProfZ), 16);
  expect_reg(b, profile_reg(1, kProfStatus), czf::kUncommitted, "profile 1 after a write");
}

// Framer settings

void framer_cfg(Bench& b, const Options&) {
  start(b);
  auto cfg = [](int len, int tolerance, int presync, int loss) {
    return static_cast<uint32_t>(len | (tolerance << 8) | (presync << 16) | (loss << 20));
  };

  // Ranges
  b.write_refused(kRegFramerCfg, cfg(31, 8, 2, 4));
  b.write_refused(kRegFramerCfg, cfg(0, 8, 2, 4));
  b.write_refused(kRegFramerCfg, cfg(129, 8, 2, 4));
  b.write_refused(kRegFramerCfg, cfg(255, 8, 2, 4));
  b.write_refused(kRegFramerCfg, cfg(64, 8, 0, 4));
  b.write_refused(kRegFramerCfg, cfg(64, 8, 2, 0));
  expect_reg(b, kRegFramerCfg, kFramerReset, "FRAMER_CFG after refused writes");
  b.write(kRegFramerCfg, cfg(32, 0, 1, 1));
  expect_reg(b, kRegFramerCfg, cfg(32, 0, 1, 1), "FRAMER_CFG low limits");
  b.write(kRegFramerCfg, cfg(128, 31, 15, 15) | 0x8F00E000u);
  expect_reg(b, kRegFramerCfg, cfg(128, 31, 15, 15), "FRAMER_CFG high limits");

  // Alignment word registers
  uint32_t words[4] = {0x01234567, 0x89ABCDEF, 0xDEADBEEF, 0x0F1E2D3C};
  for (int w = 0; w < 4; ++w) b.write(static_cast<uint16_t>(kRegAwWord0 + 4 * w), words[w]);
  for (int w = 0; w < 4; ++w)
    expect_reg(b, static_cast<uint16_t>(kRegAwWord0 + 4 * w), words[w], "AW_WORD" + std::to_string(w));

  // Refused while the receive side runs
  b.write(kRegCtrl, 2);
  b.write_refused(kRegFramerCfg, cfg(64, 8, 2, 4));
  b.write_refused(kRegAwWord0, 0);
  expect_reg(b, kRegAwWord0, words[0], "AW_WORD0 after a refused write");
  b.write(kRegCtrl, 0);
  b.wait_status(kStRxIdle, kStRxIdle, 1000, "RX_IDLE");
  b.write(kRegFramerCfg, cfg(64, 8, 2, 4));
  b.write(kRegAwWord0, kAwReset[0]);
  expect_reg(b, kRegFramerCfg, kFramerReset, "FRAMER_CFG back at reset value");
}

// Interrupt causes reachable without traffic

void irq_mask(Bench& b, const Options&) {
  start(b);
  czf::Profile p = small_profile(b, 32, 4, 12);
  b.write_profile(1, p);

  struct Cause {
    const char* name;
    uint32_t bit;
    std::function<void()> raise;
  };
  std::vector<Cause> causes = {
      {"VALIDATION_DONE", kIrqValidationDone, [&] { b.commit_profile(1); }},
      {"TX_SWITCH_DONE", kIrqTxSwitchDone, [&] { b.select(true, 0); }},
      {"RX_SWITCH_DONE", kIrqRxSwitchDone, [&] { b.select(false, 0); }},
  };
  for (const Cause& cause : causes) {
    std::string name = cause.name;
    b.write(kRegIrqEnable, 0);
    b.write(kRegIrqStatus, kIrqAll);
    cause.raise();
    b.run(4);
    uint32_t status = b.read(kRegIrqStatus);
    b.check(status & cause.bit, name + " not set, IRQ_STATUS " + hex(status));
    b.check(b.top()->irq == 0, name + ": irq high with IRQ_ENABLE 0");
    b.write(kRegIrqEnable, kIrqAll & ~cause.bit);
    b.check(b.top()->irq == 0 || (status & ~cause.bit), name + ": irq high with its enable clear");
    b.write(kRegIrqEnable, cause.bit);
    b.run(2);
    b.check(b.top()->irq == 1, name + ": irq low with cause and enable set");
    b.write(kRegIrqStatus, 0);
    b.write(kRegIrqStatus, kIrqAll & ~cause.bit);
    b.check(b.read(kRegIrqStatus) & cause.bit, name + " cleared by a write of 0");
    b.write(kRegIrqStatus, cause.bit);
    b.check((b.read(kRegIrqStatus) & cause.bit) == 0, name + " not cleared by a write of 1");
    b.run(2);
    b.check(b.top()->irq == 0, name + ": irq still high after the clear");
  }
}

// Interrupt cause set in the cycle of its clear

struct IrqPass {
  long first_high = -1;  // cycles from the raising access to the first cycle with irq high
  uint32_t status_after = 0;
  bool irq_after = false;
  ApbResult probe;
};

// Raise a cause with one APB write and watch irq every cycle. A second access
// (a write of 1 to IRQ_STATUS, or a read) is placed so that its access phase
// falls probe_at cycles after the raising access.
IrqPass irq_pass(Bench& b, uint16_t raise_addr, uint32_t raise_data, uint32_t cause, long probe_at, bool probe_write) {
  IrqPass pass;
  b.write(kRegIrqStatus, kIrqAll);
  b.run(2);
  b.require(b.top()->irq == 0, "irq high before the cause was raised");
  ApbResult raised = b.apb(true, raise_addr, raise_data);
  b.require(!raised.error, "raising write to " + hex(raise_addr) + " refused");
  const long access = b.cycle - 1;
  long end = access + 2000;
  bool probing = false;
  bool probed = false;
  while (b.cycle < end && (pass.first_high < 0 || b.cycle < access + pass.first_high + 4 || probing)) {
    if (probe_at > 0 && !probed && b.cycle == access + probe_at - 1) {
      b.apb_start(probe_write, kRegIrqStatus, cause);
      probing = true;
      probed = true;
    }
    b.tick();
    if (probing && !b.apb_busy()) {
      pass.probe = b.apb_finish();
      probing = false;
    }
    if (pass.first_high < 0 && b.top()->irq) pass.first_high = b.cycle - access;
  }
  b.require(pass.first_high > 0, "cause never raised irq");
  b.require(probed || probe_at <= 0, "second access could not be placed " + std::to_string(probe_at) + " cycles after");
  pass.irq_after = b.top()->irq;
  pass.status_after = b.read(kRegIrqStatus);
  return pass;
}

void irq_clear_same_cycle(Bench& b, const Options&) {
  start(b);
  czf::Profile p = small_profile(b, 32, 4, 12);
  b.write_profile(1, p);
  b.require(b.commit_profile(1) == czf::kValid, "profile 1 not valid");

  struct Cause {
    const char* name;
    uint16_t addr;
    uint32_t data;
    uint32_t bit;
  };
  const Cause causes[] = {
      {"VALIDATION_DONE", profile_reg(1, kProfCommit), 1, kIrqValidationDone},
      {"RX_SWITCH_DONE", kRegRxSelect, 1, kIrqRxSwitchDone},
  };
  for (const Cause& cause : causes) {
    std::string name = cause.name;
    b.write(kRegIrqEnable, cause.bit);

    // Every pass of the switch cause reselects the active profile, so all take the same time
    if (cause.bit == kIrqRxSwitchDone) b.select(false, 1);

    // Find the cycle in which the cause is set
    IrqPass plain = irq_pass(b, cause.addr, cause.data, cause.bit, 0, false);
    const long high = plain.first_high;
    std::printf("  %s: irq rises %ld cycles after the raising access\n", cause.name, high);

    // IRQ_STATUS read in the cycle before irq rises is still clear
    IrqPass before = irq_pass(b, cause.addr, cause.data, cause.bit, high - 1, false);
    b.require(before.first_high == high, name + ": cause timing not repeatable");
    b.check(!before.probe.error && !(before.probe.data & cause.bit),
            name + ": IRQ_STATUS already set in the cycle before irq rose: " + hex(before.probe.data));

    // Clear in the cycle of the event: the cause stays set
    IrqPass same = irq_pass(b, cause.addr, cause.data, cause.bit, high - 1, true);
    b.require(same.first_high == high, name + ": cause timing not repeatable with the clear");
    b.check(!same.probe.error, name + ": clear in the event cycle got pslverr");
    b.check(same.irq_after && (same.status_after & cause.bit),
            name + ": clear in the cycle of the event won, IRQ_STATUS " + hex(same.status_after));

    // Clear one cycle later takes the cause away
    IrqPass later = irq_pass(b, cause.addr, cause.data, cause.bit, high, true);
    b.require(later.first_high == high, name + ": cause timing not repeatable with the later clear");
    b.check(!later.irq_after && !(later.status_after & cause.bit),
            name + ": clear one cycle after the event did not clear, IRQ_STATUS " + hex(later.status_after));
    std::printf("  %s: clear in the event cycle leaves it set, one cycle later clears it\n", cause.name);
  }
  b.write(kRegIrqEnable, 0);
}

// Alignment length against k at the enable

void ctrl_align_len(Bench& b, const Options&) {
  start(b);
  auto cfg = [](int len) { return static_cast<uint32_t>(len | (8 << 8) | (2 << 16) | (4 << 20)); };
  czf::Profile tiny = small_profile(b, 16, 4, 8);  // k = 64
  czf::Profile wide = small_profile(b, 16, 4, 9);  // k = 80

  // One below k of the profile both sides will use
  b.write(kRegFramerCfg, cfg(63));
  b.write_profile(1, tiny);
  b.require(b.commit_profile(1) == czf::kValid, "k 64 profile not valid");
  b.write_profile(2, wide);
  b.require(b.commit_profile(2) == czf::kValid, "k 80 profile not valid");
  b.select(true, 1);
  b.select(false, 1);

  // Enables with AW_LEN one below k are accepted
  b.write(kRegCtrl, 1);
  expect_reg(b, kRegCtrl, 1, "CTRL with TX enabled at AW_LEN k-1");
  b.write(kRegCtrl, 3);
  expect_reg(b, kRegCtrl, 3, "CTRL with both enabled at AW_LEN k-1");
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle | kStRxIdle, kStTxIdle | kStRxIdle, 5000, "both sides idle");

  // A length equal to k is refused while either side uses the profile
  b.write_refused(kRegFramerCfg, cfg(64));
  expect_reg(b, kRegFramerCfg, cfg(63), "FRAMER_CFG after a length equal to k");
  b.select(true, 2);
  b.write_refused(kRegFramerCfg, cfg(64));
  expect_reg(b, kRegFramerCfg, cfg(63), "FRAMER_CFG with the k 64 profile on the receive side only");
  b.select(false, 2);
  b.write_refused(kRegFramerCfg, cfg(80));
  b.write(kRegFramerCfg, cfg(79));

  // Selecting the shorter profile back is refused on both sides
  for (uint16_t reg : {kRegTxSelect, kRegRxSelect}) {
    ApbResult result = b.apb(true, reg, 1);
    b.check(result.error, "select of a profile with k below AW_LEN accepted at " + hex(reg));
    expect_reg(b, kRegSelectStatus, 2, "SELECT_STATUS after ALIGN_TOO_LONG");
    expect_reg(b, reg, 2, "select register after a refused select");
  }

  // Enable at the new length. The CTRL refusal for a length not below k cannot be reached from
  // the registers, because the refusals above keep AW_LEN below k of every profile in use.
  b.write(kRegCtrl, 3);
  expect_reg(b, kRegCtrl, 3, "CTRL with both enabled at AW_LEN 79 and k 80");
  b.write(kRegCtrl, 0);
  b.wait_status(kStTxIdle | kStRxIdle, kStTxIdle | kStRxIdle, 5000, "both sides idle");
}

}  // namespace

const std::vector<TestCase>& register_tests() {
  static const std::vector<TestCase> tests = {
      {"reg_reset_values", reset_values, true, 60000},
      {"reg_access_rules", access_rules, true, 20000},
      {"reg_profile_window", profile_window, true, 40000},
      {"reg_validation_codes", validation_codes, true, 200000},
      {"reg_profile_refusals", profile_refusals, true, 40000},
      {"reg_select_rules", select_rules, true, 80000},
      {"reg_framer_cfg", framer_cfg, true, 20000},
      {"reg_irq_mask", irq_mask, true, 40000},
      {"reg_irq_clear_same_cycle", irq_clear_same_cycle, true, 60000},
      {"reg_ctrl_align_len", ctrl_align_len, true, 40000},
  };
  return tests;
}

}  // namespace top_tb
