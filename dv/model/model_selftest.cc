// Reference model self-checks

#include <algorithm>
#include <cstdio>
#include <functional>
#include <numeric>
#include <stdexcept>
#include <string>

#include "czf_model.h"

using namespace czf;

namespace {

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& detail = "") {
  if (ok) {
    passed++;
    std::printf("PASS %s%s%s%s\n", name.c_str(), detail.empty() ? "" : " (", detail.c_str(), detail.empty() ? "" : ")");
  } else {
    failed++;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  }
  std::fflush(stdout);
}

// Run a case, counting an exception as a failure
void run(const std::string& name, const std::function<bool(std::string&)>& body) {
  std::string detail;
  bool ok = false;
  try {
    ok = body(detail);
  } catch (const std::exception& error) {
    detail = std::string("exception: ") + error.what();
  }
  report(name, ok, detail);
}

Bits random_bits(int count, Rng& rng) {
  Bits bits(count);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
  return bits;
}

int below(Rng& rng, int limit) { return static_cast<int>(rng.next() % static_cast<uint64_t>(limit)); }

// Random valid profile with the dual-diagonal parity part
struct ProfileShape {
  int z;
  int mb;
  int nb;
  int forced_shift = -1;        // placed on one systematic entry when set
  int full_row_weight = 0;      // row 0 filled to this weight when set
};

Profile random_profile(const ProfileShape& shape, Rng& rng) {
  Profile p;
  p.z = shape.z;
  p.mb = shape.mb;
  p.nb = shape.nb;
  p.iter_limit = 1 + below(rng, 16);
  p.offset = below(rng, 4);
  int kb = p.kb();
  std::vector<std::vector<Entry>> rows(p.mb);

  // Parity part
  int x = 1 + below(rng, p.mb - 2);
  int a = shape.forced_shift >= 0 ? shape.forced_shift : below(rng, p.z);
  rows[0].push_back({kb, a});
  rows[x].push_back({kb, 0});
  rows[p.mb - 1].push_back({kb, a});
  for (int j = 0; j <= p.mb - 2; j++) {
    rows[j].push_back({kb + 1 + j, 0});
    rows[j + 1].push_back({kb + 1 + j, 0});
  }

  // Row 0 filled first when a full row is asked for
  std::vector<int> columns(kb);
  std::iota(columns.begin(), columns.end(), 0);
  std::vector<std::vector<bool>> used(p.mb, std::vector<bool>(kb, false));
  if (shape.full_row_weight > 0) {
    for (int j = 0; j < kb && static_cast<int>(rows[0].size()) < shape.full_row_weight; j++) {
      rows[0].push_back({j, below(rng, p.z)});
      used[0][j] = true;
    }
  }

  // Systematic columns, every one placed once before any gets more
  auto place = [&](int j) {
    for (int tries = 0; tries < 400; tries++) {
      int row = below(rng, p.mb);
      if (used[row][j] || rows[row].size() >= 32) continue;
      if (shape.full_row_weight > 0 && row == 0) continue;
      rows[row].push_back({j, below(rng, p.z)});
      used[row][j] = true;
      return;
    }
  };
  for (int j : columns) {
    bool present = false;
    for (int row = 0; row < p.mb; row++) present = present || used[row][j];
    if (!present) place(j);
  }
  for (int j : columns) {
    int extra = below(rng, std::min(p.mb, 8));
    for (int i = 0; i < extra; i++) place(j);
  }
  if (shape.forced_shift >= 0) {
    for (auto& entry : rows[p.mb - 1]) {
      if (entry.column < kb) {
        entry.shift = shape.forced_shift;
        break;
      }
    }
  }

  // List order and processing order
  for (int row = 0; row < p.mb; row++) {
    for (int e = static_cast<int>(rows[row].size()) - 1; e > 0; e--) std::swap(rows[row][e], rows[row][below(rng, e + 1)]);
    p.weight[row] = static_cast<int>(rows[row].size());
    for (int e = 0; e < p.weight[row]; e++) p.entry[row][e] = rows[row][e];
  }
  std::vector<int> order(p.mb);
  std::iota(order.begin(), order.end(), 0);
  for (int i = p.mb - 1; i > 0; i--) std::swap(order[i], order[below(rng, i + 1)]);
  for (int i = 0; i < p.mb; i++) p.order[i] = order[i];
  return p;
}

std::vector<Profile> test_profiles() {
  Rng rng(seed_of("seed_random_profiles"));
  std::vector<ProfileShape> shapes = {
      {17, 4, 10, 16, 0}, {17, 5, 12, 16, 0}, {16, 4, 8, -1, 0},   {64, 6, 24, -1, 0},  {100, 8, 30, -1, 0},
      {256, 4, 64, -1, 32}, {33, 16, 32, -1, 0}, {255, 16, 64, 254, 0}, {128, 10, 40, -1, 0}, {23, 7, 20, 22, 0},
  };
  std::vector<Profile> profiles;
  for (const auto& shape : shapes) profiles.push_back(random_profile(shape, rng));
  return profiles;
}

