// Core testbench profiles and stimulus

#ifndef CORE_PROFILES_H
#define CORE_PROFILES_H

#include <cstdint>
#include <string>
#include <vector>

#include "core_size.h"
#include "czf_model.h"

namespace core_tb {

using czf::seed_of;

// Base rows as entry lists, before they go into a profile
using Rows = std::vector<std::vector<czf::Entry>>;

void add_parity(Rows& rows, int kb, int x, int a);
czf::Profile make_profile(int z, int nb, int iter_limit, int offset, const std::vector<int>& order, const Rows& rows);

// Corner profiles, each built to pass validation
czf::Profile profile_z17_shift16(czf::Rng& rng);
czf::Profile profile_shared_all(czf::Rng& rng, int z, int nb);
czf::Profile profile_shared_one(czf::Rng& rng, bool shared_first);
czf::Profile profile_row_weight_32(czf::Rng& rng);
czf::Profile profile_col_weight_8(czf::Rng& rng);
czf::Profile profile_random(czf::Rng& rng);

// Smallest code the profile rules allow (Z 16, mb 4, nb 8), random otherwise
czf::Profile profile_smallest(czf::Rng& rng, int iter_limit, int offset);

// Stimulus
int below(czf::Rng& rng, int limit);
czf::Bits random_info(const czf::Profile& profile, czf::Rng& rng);
czf::Llrs clamp_llrs(czf::Llrs llr);
czf::Llrs awgn_codeword(const czf::Profile& profile, double ebn0_db, czf::Rng& rng);
czf::Llrs noiseless_codeword(const czf::Profile& profile, int magnitude, czf::Rng& rng);
czf::Llrs column_error_codeword(const czf::Profile& profile, int max_columns, czf::Rng& rng);
czf::Llrs noise_llrs(const czf::Profile& profile, czf::Rng& rng);

// Early stop point of a decode, from a second implementation of the layered decoder
struct StopTrace {
  bool stopped = false;
  int iteration = 0;
  int position = -1;
  czf::DecodeResult result;
};
StopTrace trace_decode(const czf::Profile& profile, const czf::Llrs& llr);

// Layer start cycles from the issue rules of the decoder core schedule
std::vector<long> schedule_layer_starts(const czf::Profile& profile, int iterations);
std::vector<long> schedule_iteration_gaps(const czf::Profile& profile, int iterations);

}  // namespace core_tb

#endif
