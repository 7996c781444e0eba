// Decoding accuracy run

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "czf_model.h"

using namespace czf;

namespace {

constexpr int kIterations = 8;
int codewords_per_point = 20000;
constexpr int kSweepCodewords = 4000;
constexpr int kScanCodewords = 1000;
constexpr int kBlock = 250;
constexpr double kTargetFer = 1e-2;
constexpr double kRequirementDb = 0.3;
constexpr double kStepDb = 0.1;
const std::vector<double> kScales = {1.0, 1.25, 1.5, 2.0, 2.5, 3.0};
const std::vector<int> kOffsets = {0, 1, 2, 3};

struct Counts {
  long codewords = 0;
  long exact_errors = 0;
  long float_errors = 0;
  double exact_fer() const { return codewords ? static_cast<double>(exact_errors) / codewords : 0.0; }
  double float_fer() const { return codewords ? static_cast<double>(float_errors) / codewords : 0.0; }
};

std::string db_label(double ebn0_db) {
  char text[32];
  std::snprintf(text, sizeof text, "%.2f", ebn0_db);
  std::string label = text;
  std::replace(label.begin(), label.end(), '.', 'p');
  return label + "db";
}

int thread_count() {
  unsigned cores = std::thread::hardware_concurrency();
  return static_cast<int>(std::clamp(cores == 0 ? 1u : cores, 1u, 6u));
}

// Decode count codewords at one point over the worker threads. Every block of
// codewords has its own named seed, so the result does not depend on the thread count.
Counts run_point(const Profile& profile, double ebn0_db, double llr_scale, int count, bool run_exact, bool run_float,
                 const std::string& seed_prefix) {
  int blocks = (count + kBlock - 1) / kBlock;
  std::vector<Counts> per_block(blocks);
  std::atomic<int> next{0};
  Channel channel;
  channel.ebn0_db = ebn0_db;
  channel.rate = static_cast<double>(profile.k()) / profile.n();
  channel.llr_scale = llr_scale;

  auto worker = [&]() {
    for (int block = next++; block < blocks; block = next++) {
      Rng rng(seed_of(seed_prefix + "_" + db_label(ebn0_db) + "_block_" + std::to_string(block)));
      Counts& counts = per_block[block];
      int size = std::min(kBlock, count - block * kBlock);
      for (int i = 0; i < size; i++) {
        Bits info(profile.k());
        for (auto& bit : info) bit = static_cast<uint8_t>(rng.bit());
        Bits codeword = encode(profile, info);
        std::vector<double> llr = awgn_llr(codeword, channel, rng);
        counts.codewords++;
        if (run_exact) counts.exact_errors += decode(profile, quantize(llr, llr_scale)).hard != codeword;
        if (run_float) counts.float_errors += decode_float(profile, llr, kIterations).hard != codeword;
      }
    }
  };
  std::vector<std::thread> threads;
  for (int t = 0; t < thread_count(); t++) threads.emplace_back(worker);
  for (auto& thread : threads) thread.join();

  Counts total;
  for (const auto& counts : per_block) {
    total.codewords += counts.codewords;
    total.exact_errors += counts.exact_errors;
    total.float_errors += counts.float_errors;
  }
  return total;
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// Eb/N0 where the FER falls through the target, by linear interpolation of log FER.
// A point without errors is taken at half an error.
bool crossing(const std::vector<double>& ebn0, const std::vector<double>& fer, long codewords, double* result) {
  for (size_t i = 0; i + 1 < ebn0.size(); i++) {
    if (fer[i] >= kTargetFer && fer[i + 1] < kTargetFer) {
      double floor_fer = 0.5 / codewords;
      double high = std::log10(std::max(fer[i], floor_fer));
      double low = std::log10(std::max(fer[i + 1], floor_fer));
      double target = std::log10(kTargetFer);
      *result = ebn0[i] + (ebn0[i + 1] - ebn0[i]) * (high - target) / (high - low);
      return true;
    }
  }
  return false;
}

std::string fer_text(long errors, long codewords) {
  char text[32];
  if (errors == 0) {
    std::snprintf(text, sizeof text, "0");
  } else {
    std::snprintf(text, sizeof text, "%.2e", static_cast<double>(errors) / codewords);
  }
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  std::string doc_path;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--doc") == 0 && i + 1 < argc) doc_path = argv[++i];
    if (std::strcmp(argv[i], "--codewords") == 0 && i + 1 < argc) codewords_per_point = std::atoi(argv[++i]);
  }
  auto start = std::chrono::steady_clock::now();
  Profile profile = default_profile();
  profile.iter_limit = kIterations;
  int default_offset = profile.offset;
  std::printf("accuracy: default code, n %d, k %d, %d iterations, %d threads\n", profile.n(), profile.k(), kIterations,
              thread_count());

  // Locate the float decoder's waterfall
  double scan_db = 2.0;
  double scan_crossing = 0.0;
  std::vector<double> scan_ebn0, scan_fer;
  for (; scan_db <= 8.0; scan_db = std::round((scan_db + 0.2) * 10) / 10) {
    Counts counts = run_point(profile, scan_db, 1.0, kScanCodewords, false, true, "seed_accuracy_scan");
    scan_ebn0.push_back(scan_db);
    scan_fer.push_back(counts.float_fer());
    std::printf("scan %.2f dB: float FER %s (%.0f s)\n", scan_db, fer_text(counts.float_errors, counts.codewords).c_str(),
                seconds_since(start));
    std::fflush(stdout);
    if (counts.float_fer() < kTargetFer) break;
  }
  if (!crossing(scan_ebn0, scan_fer, kScanCodewords, &scan_crossing)) {
    std::printf("accuracy: FAIL, the scan did not bracket FER %.0e\n", kTargetFer);
    return 1;
  }
  std::printf("scan: float decoder near FER 1e-2 at %.2f dB\n", scan_crossing);

  // Sweep LLR scaling and offset just above the float waterfall
  std::vector<double> sweep_points = {std::round((scan_crossing + 0.1) * 10) / 10,
                                      std::round((scan_crossing + 0.2) * 10) / 10};
  struct SweepResult {
    double scale;
    int offset;
    long errors[2];
  };
  std::vector<SweepResult> sweep;
  for (double scale : kScales) {
    for (int offset : kOffsets) {
      Profile trial = profile;
      trial.offset = offset;
      SweepResult entry{scale, offset, {0, 0}};
      for (int p = 0; p < 2; p++) {
        entry.errors[p] =
            run_point(trial, sweep_points[p], scale, kSweepCodewords, true, false, "seed_accuracy_sweep").exact_errors;
      }
      std::printf("sweep scale %.2f offset %d: frame errors %ld at %.2f dB, %ld at %.2f dB (%.0f s)\n", scale, offset,
                  entry.errors[0], sweep_points[0], entry.errors[1], sweep_points[1], seconds_since(start));
      std::fflush(stdout);
      sweep.push_back(entry);
    }
  }
  auto total = [](const SweepResult& entry) { return entry.errors[0] + entry.errors[1]; };
  const SweepResult* best = &sweep.front();
  for (const auto& entry : sweep) {
    if (total(entry) < total(*best)) best = &entry;
  }
  const SweepResult* second = best == &sweep.front() ? &sweep.back() : &sweep.front();
  for (const auto& entry : sweep) {
    if (&entry != best && total(entry) < total(*second)) second = &entry;
  }
  double llr_scale = best->scale;
  profile.offset = best->offset;
  bool scale_recorded = llr_scale == kAccuracyLlrScale;
  bool offset_recorded = best->offset == default_offset && best->offset == kAccuracyOffset;
  std::printf("sweep: chose llr_scale %.2f and offset %d (recorded llr_scale %.2f, DEFAULT_OFFSET %d)\n", llr_scale,
              best->offset, kAccuracyLlrScale, default_offset);
  if (!scale_recorded || !offset_recorded) std::printf("NOTE: the recorded scaling or offset differs from the sweep\n");

  // Paired run of both decoders on a 0.1 dB grid around FER 1e-2
  std::vector<double> ebn0;
  std::vector<Counts> results;
  auto run_grid_point = [&](double point) {
    Counts counts = run_point(profile, point, llr_scale, codewords_per_point, true, true, "seed_accuracy_awgn");
    std::printf("point %.2f dB: bit-exact FER %s (%ld), float FER %s (%ld), %ld codewords (%.0f s)\n", point,
                fer_text(counts.exact_errors, counts.codewords).c_str(), counts.exact_errors,
                fer_text(counts.float_errors, counts.codewords).c_str(), counts.float_errors, counts.codewords,
                seconds_since(start));
    std::fflush(stdout);
    return counts;
  };
  double first = std::round((scan_crossing - 0.1) * 10) / 10;
  ebn0.push_back(first);
  results.push_back(run_grid_point(first));
  while (results.front().exact_fer() < kTargetFer || results.front().float_fer() < kTargetFer) {
    if (ebn0.front() < scan_crossing - 1.5) break;
    double point = std::round((ebn0.front() - kStepDb) * 10) / 10;
    ebn0.insert(ebn0.begin(), point);
    results.insert(results.begin(), run_grid_point(point));
  }
  while (results.back().exact_fer() >= kTargetFer || results.back().float_fer() >= kTargetFer) {
    if (ebn0.back() > scan_crossing + 2.0) break;
    double point = std::round((ebn0.back() + kStepDb) * 10) / 10;
    ebn0.push_back(point);
    results.push_back(run_grid_point(point));
  }

  // Interpolate both crossings
  std::vector<double> exact_fer, float_fer;
  for (const auto& counts : results) {
    exact_fer.push_back(counts.exact_fer());
    float_fer.push_back(counts.float_fer());
  }
  double exact_db = 0.0, float_db = 0.0;
  bool have_exact = crossing(ebn0, exact_fer, codewords_per_point, &exact_db);
  bool have_float = crossing(ebn0, float_fer, codewords_per_point, &float_db);
  if (!have_exact || !have_float) {
    std::printf("accuracy: FAIL, the grid did not bracket FER 1e-2 for both decoders\n");
    std::printf("TARGET accuracy_gap: measured none dB (requirement %.1f) MISS\n", kRequirementDb);
    return 1;
  }
  double gap = exact_db - float_db;
  bool pass = gap <= kRequirementDb;
  std::printf("crossing: bit-exact %.3f dB, float %.3f dB, gap %.3f dB\n", exact_db, float_db, gap);
  std::printf("TARGET accuracy_gap: measured %.2f dB (requirement %.1f) %s\n", gap, kRequirementDb,
              pass ? "PASS" : "MISS");

  // Write the document
  if (!doc_path.empty()) {
    std::ostringstream doc;
    char line[1024];
    doc << ".. Generated by make accuracy (dv/model/accuracy.cc). Rerun it rather than editing.\n\n";
    doc << "Decoding accuracy\n=================\n\n";
    doc << "The bit-exact decoder of the reference model is compared with a floating-point layered\n"
           "sum-product decoder on the default code, with BPSK over an AWGN channel and "
        << kIterations
        << " iterations.\n"
           "The requirement is that the bit-exact decoder reaches a frame error rate (FER) of 1e-2\n"
           "within "
        << kRequirementDb
        << " dB of the floating-point decoder. Every figure on this page was measured by\n"
           "``make accuracy``, which is not part of CI.\n\n";
    doc << "Method\n------\n\n";
    doc << "Each codeword carries random information bits and is encoded with the default code.\n"
           "Bit 0 is sent as +1 and bit 1 as -1, the noise variance is ``1 / (2 * R * Eb/N0)`` with\n"
           "``R = k/n``, and the natural LLR is ``2y / sigma^2``. The floating-point decoder takes the\n"
           "natural LLRs. The bit-exact decoder takes them multiplied by ``llr_scale``, rounded to the\n"
           "nearest integer and saturated to -16..15, which stands in for the equalizer. Both decoders\n"
           "see the same noise at every point. A frame error is any codeword bit that differs from\n"
           "the transmitted codeword after decoding. The floating-point decoder uses the tanh rule in\n"
           "the profile's processing order and stops when the syndrome is zero after an iteration.\n"
           "Its tanh products are clipped to 1 - 1e-12 in magnitude, which keeps every check message\n"
           "finite (about 28 at most).\n\n";
    doc << "The Eb/N0 at FER 1e-2 is interpolated linearly in log FER between the two grid points\n"
           "that bracket it. Seeds are named after the run, the point and the block of "
        << kBlock
        << " codewords\n"
           "(for example ``seed_accuracy_awgn_"
        << db_label(ebn0.front())
        << "_block_0``), so the run repeats exactly.\n\n";

    doc << "Channel scaling and offset\n--------------------------\n\n";
    std::snprintf(line, sizeof line,
                  "A short sweep picks ``llr_scale`` and the min-sum offset. It decodes %d codewords\n"
                  "per setting at %.1f dB and %.1f dB, just above the floating-point waterfall, and keeps\n"
                  "the setting with the fewest frame errors over both points. A small scale leaves the\n"
                  "5-bit LLRs coarse and makes each step of the offset a large correction, and a large\n"
                  "scale saturates more channel values at 15. The chosen values are ``llr_scale`` %.2f\n"
                  "and offset %d, with %ld frame errors. The next best setting, ``llr_scale`` %.2f with\n"
                  "offset %d, had %ld.",
                  kSweepCodewords, sweep_points[0], sweep_points[1], llr_scale, best->offset, total(*best),
                  second->scale, second->offset, total(*second));
    doc << line;
    if (scale_recorded && offset_recorded) {
      doc << " These values agree with ``kAccuracyLlrScale`` of the model and with the\n"
             "default code's offset, so the RTL comparison codewords use the same channel.\n\n";
    } else {
      std::snprintf(line, sizeof line,
                    " Note that they differ from the recorded values (``kAccuracyLlrScale``\n"
                    "%.2f, default code offset %d), which must be updated.\n\n",
                    kAccuracyLlrScale, default_offset);
      doc << line;
    }
    doc << ".. list-table::\n   :header-rows: 1\n\n   * - ``llr_scale``\n";
    for (int offset : kOffsets) doc << "     - Offset " << offset << "\n";
    for (double scale : kScales) {
      std::snprintf(line, sizeof line, "   * - %.2f\n", scale);
      doc << line;
      for (int offset : kOffsets) {
        for (const auto& entry : sweep) {
          if (entry.scale == scale && entry.offset == offset) {
            doc << "     - " << entry.errors[0] << ", " << entry.errors[1] << "\n";
          }
        }
      }
    }
    std::snprintf(line, sizeof line, "\nEach cell gives the frame errors at %.1f dB and at %.1f dB.\n\n", sweep_points[0],
                  sweep_points[1]);
    doc << line;

    doc << "Results\n-------\n\n";
    doc << ".. list-table::\n   :header-rows: 1\n\n   * - Eb/N0 (dB)\n     - FER, bit-exact\n"
           "     - FER, floating point\n     - Codewords\n";
    for (size_t i = 0; i < ebn0.size(); i++) {
      std::snprintf(line, sizeof line, "   * - %.2f\n     - %s\n     - %s\n     - %ld\n", ebn0[i],
                    fer_text(results[i].exact_errors, results[i].codewords).c_str(),
                    fer_text(results[i].float_errors, results[i].codewords).c_str(), results[i].codewords);
      doc << line;
    }
    std::snprintf(line, sizeof line,
                  "\nThe bit-exact decoder reaches FER 1e-2 at %.2f dB and the floating-point decoder at\n"
                  "%.2f dB. The gap is %.2f dB against the required %.1f dB, so the requirement is %s.\n\n",
                  exact_db, float_db, gap, kRequirementDb, pass ? "met" : "not met");
    doc << line;
    doc << "Running it\n----------\n\n";
    doc << "Run ``make accuracy`` from the repository root. It prints each sweep setting and grid\n"
           "point as it finishes, ends with a ``TARGET accuracy_gap`` line and rewrites this page.\n"
           "The RTL comparison codewords come from ``accuracy_channel_codewords()`` of the model,\n"
           "which rebuilds them from a named seed with the chosen ``llr_scale``.\n";
    std::snprintf(line, sizeof line, "The last run took %.0f minutes on %d threads.\n", seconds_since(start) / 60.0,
                  thread_count());
    doc << line;
    std::ofstream file(doc_path);
    file << doc.str();
    if (!file) {
      std::printf("accuracy: FAIL, could not write %s\n", doc_path.c_str());
      return 1;
    }
    std::printf("accuracy: wrote %s\n", doc_path.c_str());
  }
  std::printf("accuracy: done in %.0f s\n", seconds_since(start));
  return pass ? 0 : 1;
}