std::string describe(const Profile& p) {
  return "Z " + std::to_string(p.z) + " mb " + std::to_string(p.mb) + " nb " + std::to_string(p.nb);
}

// Straightforward decoder written from the decoder rules, with leave-one-out minima
DecodeResult plain_decode(const Profile& p, const Llrs& llr) {
  int z = p.z;
  int n = p.n();
  std::vector<int> app(n);
  for (int v = 0; v < n; v++) app[v] = std::max(llr[v], -15);
  std::vector<std::vector<std::vector<int>>> message(p.mb);
  for (int row = 0; row < p.mb; row++) message[row].assign(p.weight[row], std::vector<int>(z, 0));
  std::vector<bool> valid(p.mb, false);
  DecodeResult result;
  bool stop = false;
  for (int iteration = 1; iteration <= p.iter_limit && !stop; iteration++) {
    result.iterations = iteration;
    for (int position = 0; position < p.mb && !stop; position++) {
      int row = p.order[position];
      int w = p.weight[row];
      std::vector<std::vector<int>> q(w, std::vector<int>(z)), fresh(w, std::vector<int>(z));
      bool clean = true;
      for (int r = 0; r < z; r++) {
        int hard_count = 0;
        for (int e = 0; e < w; e++) {
          int v = p.entry[row][e].column * z + (r + p.entry[row][e].shift) % z;
          q[e][r] = app[v] - message[row][e][r];
          hard_count += app[v] < 0;
        }
        if (hard_count % 2) clean = false;
        for (int e = 0; e < w; e++) {
          int smallest = 31;
          int negatives = 0;
          for (int other = 0; other < w; other++) {
            if (other == e) continue;
            smallest = std::min(smallest, std::abs(q[other][r]));
            negatives += q[other][r] < 0;
          }
          int magnitude = std::max(smallest - p.offset, 0);
          fresh[e][r] = negatives % 2 ? -magnitude : magnitude;
        }
      }
      valid[position] = clean;
      if (std::all_of(valid.begin(), valid.end(), [](bool flag) { return flag; })) {
        result.stop_position = position;
        stop = true;
        break;
      }
      std::vector<int> changed_columns;
      for (int e = 0; e < w; e++) {
        bool changed = false;
        for (int r = 0; r < z; r++) {
          int v = p.entry[row][e].column * z + (r + p.entry[row][e].shift) % z;
          int updated = std::clamp(q[e][r] + fresh[e][r], -127, 127);
          changed |= (updated < 0) != (app[v] < 0);
          app[v] = updated;
          message[row][e][r] = fresh[e][r];
        }
        if (changed) changed_columns.push_back(p.entry[row][e].column);
      }
      for (int column : changed_columns) {
        for (int other = 0; other < p.mb; other++) {
          int other_row = p.order[other];
          for (int e = 0; e < p.weight[other_row]; e++) {
            if (p.entry[other_row][e].column == column) valid[other] = false;
          }
        }
      }
    }
  }
  result.hard.resize(n);
  result.app = app;
  for (int v = 0; v < n; v++) {
    result.hard[v] = app[v] < 0;
    result.corrected += result.hard[v] != (llr[v] < 0);
  }
  result.uncorrectable = !syndrome_ok(p, result.hard);
  return result;
}

bool same_result(const DecodeResult& a, const DecodeResult& b, std::string& detail) {
  if (a.hard != b.hard) detail += "hard decisions differ; ";
  if (a.iterations != b.iterations) {
    detail += "iterations " + std::to_string(a.iterations) + " vs " + std::to_string(b.iterations) + "; ";
  }
  if (a.uncorrectable != b.uncorrectable) detail += "uncorrectable differs; ";
  if (a.corrected != b.corrected) detail += "corrected differs; ";
  if (a.stop_position != b.stop_position) detail += "stop position differs; ";
  if (a.app != b.app) detail += "APP values differ; ";
  return detail.empty();
}

Llrs noiseless(const Bits& codeword, int magnitude) {
  Llrs llr(codeword.size());
  for (size_t i = 0; i < codeword.size(); i++) llr[i] = codeword[i] ? -magnitude : magnitude;
  return llr;
}

// Line LLRs of a bit stream, magnitude 8
Llrs line_llrs(const Bits& bits) { return noiseless(bits, 8); }

void push_all(RxFramer& framer, const Llrs& line) {
  Llrs beat(256, 0);
  for (size_t start = 0; start < line.size(); start += 256) {
    for (size_t i = 0; i < 256; i++) beat[i] = start + i < line.size() ? line[start + i] : 0;
    framer.push_beat(beat);
  }
}

// Lead-in bits followed by whole superframes, returning each superframe's start
struct Stream {
  Bits bits;
  std::vector<long> starts;
  std::vector<Bits> superframes;
};

