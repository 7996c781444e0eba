// Code profiles, validation and encoder

#include <stdexcept>

#include "czf_model.h"

#if __has_include("czf_default_code.h")
#include "czf_default_code.h"
#define CZF_HAVE_DEFAULT_CODE 1
#endif

namespace czf {

Profile default_profile() {
#ifdef CZF_HAVE_DEFAULT_CODE
  namespace dc = default_code;
  Profile profile;
  profile.z = dc::Z;
  profile.mb = dc::MB;
  profile.nb = dc::NB;
  profile.iter_limit = dc::ITER_LIMIT;
  profile.offset = dc::OFFSET;
  for (int i = 0; i < 16; i++) {
    profile.order[i] = dc::ORDER[i];
    profile.weight[i] = dc::WEIGHT[i];
  }

  // Fill each base row's list in table order
  std::array<int, 16> fill{};
  for (int e = 0; e < static_cast<int>(dc::ENTRIES); e++) {
    int row = dc::ROW[e];
    if (fill[row] >= 32) throw std::runtime_error("default code: row over 32 entries");
    profile.entry[row][fill[row]++] = Entry{static_cast<int>(dc::COLUMN[e]), static_cast<int>(dc::SHIFT[e])};
  }
  for (int row = 0; row < 16; row++) {
    if (fill[row] != profile.weight[row]) throw std::runtime_error("default code: weight table disagrees with entries");
  }
  return profile;
#else
  throw std::runtime_error("czf_default_code.h is missing: run the default code generator");
#endif
}

int validate(const Profile& p) {
  // Header
  if (p.z < 16 || p.z > 256) return kBadZ;
  if (p.mb < 4 || p.mb > 16) return kBadMb;
  if (p.nb > 64 || p.nb < 2 * p.mb) return kBadNb;
  if (p.iter_limit < 1 || p.iter_limit > 16) return kBadIter;

  // Processing order
  unsigned seen = 0;
  for (int position = 0; position < p.mb; position++) {
    int row = p.order[position];
    if (row < 0 || row >= p.mb || (seen >> row & 1u)) return kBadOrder;
    seen |= 1u << row;
  }

  // Entries
  for (int row = 0; row < p.mb; row++) {
    if (p.weight[row] < 1 || p.weight[row] > 32) return kBadRowWeight;
  }
  for (int row = 0; row < p.mb; row++) {
    for (int e = 0; e < p.weight[row]; e++) {
      if (p.entry[row][e].shift < 0 || p.entry[row][e].shift >= p.z) return kBadShift;
    }
  }
  for (int row = 0; row < p.mb; row++) {
    for (int e = 0; e < p.weight[row]; e++) {
      if (p.entry[row][e].column < 0 || p.entry[row][e].column >= p.nb) return kBadColumn;
    }
  }

  // Column placement
  std::array<std::array<int, 64>, 16> shift_at;
  for (auto& row : shift_at) row.fill(-1);
  for (int row = 0; row < p.mb; row++) {
    for (int e = 0; e < p.weight[row]; e++) {
      const Entry& entry = p.entry[row][e];
      if (shift_at[row][entry.column] >= 0) return kDupColumn;
      shift_at[row][entry.column] = entry.shift;
    }
  }
  for (int column = 0; column < p.nb; column++) {
    int count = 0;
    for (int row = 0; row < p.mb; row++) count += shift_at[row][column] >= 0;
    if (count == 0 || count > 8) return kBadColWeight;
  }

  // Parity part
  int kb = p.kb();
  int last = p.mb - 1;
  int rows_in_kb = 0;
  int x = -1;
  for (int row = 0; row < p.mb; row++) {
    if (shift_at[row][kb] < 0) continue;
    rows_in_kb++;
    if (row != 0 && row != last) x = row;
  }
  if (rows_in_kb != 3 || x < 0 || shift_at[0][kb] < 0 || shift_at[last][kb] < 0) return kBadParity;
  if (shift_at[0][kb] != shift_at[last][kb] || shift_at[x][kb] != 0) return kBadParity;
  for (int j = 0; j <= p.mb - 2; j++) {
    for (int row = 0; row < p.mb; row++) {
      bool wanted = row == j || row == j + 1;
      int shift = shift_at[row][kb + 1 + j];
      if (wanted ? shift != 0 : shift >= 0) return kBadParity;
    }
  }
  return kValid;
}

Bits encode(const Profile& p, const Bits& info) {
  if (validate(p) != kValid) throw std::invalid_argument("encode: profile is not valid");
  if (static_cast<int>(info.size()) != p.k()) throw std::invalid_argument("encode: info is not k bits");
  int z = p.z;
  int kb = p.kb();
  int last = p.mb - 1;

  // Row accumulators over the systematic blocks
  std::vector<std::vector<uint8_t>> lambda(p.mb, std::vector<uint8_t>(z, 0));
  int a = 0;
  int x = 0;
  for (int row = 0; row < p.mb; row++) {
    for (int e = 0; e < p.weight[row]; e++) {
      const Entry& entry = p.entry[row][e];
      if (entry.column == kb && row == 0) a = entry.shift;
      if (entry.column == kb && row != 0 && row != last) x = row;
      if (entry.column >= kb) continue;
      const uint8_t* block = &info[entry.column * z];
      for (int r = 0; r < z; r++) {
        int t = r + entry.shift;
        if (t >= z) t -= z;
        lambda[row][r] ^= block[t];
      }
    }
  }

  // Back-substitute the dual diagonal
  Bits codeword(p.n(), 0);
  std::copy(info.begin(), info.end(), codeword.begin());
  uint8_t* parity = &codeword[kb * z];
  for (int row = 0; row < p.mb; row++) {
    for (int r = 0; r < z; r++) parity[r] ^= lambda[row][r];
  }
  std::vector<uint8_t> q(z);
  for (int r = 0; r < z; r++) q[r] = lambda[0][r] ^ parity[(r + a) % z];
  for (int j = 0; j <= p.mb - 2; j++) {
    if (j > 0) {
      for (int r = 0; r < z; r++) q[r] ^= lambda[j][r] ^ (j == x ? parity[r] : 0);
    }
    std::copy(q.begin(), q.end(), codeword.begin() + (kb + 1 + j) * z);
  }
  return codeword;
}

bool late_corrected(const Profile& profile, const Llrs& llr) {
  DecodeResult full = decode(profile, llr);
  if (full.iterations != profile.iter_limit || full.stop_position >= 0 || full.uncorrectable) return false;
  if (profile.iter_limit < 2) return true;

  // Rerun with one iteration fewer to find where the checks first held
  Profile shorter = profile;
  shorter.iter_limit = profile.iter_limit - 1;
  return decode(shorter, llr).uncorrectable;
}

bool syndrome_ok(const Profile& p, const Bits& codeword) {
  if (static_cast<int>(codeword.size()) != p.n()) throw std::invalid_argument("syndrome_ok: codeword is not n bits");
  int z = p.z;
  std::vector<uint8_t> check(z);
  for (int row = 0; row < p.mb; row++) {
    std::fill(check.begin(), check.end(), 0);
    for (int e = 0; e < p.weight[row]; e++) {
      const Entry& entry = p.entry[row][e];
      if (entry.column < 0 || entry.column >= p.nb || entry.shift < 0 || entry.shift >= z) {
        throw std::invalid_argument("syndrome_ok: entry out of range");
      }
      const uint8_t* block = &codeword[entry.column * z];
      for (int r = 0; r < z; r++) {
        int t = r + entry.shift;
        if (t >= z) t -= z;
        check[r] ^= block[t];
      }
    }
    for (int r = 0; r < z; r++) {
      if (check[r]) return false;
    }
  }
  return true;
}

}  // namespace czf
