// Core size of the testbench build

#ifndef CORE_SIZE_H
#define CORE_SIZE_H

// The full-size core unless the build names another. The header and shift ports are as
// wide as the package makes them in that build's configuration.
#ifndef CORE_TB_LANES
#define CORE_TB_LANES 8
#endif
#ifndef CORE_TB_Z_MAX
#define CORE_TB_Z_MAX 256
#endif
#ifndef CORE_TB_NB_MAX
#define CORE_TB_NB_MAX 64
#endif
#ifndef CORE_TB_MB_MAX
#define CORE_TB_MB_MAX 16
#endif
#ifndef CORE_TB_Z_WIDTH
#define CORE_TB_Z_WIDTH 9
#endif
#ifndef CORE_TB_SHIFT_WIDTH
#define CORE_TB_SHIFT_WIDTH 8
#endif

namespace core_tb {

constexpr int kLanes = CORE_TB_LANES;
constexpr int kZMax = CORE_TB_Z_MAX;
constexpr int kNbMax = CORE_TB_NB_MAX;
constexpr int kMbMax = CORE_TB_MB_MAX;
constexpr int kZWidth = CORE_TB_Z_WIDTH;
constexpr int kShiftWidth = CORE_TB_SHIFT_WIDTH;

#ifdef CORE_TB_REDUCED
constexpr bool kReducedSize = true;
#else
constexpr bool kReducedSize = false;
#endif

}  // namespace core_tb

#endif