Stream make_stream(const Profile& profile, const FramerSettings& settings, long lead_in, int count, Rng& rng) {
  Stream stream;
  stream.bits = random_bits(static_cast<int>(lead_in), rng);
  int payload_bits = 8 * profile.k() - settings.aw_len;
  for (int i = 0; i < count; i++) {
    stream.starts.push_back(static_cast<long>(stream.bits.size()));
    Bits superframe = tx_superframe(profile, settings, random_bits(payload_bits, rng));
    stream.bits.insert(stream.bits.end(), superframe.begin(), superframe.end());
    stream.superframes.push_back(std::move(superframe));
  }
  return stream;
}

// Delivered superframes against the transmitted ones
bool check_delivery(RxFramer& framer, const Stream& stream, const FramerSettings& settings,
                    const std::vector<int>& expected_indices, std::string& detail) {
  auto& delivered = framer.delivered();
  if (delivered.size() != expected_indices.size()) {
    detail = "delivered " + std::to_string(delivered.size()) + " superframes, expected " +
             std::to_string(expected_indices.size());
    return false;
  }
  for (size_t i = 0; i < delivered.size(); i++) {
    int index = expected_indices[i];
    const RxSuperframe& superframe = delivered[i];
    const Bits& sent = stream.superframes[index];
    if (superframe.first_beat != stream.starts[index] / 256) {
      detail = "superframe " + std::to_string(index) + " first beat " + std::to_string(superframe.first_beat);
      return false;
    }
    if (superframe.llr.size() != sent.size()) {
      detail = "superframe length";
      return false;
    }
    for (size_t b = 0; b < sent.size(); b++) {
      int value = superframe.llr[b];
      bool pinned = static_cast<int>(b) < settings.aw_len;
      if ((value < 0) != (sent[b] != 0) || value < -15 || (pinned && std::abs(value) != 15)) {
        detail = "superframe " + std::to_string(index) + " bit " + std::to_string(b);
        return false;
      }
    }
  }
  return true;
}

std::vector<int> range(int first, int last) {
  std::vector<int> values;
  for (int i = first; i <= last; i++) values.push_back(i);
  return values;
}

}  // namespace

