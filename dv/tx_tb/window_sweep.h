// Transmit window sweeps

#ifndef WINDOW_SWEEP_H
#define WINDOW_SWEEP_H

#include <string>

#include "verilated.h"

namespace txtb {

struct SweepResult {
  bool pass = true;
  std::string detail;
};

SweepResult start_window_sweep(VerilatedContext* context, const std::string& suite, int z_max);
SweepResult resume_window_sweep(VerilatedContext* context, const std::string& suite, int z_max);

}  // namespace txtb

#endif
