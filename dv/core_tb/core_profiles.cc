// Core testbench profiles and stimulus

#include "core_profiles.h"

#include <algorithm>
#include <cstdlib>
#include <limits>
#include <numeric>
#include <stdexcept>

namespace core_tb {

namespace {

template <typename T>
void shuffle(std::vector<T>& items, czf::Rng& rng) {
  for (int i = static_cast<int>(items.size()) - 1; i > 0; i--) std::swap(items[i], items[below(rng, i + 1)]);
}

std::vector<int> identity_order(int mb) {
  std::vector<int> order(mb);
  std::iota(order.begin(), order.end(), 0);
  return order;
}

// Place a systematic column in `weight` distinct random rows
void place_column(Rows& rows, int column, int weight, int z, czf::Rng& rng) {
  std::vector<int> candidates = identity_order(static_cast<int>(rows.size()));
  shuffle(candidates, rng);
  for (int i = 0; i < weight; i++) rows[candidates[i]].push_back({column, below(rng, z)});
}

}  // namespace

void add_parity(Rows& rows, int kb, int x, int a) {
  int mb = static_cast<int>(rows.size());
  rows[0].push_back({kb, a});
  rows[x].push_back({kb, 0});
  rows[mb - 1].push_back({kb, a});
  for (int j = 0; j < mb - 1; j++) {
    rows[j].push_back({kb + 1 + j, 0});
    rows[j + 1].push_back({kb + 1 + j, 0});
  }
}

czf::Profile make_profile(int z, int nb, int iter_limit, int offset, const std::vector<int>& order, const Rows& rows) {
  czf::Profile profile;
  profile.z = z;
  profile.mb = static_cast<int>(rows.size());
  profile.nb = nb;
  profile.iter_limit = iter_limit;
  profile.offset = offset;
  for (int position = 0; position < profile.mb; position++) profile.order[position] = order[position];
  for (int row = 0; row < profile.mb; row++) {
    if (rows[row].size() > 32) throw std::invalid_argument("make_profile: row over 32 entries");
    profile.weight[row] = static_cast<int>(rows[row].size());
    for (size_t e = 0; e < rows[row].size(); e++) profile.entry[row][e] = rows[row][e];
  }
  return profile;
}

czf::Profile profile_z17_shift16(czf::Rng& rng) {
  const int z = 17;
  const int mb = 4;
  const int nb = 10;
  const int kb = nb - mb;
  Rows rows(mb);

  // Systematic part, about a third of the shifts at Z-1
  for (int column = 0; column < kb; column++) place_column(rows, column, 2 + below(rng, 2), z, rng);
  for (auto& row : rows) {
    for (auto& entry : row) {
      if (below(rng, 3) == 0) entry.shift = z - 1;
    }
  }
  rows[0][0].shift = z - 1;

  add_parity(rows, kb, 2, z - 1);
  for (auto& row : rows) shuffle(row, rng);
  std::vector<int> order = identity_order(mb);
  shuffle(order, rng);
  return make_profile(z, nb, 8, 1, order, rows);
}

czf::Profile profile_shared_all(czf::Rng& rng, int z, int nb) {
  const int mb = 4;
  const int kb = nb - mb;
  Rows rows(mb);

  // Rows 0 and 1 hold every systematic column, rows 2 and 3 split them
  for (int column = 0; column < kb; column++) {
    rows[0].push_back({column, below(rng, z)});
    rows[2 + below(rng, 2)].push_back({column, below(rng, z)});
  }
  add_parity(rows, kb, 1, below(rng, z));
  shuffle(rows[0], rng);

  // Row 1 lists the columns of row 0 in the same order, so every read waits on the write just before it
  std::vector<czf::Entry> second;
  for (const auto& entry : rows[0]) second.push_back({entry.column, entry.column >= kb ? 0 : below(rng, z)});
  second.push_back({kb + 2, 0});
  rows[1] = second;
  shuffle(rows[2], rng);
  shuffle(rows[3], rng);
  return make_profile(z, nb, 8, 1, identity_order(mb), rows);
}

czf::Profile profile_shared_one(czf::Rng& rng, bool shared_first) {
  const int z = 32;
  const int mb = 4;
  const int nb = 32;
  const int kb = nb - mb;
  Rows rows(mb);

  // Rows 1 and 2 share columns 0 to 5 and 7, and parity column 30 in lane 6
  const std::vector<int> shared = {0, 1, 2, 3, 4, 5, 7};
  std::vector<czf::Entry> first_shared;
  std::vector<czf::Entry> second_shared;
  for (int column : shared) {
    first_shared.push_back({column, below(rng, z)});
    second_shared.push_back({column, below(rng, z)});
  }
  first_shared.push_back({kb + 2, 0});
  second_shared.push_back({kb + 2, 0});
  shuffle(first_shared, rng);
  shuffle(second_shared, rng);

  std::vector<czf::Entry> first_other = {{kb, 0}, {kb + 1, 0}};
  std::vector<czf::Entry> second_other = {{kb + 3, 0}};
  for (int lane = 0; lane < 8; lane++) {
    first_other.push_back({8 + lane, below(rng, z)});
    second_other.push_back({16 + lane, below(rng, z)});
  }
  shuffle(first_other, rng);
  shuffle(second_other, rng);

  // Row 1 writes the shared columns in its first group
  rows[1] = first_shared;
  rows[1].insert(rows[1].end(), first_other.begin(), first_other.end());
  if (shared_first) {
    rows[2] = second_shared;
    rows[2].insert(rows[2].end(), second_other.begin(), second_other.end());
  } else {
    rows[2] = second_other;
    rows[2].insert(rows[2].end(), second_shared.begin(), second_shared.end());
  }

  // Rows 0 and 3 take the rest and some of the others
  const int a = below(rng, z);
  rows[0] = {{kb, a}, {kb + 1, 0}};
  rows[3] = {{kb, a}, {kb + 3, 0}};
  for (int column : {6, 24, 25, 26, 27}) {
    rows[0].push_back({column, below(rng, z)});
    rows[3].push_back({column, below(rng, z)});
  }
  for (int column = 0; column < 24; column++) {
    if (column != 6 && below(rng, 2) == 0) rows[below(rng, 2) == 0 ? 0 : 3].push_back({column, below(rng, z)});
  }
  shuffle(rows[0], rng);
  shuffle(rows[3], rng);
  return make_profile(z, nb, 8, 1, identity_order(mb), rows);
}

czf::Profile profile_row_weight_32(czf::Rng& rng) {
  const int z = 24;
  const int mb = 4;
  const int nb = 64;
  const int kb = nb - mb;
  Rows rows(mb);

  // Row 0 holds all eight systematic columns of lane 3
  std::vector<int> others;
  for (int column = 0; column < kb; column++) {
    if (column % 8 == 3) {
      rows[0].push_back({column, below(rng, z)});
    } else {
      others.push_back(column);
    }
  }
  shuffle(others, rng);

  // Fill rows 0 and 1 to weight 32 with disjoint columns
  size_t next = 0;
  while (rows[0].size() < 30) rows[0].push_back({others[next++], below(rng, z)});
  while (next < others.size()) rows[1].push_back({others[next++], below(rng, z)});
  for (int row = 2; row < mb; row++) {
    std::vector<int> picks(kb);
    std::iota(picks.begin(), picks.end(), 0);
    shuffle(picks, rng);
    for (int i = 0; i < 10; i++) rows[row].push_back({picks[i], below(rng, z)});
  }

  add_parity(rows, kb, 2, below(rng, z));
  for (auto& row : rows) shuffle(row, rng);
  std::vector<int> order = identity_order(mb);
  shuffle(order, rng);
  return make_profile(z, nb, 8, 1, order, rows);
}

czf::Profile profile_col_weight_8(czf::Rng& rng) {
  const int z = 32;
  const int mb = 8;
  const int nb = 20;
  const int kb = nb - mb;
  Rows rows(mb);

  // Columns 0 and 7 sit in every base row
  for (int column = 0; column < kb; column++) {
    int weight = (column == 0 || column == 7) ? mb : 2 + below(rng, 3);
    place_column(rows, column, weight, z, rng);
  }
  add_parity(rows, kb, 3, below(rng, z));
  for (auto& row : rows) shuffle(row, rng);
  std::vector<int> order = identity_order(mb);
  shuffle(order, rng);
  return make_profile(z, nb, 8, 1, order, rows);
}

czf::Profile profile_random(czf::Rng& rng) {
  for (;;) {
    const int z = 16 + below(rng, 241);
    const int mb = 4 + below(rng, 13);
    const int nb = 2 * mb + below(rng, 64 - 2 * mb + 1);
    const int kb = nb - mb;
    Rows rows(mb);
    for (int column = 0; column < kb; column++) {
      int weight = std::min(mb, std::min(8, 1 + below(rng, 4) + below(rng, 2)));
      place_column(rows, column, weight, z, rng);
    }
    add_parity(rows, kb, 1 + below(rng, mb - 2), below(rng, z));
    bool fits = std::all_of(rows.begin(), rows.end(), [](const std::vector<czf::Entry>& row) { return row.size() <= 32; });
    if (!fits) continue;
    for (auto& row : rows) shuffle(row, rng);
    std::vector<int> order = identity_order(mb);
    shuffle(order, rng);
    return make_profile(z, nb, 2 + below(rng, 9), below(rng, 4), order, rows);
  }
}

czf::Profile profile_smallest(czf::Rng& rng, int iter_limit, int offset) {
  const int z = 16;
  const int mb = 4;
  const int nb = 8;
  const int kb = nb - mb;
  Rows rows(mb);

  // Every systematic column in two to four rows, parity part in a random row
  for (int column = 0; column < kb; column++) place_column(rows, column, 2 + below(rng, 3), z, rng);
  add_parity(rows, kb, 1 + below(rng, mb - 2), below(rng, z));
  for (auto& row : rows) shuffle(row, rng);
  std::vector<int> order = identity_order(mb);
  shuffle(order, rng);
  return make_profile(z, nb, iter_limit, offset, order, rows);
}

int below(czf::Rng& rng, int limit) { return static_cast<int>(rng.next() % static_cast<uint64_t>(limit)); }

czf::Bits random_info(const czf::Profile& profile, czf::Rng& rng) {
  czf::Bits info(profile.k());
  for (auto& bit : info) bit = static_cast<uint8_t>(rng.bit());
  return info;
}

czf::Llrs clamp_llrs(czf::Llrs llr) {
  for (auto& value : llr) value = std::max(value, -15);
  return llr;
}

czf::Llrs awgn_codeword(const czf::Profile& profile, double ebn0_db, czf::Rng& rng) {
  czf::Bits codeword = czf::encode(profile, random_info(profile, rng));
  czf::Channel channel;
  channel.ebn0_db = ebn0_db;
  channel.rate = static_cast<double>(profile.k()) / profile.n();
  channel.llr_scale = czf::kAccuracyLlrScale;
  return clamp_llrs(czf::quantize(czf::awgn_llr(codeword, channel, rng), channel.llr_scale));
}

czf::Llrs noiseless_codeword(const czf::Profile& profile, int magnitude, czf::Rng& rng) {
  czf::Bits codeword = czf::encode(profile, random_info(profile, rng));
  czf::Llrs llr(codeword.size());
  for (size_t v = 0; v < codeword.size(); v++) llr[v] = codeword[v] ? -magnitude : magnitude;
  return llr;
}

// Flip a few bits in up to max_columns - 1 column blocks of a noiseless codeword
czf::Llrs column_error_codeword(const czf::Profile& profile, int max_columns, czf::Rng& rng) {
  int magnitude = 2 + below(rng, 14);
  czf::Llrs llr = noiseless_codeword(profile, magnitude, rng);
  int columns = below(rng, max_columns);
  for (int c = 0; c < columns; c++) {
    int column = below(rng, profile.nb);
    int flips = 1 + below(rng, 3);
    for (int f = 0; f < flips; f++) {
      int v = column * profile.z + below(rng, profile.z);
      llr[v] = llr[v] > 0 ? -(1 + below(rng, magnitude)) : 1 + below(rng, magnitude);
    }
  }
  return llr;
}

czf::Llrs noise_llrs(const czf::Profile& profile, czf::Rng& rng) {
  czf::Llrs llr(profile.n());
  for (auto& value : llr) value = below(rng, 31) - 15;
  return llr;
}

StopTrace trace_decode(const czf::Profile& profile, const czf::Llrs& llr) {
  const int z = profile.z;
  const int mb = profile.mb;
  const int n = profile.n();
  StopTrace trace;

  std::vector<int> app(llr.begin(), llr.end());
  std::vector<std::vector<int>> message(mb);
  for (int row = 0; row < mb; row++) message[row].assign(profile.weight[row] * z, 0);

  // Layers that hold each column block, for flag clearing
  std::vector<std::vector<int>> layers_of(profile.nb);
  for (int row = 0; row < mb; row++) {
    for (int e = 0; e < profile.weight[row]; e++) layers_of[profile.entry[row][e].column].push_back(row);
  }

  std::vector<bool> flag(mb, false);
  std::vector<int> q;
  std::vector<int> fresh;
  std::vector<int> bit;
  for (int iteration = 1; iteration <= profile.iter_limit && !trace.stopped; iteration++) {
    for (int position = 0; position < mb; position++) {
      const int row = profile.order[position];
      const int weight = profile.weight[row];
      q.assign(weight * z, 0);
      fresh.assign(weight * z, 0);
      bit.assign(weight * z, 0);
      bool clean = true;

      // Steps 1 to 6 for every check
      for (int r = 0; r < z; r++) {
        int min1 = 1000;
        int min2 = 1000;
        int index = -1;
        int parity = 0;
        int hard_parity = 0;
        for (int e = 0; e < weight; e++) {
          const czf::Entry& entry = profile.entry[row][e];
          int v = entry.column * z + (r + entry.shift) % z;
          int slot = e * z + r;
          bit[slot] = v;
          q[slot] = app[v] - message[row][slot];
          hard_parity ^= app[v] < 0 ? 1 : 0;
          parity ^= q[slot] < 0 ? 1 : 0;
          int magnitude = std::min(std::abs(q[slot]), 31);
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            index = e;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
        }
        if (hard_parity) clean = false;
        for (int e = 0; e < weight; e++) {
          int slot = e * z + r;
          int magnitude = std::max((e == index ? min2 : min1) - profile.offset, 0);
          bool negative = (parity ^ (q[slot] < 0 ? 1 : 0)) != 0;
          fresh[slot] = negative ? -magnitude : magnitude;
        }
      }

      // Stop test after the flag update
      flag[row] = clean;
      if (std::all_of(flag.begin(), flag.end(), [](bool set) { return set; })) {
        trace.stopped = true;
        trace.iteration = iteration;
        trace.position = position;
        break;
      }

      // Step 7 and flag clearing
      std::vector<bool> changed(profile.nb, false);
      for (int slot = 0; slot < weight * z; slot++) {
        int value = std::clamp(q[slot] + fresh[slot], -127, 127);
        if ((value < 0) != (app[bit[slot]] < 0)) changed[bit[slot] / z] = true;
        app[bit[slot]] = value;
      }
      message[row] = fresh;
      for (int column = 0; column < profile.nb; column++) {
        if (!changed[column]) continue;
        for (int layer : layers_of[column]) flag[layer] = false;
      }
    }
  }

  // Result fields as the decoder reports them
  czf::DecodeResult& result = trace.result;
  result.hard.resize(n);
  for (int v = 0; v < n; v++) result.hard[v] = app[v] < 0 ? 1 : 0;
  result.iterations = trace.stopped ? trace.iteration : profile.iter_limit;
  result.uncorrectable = !trace.stopped && !czf::syndrome_ok(profile, result.hard);
  for (int v = 0; v < n; v++) result.corrected += result.hard[v] != (llr[v] < 0 ? 1 : 0) ? 1 : 0;
  return trace;
}

std::vector<long> schedule_layer_starts(const czf::Profile& profile, int iterations) {
  const long never = std::numeric_limits<long>::min() / 4;
  std::vector<long> last_write(profile.nb, never);
  std::vector<long> starts;
  long start = 0;
  long previous_end = never;

  for (int iteration = 0; iteration < iterations; iteration++) {
    for (int position = 0; position < profile.mb; position++) {
      const int row = profile.order[position];

      // Split the layer per lane, keeping list order
      std::vector<std::vector<int>> lane_columns(kLanes);
      for (int e = 0; e < profile.weight[row]; e++) {
        int column = profile.entry[row][e].column;
        lane_columns[column % kLanes].push_back(column);
      }
      size_t width = 0;
      for (const auto& columns : lane_columns) width = std::max(width, columns.size());

      // Issue the first free entry per lane and cycle
      std::vector<std::vector<int>> issued(kLanes);
      std::vector<std::vector<bool>> done(kLanes);
      for (int lane = 0; lane < kLanes; lane++) done[lane].assign(lane_columns[lane].size(), false);
      size_t remaining = profile.weight[row];
      long cycle = start;
      long natural_last = start;
      while (remaining > 0) {
        for (int lane = 0; lane < kLanes; lane++) {
          for (size_t i = 0; i < lane_columns[lane].size(); i++) {
            if (done[lane][i] || last_write[lane_columns[lane][i]] > cycle) continue;
            done[lane][i] = true;
            issued[lane].push_back(lane_columns[lane][i]);
            remaining--;
            natural_last = cycle;
            break;
          }
        }
        cycle++;
        if (cycle - start > 100000) throw std::runtime_error("schedule model: layer never issues");
      }

      // Final issue waits so that pass two follows the previous one
      long last = std::max(natural_last, previous_end - 3);
      long pass_two = last + 4;
      for (int lane = 0; lane < kLanes; lane++) {
        for (size_t rank = 0; rank < issued[lane].size(); rank++) last_write[issued[lane][rank]] = pass_two + rank;
      }
      previous_end = pass_two + static_cast<long>(width) - 1;
      starts.push_back(start);
      start = last + 1;
    }
  }
  return starts;
}

std::vector<long> schedule_iteration_gaps(const czf::Profile& profile, int iterations) {
  std::vector<long> starts = schedule_layer_starts(profile, iterations + 1);
  std::vector<long> gaps;
  for (int iteration = 0; iteration < iterations - 1; iteration++) {
    gaps.push_back(starts[(iteration + 1) * profile.mb] - starts[iteration * profile.mb]);
  }
  return gaps;
}

}  // namespace core_tb
