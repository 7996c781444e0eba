// Layered decoders

#include <algorithm>
#include <cmath>
#include <cstring>
#include <stdexcept>

#include "czf_model.h"

namespace czf {

namespace {

// Per-profile index tables, in processing order
struct Plan {
  Profile profile;
  int z = 0;
  int n = 0;
  int layers = 0;
  std::vector<int> weight;        // per position
  std::vector<int> edge_base;     // first message of each position
  std::vector<int> column;        // per message block, column block of the edge
  std::vector<int32_t> variable;  // per message, [position][r][e] order
  std::vector<uint32_t> column_layers;  // per column block, mask of positions holding it
  int messages = 0;
};

bool same_profile(const Profile& a, const Profile& b) {
  if (a.z != b.z || a.mb != b.mb || a.nb != b.nb) return false;
  if (a.order != b.order || a.weight != b.weight) return false;
  for (int row = 0; row < a.mb; row++) {
    for (int e = 0; e < a.weight[row]; e++) {
      if (a.entry[row][e].column != b.entry[row][e].column || a.entry[row][e].shift != b.entry[row][e].shift) {
        return false;
      }
    }
  }
  return true;
}

const Plan& plan_for(const Profile& profile) {
  thread_local std::unique_ptr<Plan> cached;
  if (validate(profile) != kValid) throw std::invalid_argument("decode: profile is not valid");
  if (cached && same_profile(cached->profile, profile)) return *cached;

  auto plan = std::make_unique<Plan>();
  plan->profile = profile;
  plan->z = profile.z;
  plan->n = profile.n();
  plan->layers = profile.mb;
  plan->column_layers.assign(profile.nb, 0);
  int z = profile.z;
  int base = 0;
  for (int position = 0; position < profile.mb; position++) {
    int row = profile.order[position];
    int w = profile.weight[row];
    plan->weight.push_back(w);
    plan->edge_base.push_back(base);
    for (int e = 0; e < w; e++) {
      plan->column.push_back(profile.entry[row][e].column);
      plan->column_layers[profile.entry[row][e].column] |= 1u << position;
    }
    for (int r = 0; r < z; r++) {
      for (int e = 0; e < w; e++) {
        const Entry& entry = profile.entry[row][e];
        plan->variable.push_back(entry.column * z + (r + entry.shift) % z);
      }
    }
    base += w * z;
  }
  plan->messages = base;
  cached = std::move(plan);
  return *cached;
}

// Edge-block index of a position's first entry
int first_block(const Plan& plan, int position) { return plan.edge_base[position] / plan.z; }

bool hard_ok(const Plan& plan, const uint8_t* hard) {
  for (int position = 0; position < plan.layers; position++) {
    int w = plan.weight[position];
    const int32_t* variable = &plan.variable[plan.edge_base[position]];
    for (int r = 0; r < plan.z; r++) {
      uint8_t parity = 0;
      for (int e = 0; e < w; e++) parity ^= hard[variable[e]];
      if (parity) return false;
      variable += w;
    }
  }
  return true;
}

}  // namespace

DecodeResult decode(const Profile& profile, const Llrs& llr) {
  const Plan& plan = plan_for(profile);
  if (static_cast<int>(llr.size()) != plan.n) throw std::invalid_argument("decode: llr is not n values");
  int z = plan.z;
  int offset = profile.offset;
  uint32_t all_layers = (1u << plan.layers) - 1;

  // Working state, reused across calls
  thread_local std::vector<int16_t> app;
  thread_local std::vector<int8_t> message;
  thread_local std::vector<int16_t> q_value;
  thread_local std::vector<uint8_t> check_min1, check_min2, check_parity;
  thread_local std::vector<int16_t> check_index;
  app.resize(plan.n);
  message.assign(plan.messages, 0);
  q_value.resize(32 * z);
  check_min1.resize(z);
  check_min2.resize(z);
  check_parity.resize(z);
  check_index.resize(z);

  // Load channel values
  for (int v = 0; v < plan.n; v++) {
    int value = llr[v];
    if (value < -16 || value > 15) throw std::invalid_argument("decode: llr outside -16..15");
    app[v] = static_cast<int16_t>(value == -16 ? -15 : value);
  }

  DecodeResult result;
  uint32_t valid = 0;
  bool stopped = false;
  for (int iteration = 1; iteration <= profile.iter_limit && !stopped; iteration++) {
    result.iterations = iteration;
    for (int position = 0; position < plan.layers; position++) {
      int w = plan.weight[position];
      const int32_t* variable = &plan.variable[plan.edge_base[position]];
      int8_t* old_message = &message[plan.edge_base[position]];

      // Steps 1 to 6 on the values before the layer
      bool clean = true;
      for (int r = 0; r < z; r++) {
        const int32_t* v = variable + r * w;
        const int8_t* m = old_message + r * w;
        int16_t* q = &q_value[r * w];
        int min1 = 32, min2 = 32, index = 0;
        uint8_t parity = 0, hard_parity = 0;
        for (int e = 0; e < w; e++) {
          int a = app[v[e]];
          int value = a - m[e];
          q[e] = static_cast<int16_t>(value);
          hard_parity ^= a < 0;
          parity ^= value < 0;
          int magnitude = std::min(value < 0 ? -value : value, 31);
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            index = e;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
        }
        if (hard_parity) clean = false;
        check_min1[r] = static_cast<uint8_t>(min1);
        check_min2[r] = static_cast<uint8_t>(std::min(min2, 31));
        check_index[r] = static_cast<int16_t>(index);
        check_parity[r] = parity;
      }

      // Stop test
      if (clean) {
        valid |= 1u << position;
      } else {
        valid &= ~(1u << position);
      }
      if (valid == all_layers) {
        result.stop_position = position;
        stopped = true;
        break;
      }

      // Step 7 and sign-change flags
      uint32_t changed = 0;
      for (int r = 0; r < z; r++) {
        const int32_t* v = variable + r * w;
        int8_t* m = old_message + r * w;
        const int16_t* q = &q_value[r * w];
        int new_min1 = std::max(check_min1[r] - offset, 0);
        int new_min2 = std::max(check_min2[r] - offset, 0);
        int index = check_index[r];
        uint8_t parity = check_parity[r];
        for (int e = 0; e < w; e++) {
          int magnitude = e == index ? new_min2 : new_min1;
          int sign_negative = parity ^ (q[e] < 0);
          int fresh = sign_negative ? -magnitude : magnitude;
          m[e] = static_cast<int8_t>(fresh);
          int a = q[e] + fresh;
          a = std::clamp(a, -127, 127);
          int16_t& stored = app[v[e]];
          if ((a < 0) != (stored < 0)) changed |= 1u << e;
          stored = static_cast<int16_t>(a);
        }
      }
      int block = first_block(plan, position);
      for (int e = 0; e < w; e++) {
        if (changed >> e & 1u) valid &= ~plan.column_layers[plan.column[block + e]];
      }
    }
  }

  // Hard decisions and status
  result.hard.resize(plan.n);
  result.app.assign(app.begin(), app.end());
  for (int v = 0; v < plan.n; v++) {
    result.hard[v] = app[v] < 0;
    result.corrected += result.hard[v] != (llr[v] < 0);
  }
  result.uncorrectable = !hard_ok(plan, result.hard.data());
  return result;
}

FloatResult decode_float(const Profile& profile, const std::vector<double>& llr, int max_iterations) {
  const Plan& plan = plan_for(profile);
  if (static_cast<int>(llr.size()) != plan.n) throw std::invalid_argument("decode_float: llr is not n values");
  int z = plan.z;
  thread_local std::vector<double> app, message;
  thread_local std::vector<uint8_t> hard;
  app.assign(llr.begin(), llr.end());
  message.assign(plan.messages, 0.0);
  hard.resize(plan.n);

  // Products of tanh(Q/2) are clipped so that messages stay finite
  constexpr double kTanhLimit = 1.0 - 1e-12;

  FloatResult result;
  for (int iteration = 1; iteration <= max_iterations; iteration++) {
    result.iterations = iteration;
    for (int position = 0; position < plan.layers; position++) {
      int w = plan.weight[position];
      const int32_t* variable = &plan.variable[plan.edge_base[position]];
      double* layer_message = &message[plan.edge_base[position]];
      double q[32], t[32], forward[33], backward[33];
      for (int r = 0; r < z; r++) {
        const int32_t* v = variable + r * w;
        double* m = layer_message + r * w;

        // Leave-one-out tanh products
        for (int e = 0; e < w; e++) {
          q[e] = app[v[e]] - m[e];
          t[e] = std::tanh(0.5 * q[e]);
        }
        forward[0] = 1.0;
        for (int e = 0; e < w; e++) forward[e + 1] = forward[e] * t[e];
        backward[w] = 1.0;
        for (int e = w - 1; e >= 0; e--) backward[e] = backward[e + 1] * t[e];

        // New messages and APP values
        for (int e = 0; e < w; e++) {
          double product = std::clamp(forward[e] * backward[e + 1], -kTanhLimit, kTanhLimit);
          m[e] = 2.0 * std::atanh(product);
          app[v[e]] = q[e] + m[e];
        }
      }
    }

    // Syndrome stop
    for (int v = 0; v < plan.n; v++) hard[v] = app[v] < 0;
    if (hard_ok(plan, hard.data())) {
      result.converged = true;
      break;
    }
  }
  result.hard.assign(hard.begin(), hard.end());
  return result;
}

}  // namespace czf
