// Coverage dump
#pragma once

#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace czf_cover {

// Write the context's counts to a file of their own, then clear them. Call it
// before the model is deleted, because the counts point into the model.
inline void dump(VerilatedContext* context, const char* bench) {
#if VM_COVERAGE
  static int count = 0;
  const char* folder = std::getenv("CZF_COVER_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::printf("%s: CZF_COVER_DIR is not set, coverage counts not written\n", bench);
    return;
  }
  const std::string path = std::string(folder) + "/" + bench + "_" + std::to_string(getpid()) + "_" +
                           std::to_string(count++) + ".dat";
  // Keep the instances apart, because the points of a generate loop would otherwise share one count
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write(path);
  context->coveragep()->clear();
#else
  (void)context;
  (void)bench;
#endif
}

}  // namespace czf_cover