int main() {
  Profile code;
  try {
    code = default_profile();
  } catch (const std::exception& error) {
    report("default code available", false, error.what());
    std::printf("model: %d passed, %d failed\n", passed, failed);
    return 1;
  }
  std::vector<Profile> profiles = test_profiles();
  FramerSettings settings = default_framer_settings();

  // Validator
  run("validate default code", [&](std::string& detail) {
    int status = validate(code);
    detail = "status " + std::to_string(status);
    return status == kValid && code.z == 256 && code.mb == 8 && code.nb == 40;
  });
  for (size_t i = 0; i < profiles.size(); i++) {
    run("validate random profile " + std::to_string(i) + " (" + describe(profiles[i]) + ")", [&](std::string& detail) {
      int status = validate(profiles[i]);
      detail = "status " + std::to_string(status);
      return status == kValid;
    });
  }
  run("validate ignores unused fields", [&](std::string& detail) {
    Profile p = code;
    for (int row = 0; row < 16; row++) {
      for (int e = (row < p.mb ? p.weight[row] : 0); e < 32; e++) p.entry[row][e] = Entry{63, 511};
    }
    for (int row = p.mb; row < 16; row++) p.weight[row] = 63;
    for (int position = p.mb; position < 16; position++) p.order[position] = 15;
    detail = "status " + std::to_string(validate(p));
    return validate(p) == kValid;
  });

  // One crafted fault per status code, then combined faults
  auto column_rows = [&](const Profile& p, int column) {
    std::vector<std::pair<int, int>> places;
    for (int row = 0; row < p.mb; row++) {
      for (int e = 0; e < p.weight[row]; e++) {
        if (p.entry[row][e].column == column) places.push_back({row, e});
      }
    }
    return places;
  };
  auto remove_entry = [](Profile& p, int row, int e) {
    for (int i = e; i + 1 < p.weight[row]; i++) p.entry[row][i] = p.entry[row][i + 1];
    p.weight[row]--;
  };
  struct Fault {
    std::string name;
    int expected;
    std::function<void(Profile&)> apply;
    const Profile* base = nullptr;
  };
  std::vector<Fault> faults = {
      {"Z 15", kBadZ, [](Profile& p) { p.z = 15; }},
      {"Z 257", kBadZ, [](Profile& p) { p.z = 257; }},
      {"mb 3", kBadMb, [](Profile& p) { p.mb = 3; }},
      {"mb 17", kBadMb, [](Profile& p) { p.mb = 17; }},
      {"nb 65", kBadNb, [](Profile& p) { p.nb = 65; }},
      {"nb below 2 mb", kBadNb, [](Profile& p) { p.nb = 2 * p.mb - 1; }},
      {"iteration limit 0", kBadIter, [](Profile& p) { p.iter_limit = 0; }},
      {"iteration limit 17", kBadIter, [](Profile& p) { p.iter_limit = 17; }},
      {"order repeats a row", kBadOrder, [](Profile& p) { p.order[3] = p.order[5]; }},
      {"order names row mb", kBadOrder, [](Profile& p) { p.order[0] = p.mb; }},
      {"row weight 0", kBadRowWeight, [](Profile& p) { p.weight[2] = 0; }},
      {"row weight 33", kBadRowWeight, [](Profile& p) { p.weight[p.mb - 1] = 33; }},
      {"shift of Z", kBadShift, [](Profile& p) { p.entry[4][1].shift = p.z; }},
      {"column of nb", kBadColumn, [](Profile& p) { p.entry[6][0].column = p.nb; }},
      {"column twice in a row", kDupColumn, [](Profile& p) { p.entry[1][2].column = p.entry[1][0].column; }},
      {"column in no row", kBadColWeight,
       [&](Profile& p) {
         for (auto place = column_rows(p, 0); !place.empty(); place = column_rows(p, 0)) {
           remove_entry(p, place.front().first, place.front().second);
         }
       }},
      {"column in nine rows", kBadColWeight,
       [&](Profile& p) {
         for (int row = 0; row < p.mb; row++) {
           if (column_rows(p, 0).size() > 8) break;
           bool present = false;
           for (int e = 0; e < p.weight[row]; e++) present |= p.entry[row][e].column == 0;
           if (!present) p.entry[row][p.weight[row]++] = Entry{0, 1};
         }
       },
       &profiles[6]},
      {"nonzero shift at row x", kBadParity,
       [&](Profile& p) {
         for (auto [row, e] : column_rows(p, p.kb())) {
           if (row != 0 && row != p.mb - 1) p.entry[row][e].shift = 1;
         }
       }},
      {"unequal shifts at rows 0 and mb-1", kBadParity,
       [&](Profile& p) {
         for (auto [row, e] : column_rows(p, p.kb())) {
           if (row == p.mb - 1) p.entry[row][e].shift = (p.entry[row][e].shift + 1) % p.z;
         }
       }},
      {"dual diagonal off by a row", kBadParity,
       [&](Profile& p) {
         auto places = column_rows(p, p.kb() + 2);
         int row = places.back().first;
         int e = places.back().second;
         int target = row + 1 < p.mb ? row + 1 : 0;
         remove_entry(p, row, e);
         p.entry[target][p.weight[target]++] = Entry{p.kb() + 2, 0};
       }},
      {"identity shift in the diagonal is 1", kBadParity,
       [&](Profile& p) {
         auto places = column_rows(p, p.kb() + 1);
         p.entry[places.front().first][places.front().second].shift = 1;
       }},
      {"column kb in four rows", kBadParity,
       [&](Profile& p) {
         for (int row = 1; row < p.mb - 1; row++) {
           bool present = false;
           for (int e = 0; e < p.weight[row]; e++) present |= p.entry[row][e].column == p.kb();
           if (!present) {
             p.entry[row][p.weight[row]++] = Entry{p.kb(), 0};
             break;
           }
         }
       }},
      {"lowest code: iteration and order", kBadIter,
       [](Profile& p) {
         p.iter_limit = 0;
         p.order[1] = p.order[0];
       }},
      {"lowest code: shift and column", kBadShift,
       [](Profile& p) {
         p.entry[7][3].shift = 300;
         p.entry[0][0].column = 50;
       }},
      {"lowest code: duplicate and parity", kDupColumn,
       [&](Profile& p) {
         p.entry[2][1].column = p.entry[2][0].column;
         for (auto [row, e] : column_rows(p, p.kb())) {
           if (row != 0 && row != p.mb - 1) p.entry[row][e].shift = 5;
         }
       }},
      {"lowest code: Z and parity", kBadZ,
       [&](Profile& p) {
         p.z = 300;
         p.entry[0][0].shift = 299;
       }},
  };
  for (const auto& fault : faults) {
    run("validate rejects " + fault.name, [&](std::string& detail) {
      Profile p = fault.base ? *fault.base : code;
      fault.apply(p);
      int status = validate(p);
      detail = "status " + std::to_string(status) + ", expected " + std::to_string(fault.expected);
      return status == fault.expected;
    });
  }

  // Encoder
  Rng rng(seed_of("seed_model_selftest"));
  run("encode default code, 20 codewords", [&](std::string& detail) {
    for (int i = 0; i < 20; i++) {
      Bits info = random_bits(code.k(), rng);
      Bits codeword = encode(code, info);
      if (!std::equal(info.begin(), info.end(), codeword.begin())) {
        detail = "information bits moved";
        return false;
      }
      if (!syndrome_ok(code, codeword)) {
        detail = "nonzero syndrome at codeword " + std::to_string(i);
        return false;
      }
      codeword[rng.next() % codeword.size()] ^= 1;
      if (syndrome_ok(code, codeword)) {
        detail = "syndrome missed a flipped bit";
        return false;
      }
    }
    return true;
  });
  for (size_t i = 0; i < profiles.size(); i++) {
    run("encode random profile " + std::to_string(i) + " (" + describe(profiles[i]) + ")", [&](std::string& detail) {
      const Profile& p = profiles[i];
      for (int c = 0; c < 8; c++) {
        Bits info = random_bits(p.k(), rng);
        Bits codeword = encode(p, info);
        if (!std::equal(info.begin(), info.end(), codeword.begin()) || !syndrome_ok(p, codeword)) {
          detail = "codeword " + std::to_string(c) + " fails";
          return false;
        }
      }
      return true;
    });
  }
  run("random profiles cover Z 17 with shift 16 and row weight 32", [&](std::string& detail) {
    bool z17 = false, full_row = false;
    for (const auto& p : profiles) {
      for (int row = 0; row < p.mb; row++) {
        full_row |= p.weight[row] == 32;
        for (int e = 0; e < p.weight[row]; e++) z17 |= p.z == 17 && p.entry[row][e].shift == 16;
      }
    }
    detail = std::string(z17 ? "" : "no Z 17 shift 16 ") + (full_row ? "" : "no row weight 32");
    return z17 && full_row;
  });

  // Decoder, directed
  run("decode noiseless default codeword in one iteration", [&](std::string& detail) {
    Bits codeword = encode(code, random_bits(code.k(), rng));
    DecodeResult result = decode(code, noiseless(codeword, 15));
    detail = "iterations " + std::to_string(result.iterations) + " stop position " +
             std::to_string(result.stop_position);
    return result.hard == codeword && result.iterations == 1 && !result.uncorrectable && result.corrected == 0 &&
           result.stop_position == code.mb - 1;
  });
  for (size_t i = 0; i < profiles.size(); i++) {
    run("decode noiseless codeword, random profile " + std::to_string(i), [&](std::string& detail) {
      const Profile& p = profiles[i];
      Bits codeword = encode(p, random_bits(p.k(), rng));
      DecodeResult result = decode(p, noiseless(codeword, 1 + below(rng, 15)));
      detail = "iterations " + std::to_string(result.iterations);
      return result.hard == codeword && result.iterations == 1 && !result.uncorrectable && result.corrected == 0;
    });
  }
  run("decode corrects 12 sign errors", [&](std::string& detail) {
    Bits codeword = encode(code, random_bits(code.k(), rng));
    Llrs llr = noiseless(codeword, 6);
    for (int i = 0; i < 12; i++) {
      int v = below(rng, code.n());
      while (llr[v] != (codeword[v] ? -6 : 6)) v = below(rng, code.n());
      llr[v] = -llr[v];
    }
    DecodeResult result = decode(code, llr);
    detail = "iterations " + std::to_string(result.iterations) + " corrected " + std::to_string(result.corrected);
    return result.hard == codeword && !result.uncorrectable && result.corrected == 12;
  });
  run("decode all-zero LLRs", [&](std::string& detail) {
    DecodeResult result = decode(code, Llrs(code.n(), 0));
    detail = "iterations " + std::to_string(result.iterations);
    return result.iterations == 1 && !result.uncorrectable && result.corrected == 0 &&
           std::all_of(result.hard.begin(), result.hard.end(), [](uint8_t bit) { return bit == 0; });
  });
  run("decode takes -16 as -15", [&](std::string& detail) {
    Bits codeword = encode(code, random_bits(code.k(), rng));
    Llrs llr = noiseless(codeword, 15);
    Llrs clamped = llr;
    for (auto& value : llr) {
      if (value == -15) value = -16;
    }
    return same_result(decode(code, llr), decode(code, clamped), detail);
  });
  run("decode marks a hopeless codeword uncorrectable", [&](std::string& detail) {
    Llrs llr(code.n());
    for (auto& value : llr) value = below(rng, 31) - 15;
    DecodeResult result = decode(code, llr);
    detail = "iterations " + std::to_string(result.iterations);
    return result.uncorrectable && result.iterations == code.iter_limit && result.stop_position == -1 &&
           !syndrome_ok(code, result.hard);
  });

  // Decoder against the plain decoder
  struct Trial {
    std::string name;
    const Profile* profile;
    double ebn0_db;
    int offset;
    int iter_limit;
    int count;
  };
  std::vector<Trial> trials = {
      {"default code, offset 1, limit 8", &code, 0.0, 1, 8, 6},
      {"default code near the waterfall", &code, -1.0, 1, 8, 40},
      {"default code, offset 0, limit 16", &code, 0.0, 0, 16, 6},
      {"default code, offset 2, limit 8", &code, 0.0, 2, 8, 6},
      {"default code, offset 3, limit 3", &code, 0.0, 3, 3, 4},
  };
  for (size_t i = 0; i < profiles.size(); i++) {
    trials.push_back({"random profile " + std::to_string(i), &profiles[i], 0.0, profiles[i].offset,
                      profiles[i].iter_limit, 60});
  }
  for (const auto& trial : trials) {
    run("decode matches plain decoder, " + trial.name, [&](std::string& detail) {
      Profile p = *trial.profile;
      p.offset = trial.offset;
      p.iter_limit = trial.iter_limit;
      Channel channel;
      channel.ebn0_db = trial.ebn0_db;
      channel.rate = static_cast<double>(p.k()) / p.n();
      int early = 0;
      for (int c = 0; c < trial.count; c++) {
        // Sweep 2 to 6 dB when no point is given, so stops and failures both occur
        if (trial.ebn0_db == 0.0) channel.ebn0_db = 2.0 + 4.0 * c / (trial.count - 1);
        if (trial.ebn0_db < 0.0) channel.ebn0_db = 3.0 + 1.0 * c / (trial.count - 1);
        Bits codeword = encode(p, random_bits(p.k(), rng));
        Llrs llr = quantize(awgn_llr(codeword, channel, rng), 2.0);
        DecodeResult fast = decode(p, llr);
        DecodeResult plain = plain_decode(p, llr);
        early += fast.stop_position >= 0;
        if (!same_result(fast, plain, detail)) {
          detail = "codeword " + std::to_string(c) + ": " + detail;
          return false;
        }
      }
      detail = std::to_string(early) + " of " + std::to_string(trial.count) + " stopped early";
      return true;
    });
  }

  // Float decoder
  run("float decoder on noiseless and noisy default codewords", [&](std::string& detail) {
    Bits codeword = encode(code, random_bits(code.k(), rng));
    std::vector<double> clean(codeword.size());
    for (size_t i = 0; i < codeword.size(); i++) clean[i] = codeword[i] ? -8.0 : 8.0;
    FloatResult first = decode_float(code, clean, 8);
    Channel channel;
    channel.ebn0_db = 4.0;
    FloatResult second = decode_float(code, awgn_llr(codeword, channel, rng), 8);
    detail = "iterations " + std::to_string(first.iterations) + ", " + std::to_string(second.iterations);
    return first.converged && first.iterations == 1 && first.hard == codeword && second.converged &&
           second.hard == codeword;
  });

  // Line models
  run("Rng is repeatable and quantize saturates", [&](std::string& detail) {
    Rng a(seed_of("seed_line_check")), b(seed_of("seed_line_check"));
    for (int i = 0; i < 100; i++) {
      if (a.next() != b.next()) return false;
    }
    Llrs q = quantize({-40.0, -15.6, -15.4, -0.4, 0.6, 14.4, 99.0}, 1.0);
    detail = "quantized";
    for (int v : q) detail += " " + std::to_string(v);
    return q == Llrs{-16, -16, -15, 0, 1, 14, 15};
  });
  run("sign errors flip about p of the signs", [&](std::string& detail) {
    Llrs llr(100000, 7);
    llr[0] = 0;
    llr[1] = -16;
    Rng flips(seed_of("seed_sign_errors"));
    inject_sign_errors(llr, 0.02, flips);
    long negative = std::count_if(llr.begin(), llr.end(), [](int v) { return v < 0; });
    detail = std::to_string(negative) + " flipped";
    return negative > 1800 && negative < 2200 &&
           std::all_of(llr.begin(), llr.end(), [](int v) { return v >= -16 && v <= 15; });
  });
  run("accuracy channel codewords are repeatable and decode", [&](std::string& detail) {
    std::vector<Bits> info_a, info_b;
    auto a = accuracy_channel_codewords(3, 4.5, seed_of("seed_awgn_4p5db"), &info_a);
    auto b = accuracy_channel_codewords(3, 4.5, seed_of("seed_awgn_4p5db"), &info_b);
    if (a != b || info_a != info_b) {
      detail = "not repeatable";
      return false;
    }
    for (int i = 0; i < 3; i++) {
      DecodeResult result = decode(code, a[i]);
      if (result.uncorrectable || payload_of(code, 0, 1, result.hard) != info_a[i]) {
        detail = "codeword " + std::to_string(i) + " not decoded";
        return false;
      }
    }
    return true;
  });

  // Transmit superframe
  run("tx superframe holds the word and the payload", [&](std::string& detail) {
    int payload_bits = 8 * code.k() - settings.aw_len;
    Bits payload = random_bits(payload_bits, rng);
    Bits line = tx_superframe(code, settings, payload);
    if (static_cast<int>(line.size()) != 8 * code.n()) {
      detail = "length";
      return false;
    }
    Bits collected;
    for (int index = 0; index < 8; index++) {
      Bits codeword(line.begin() + index * code.n(), line.begin() + (index + 1) * code.n());
      if (!syndrome_ok(code, codeword)) {
        detail = "codeword " + std::to_string(index) + " syndrome";
        return false;
      }
      Bits part = payload_of(code, settings.aw_len, index, codeword);
      collected.insert(collected.end(), part.begin(), part.end());
    }
    bool word = std::equal(settings.aw.begin(), settings.aw.begin() + settings.aw_len, line.begin());
    detail = word ? "payload differs" : "alignment word differs";
    return word && collected == payload;
  });
  run("alignment word after reset", [&](std::string& detail) {
    uint64_t low = 0;
    for (int i = 0; i < 64; i++) low |= static_cast<uint64_t>(settings.aw[i]) << i;
    uint64_t high = 0;
    for (int i = 0; i < 64; i++) high |= static_cast<uint64_t>(settings.aw[64 + i]) << i;
    detail = "word";
    return low == 0xC3A569F01E2DB478ull && high == 0x5A0F3C96E1D24B87ull && settings.aw_len == 64 &&
           settings.tolerance == 8 && settings.presync == 2 && settings.loss == 4;
  });

  // Receive framer, noiseless, at several lead-in offsets
  for (long lead_in : {0l, 1l, 200l, 255l, 256l, 5000l, 40000l, 81919l}) {
    run("framer locks from lead-in " + std::to_string(lead_in), [&](std::string& detail) {
      Stream stream = make_stream(code, settings, lead_in, 7, rng);
      RxFramer framer(code, settings);
      push_all(framer, line_llrs(stream.bits));
      bool locked = framer.state() == RxFramer::kLock && framer.lock_count() == 1 && framer.loss_count() == 0;
      long lock_bits = stream.starts[2] + settings.aw_len;
      bool in_time = lock_bits <= lead_in + 4l * 8 * code.n();
      if (!locked || !in_time) {
        detail = "state " + std::to_string(framer.state());
        return false;
      }
      return check_delivery(framer, stream, settings, range(2, 6), detail);
    });
  }
  for (size_t i : {0ul, 1ul, 3ul, 9ul}) {
    run("framer locks on random profile " + std::to_string(i), [&](std::string& detail) {
      const Profile& p = profiles[i];
      FramerSettings local = settings;
      local.aw_len = std::min(100, p.k() - 1);
      local.presync = 3;
      Stream stream = make_stream(p, local, 977, 12, rng);
      RxFramer framer(p, local);
      push_all(framer, line_llrs(stream.bits));
      return check_delivery(framer, stream, local, range(3, 11), detail);
    });
  }

  // Receive framer, directed cases
  auto corrupt = [&](Llrs& line, long start, int errors, const FramerSettings& local) {
    for (int i = 0; i < errors && i < local.aw_len; i++) line[start + i] = -line[start + i];
  };
  run("framer match at exactly the tolerance", [&](std::string& detail) {
    Stream stream = make_stream(code, settings, 3000, 6, rng);
    Llrs line = line_llrs(stream.bits);
    corrupt(line, stream.starts[0], settings.tolerance + 1, settings);
    corrupt(line, stream.starts[1], settings.tolerance, settings);
    RxFramer framer(code, settings);
    push_all(framer, line);
    if (!check_delivery(framer, stream, settings, range(3, 5), detail)) return false;
    detail = "aw errors " + std::to_string(framer.delivered().front().aw_errors);
    return framer.delivered().front().aw_errors == 0;
  });
  run("framer presync miss resumes in the next beat", [&](std::string& detail) {
    Stream stream = make_stream(code, settings, 700, 8, rng);
    Llrs line = line_llrs(stream.bits);
    corrupt(line, stream.starts[1], 64, settings);
    RxFramer framer(code, settings);
    push_all(framer, line);
    detail = "locks " + std::to_string(framer.lock_count());
    return framer.lock_count() == 1 && check_delivery(framer, stream, settings, range(4, 7), detail);
  });
  for (int remainder : {50, 150}) {
    run("framer tries the lowest start first, lead-in remainder " + std::to_string(remainder),
        [&](std::string& detail) {
          long lead_in = 2048 + remainder;
          Stream stream = make_stream(code, settings, lead_in, 8, rng);
          Llrs line = line_llrs(stream.bits);

          // Plant a near copy of the word 100 bits early, which presync then rejects
          long early = lead_in - 100;
          for (int i = 0; i < settings.aw_len; i++) line[early + i] = settings.aw[i] ? -8 : 8;
          corrupt(line, early + 10, 3, settings);
          long miss = early + 8l * code.n();
          long resume = (miss / 256 + 1) * 256;
          int hunt_index = 0;
          while (stream.starts[hunt_index] < resume) hunt_index++;
          int lock_index = hunt_index + settings.presync;
          RxFramer framer(code, settings);
          push_all(framer, line);
          detail = "hunt resumes at superframe " + std::to_string(hunt_index);
          return framer.lock_count() == 1 && check_delivery(framer, stream, settings, range(lock_index, 7), detail);
        });
  }
  run("framer loss of lock and relock", [&](std::string& detail) {
    Stream stream = make_stream(code, settings, 12345, 14, rng);
    Llrs line = line_llrs(stream.bits);
    for (int index = 4; index <= 7; index++) corrupt(line, stream.starts[index], 64, settings);
    line[stream.starts[3] + 500] = stream.superframes[3][500] ? -16 : 15;
    line[stream.starts[3] + 20] = -16;
    RxFramer framer(code, settings);
    push_all(framer, line);
    std::vector<int> expected = {2, 3, 4, 5, 6, 10, 11, 12, 13};
    if (framer.lock_count() != 2 || framer.loss_count() != 1) {
      detail = "locks " + std::to_string(framer.lock_count()) + " losses " + std::to_string(framer.loss_count());
      return false;
    }
    if (!check_delivery(framer, stream, settings, expected, detail)) return false;
    auto& delivered = framer.delivered();
    bool errors_ok = delivered[0].aw_errors == 0 && delivered[2].aw_errors == 64 && delivered[4].aw_errors == 64;
    bool clamp_ok = delivered[1].llr[500] == -15;
    bool pin_ok = delivered[1].llr[20] == (settings.aw[20] ? -15 : 15);
    detail = "aw errors, clamp or pin";
    return errors_ok && clamp_ok && pin_ok;
  });
  run("framer keeps lock through misses that a match separates", [&](std::string& detail) {
    Stream stream = make_stream(code, settings, 999, 13, rng);
    Llrs line = line_llrs(stream.bits);
    for (int index : {3, 4, 5, 7, 8, 9, 11}) corrupt(line, stream.starts[index], 64, settings);
    RxFramer framer(code, settings);
    push_all(framer, line);
    detail = "locks " + std::to_string(framer.lock_count()) + " losses " + std::to_string(framer.loss_count());
    return framer.lock_count() == 1 && framer.loss_count() == 0 &&
           check_delivery(framer, stream, settings, range(2, 12), detail);
  });
  run("framer switches profile at a boundary in lock", [&](std::string& detail) {
    const Profile& next_profile = profiles[9];
    Stream stream = make_stream(code, settings, 4321, 5, rng);
    Stream tail = make_stream(next_profile, settings, 0, 6, rng);
    long switch_at = static_cast<long>(stream.bits.size());
    for (size_t i = 0; i < tail.superframes.size(); i++) {
      stream.starts.push_back(switch_at + tail.starts[i]);
      stream.superframes.push_back(tail.superframes[i]);
    }
    stream.bits.insert(stream.bits.end(), tail.bits.begin(), tail.bits.end());
    Llrs line = line_llrs(stream.bits);

    // Switch before the beat that completes the first word of the new profile
    long first_beats = (switch_at + settings.aw_len - 1) / 256;
    RxFramer framer(code, settings);
    push_all(framer, Llrs(line.begin(), line.begin() + first_beats * 256));
    framer.switch_profile(next_profile);
    push_all(framer, Llrs(line.begin() + first_beats * 256, line.end()));
    detail = "locks " + std::to_string(framer.lock_count()) + " losses " + std::to_string(framer.loss_count());
    return framer.lock_count() == 1 && framer.loss_count() == 0 &&
           check_delivery(framer, stream, settings, range(2, 10), detail);
  });
  run("framer under sign errors 2e-2, 40 superframes", [&](std::string& detail) {
    Stream stream = make_stream(code, settings, 31337, 40, rng);
    Llrs line = line_llrs(stream.bits);
    Rng flips(seed_of("seed_framer_sign_errors_2e-2"));
    inject_sign_errors(line, 0.02, flips);
    RxFramer framer(code, settings);
    push_all(framer, line);
    auto& delivered = framer.delivered();
    if (framer.loss_count() != 0 || delivered.empty()) {
      detail = "losses " + std::to_string(framer.loss_count());
      return false;
    }
    int first = 0;
    while (stream.starts[first] / 256 != delivered.front().first_beat) first++;
    if (first > 3 || static_cast<int>(delivered.size()) != 40 - first) {
      detail = "locked at superframe " + std::to_string(first);
      return false;
    }
    for (size_t i = 0; i < delivered.size(); i++) {
      long start = stream.starts[first + i];
      int errors = 0;
      for (int b = 0; b < settings.aw_len; b++) errors += (line[start + b] < 0) != (settings.aw[b] != 0);
      if (delivered[i].aw_errors != errors) {
        detail = "aw errors at superframe " + std::to_string(first + i);
        return false;
      }
    }
    detail = "locked at superframe " + std::to_string(first);
    return true;
  });

  // Statistics
  run("stats count codewords and superframes", [&](std::string& detail) {
    Stats stats;
    DecodeResult result;
    result.iterations = 3;
    result.corrected = 17;
    result.uncorrectable = true;
    stats.add_codeword(code, result);
    stats.add_codeword(code, result);
    RxSuperframe superframe;
    superframe.aw_errors = 5;
    stats.add_superframe(superframe);
    stats.add_lock_loss();
    stats.corrected = 0xFFFFFFFFFFFFull;
    stats.add_codeword(code, result);
    detail = "counters";
    return stats.decoded == 3 && stats.uncorrectable == 3 && stats.corrected == 16 &&
           stats.code_bits == 3ull * code.n() && stats.iter_hist[2] == 3 && stats.superframes == 1 &&
           stats.aw_errors == 5 && stats.lock_losses == 1;
  });

  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
