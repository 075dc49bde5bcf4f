// ============================================================================
// bp_regs.h : BP+OSD register offsets and fields for the testbench
// ============================================================================
#pragma once

#include <cstdint>

namespace bpreg {

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------
constexpr uint32_t kId              = 0x000;
constexpr uint32_t kParams          = 0x004;
constexpr uint32_t kLimits          = 0x008;
constexpr uint32_t kCtrl            = 0x00C;
constexpr uint32_t kLlr             = 0x010;
constexpr uint32_t kIterLimit       = 0x014;
constexpr uint32_t kScale           = 0x018;
constexpr uint32_t kStatus          = 0x01C;
constexpr uint32_t kErrors          = 0x020;
constexpr uint32_t kIrqEnable       = 0x024;
constexpr uint32_t kCntClear        = 0x028;
constexpr uint32_t kCntWindows      = 0x02C;
constexpr uint32_t kCntConverged    = 0x030;
constexpr uint32_t kCntOsdRuns      = 0x034;
constexpr uint32_t kCntOsdInconsist = 0x038;
constexpr uint32_t kCntOsdKLimit    = 0x03C;
constexpr uint32_t kCntOsdRowLimit  = 0x040;
constexpr uint32_t kCntInvalid      = 0x044;
constexpr uint32_t kCntIterations   = 0x048;
constexpr uint32_t kCntRounds       = 0x04C;
constexpr uint32_t kLast            = kCntRounds;

// ----------------------------------------------------------------------------
// Fields and reset values
// ----------------------------------------------------------------------------
constexpr uint32_t kIdValue         = 0x43510300;
constexpr uint32_t kCtrlEnable      = 1u << 0;
constexpr uint32_t kCtrlOsd         = 1u << 1;
constexpr uint32_t kCtrlReset       = 0x00000003;
constexpr uint32_t kLlrReset        = 0x00001212;
constexpr uint32_t kScaleReset      = 0x00000002;
constexpr uint32_t kStatusBusy      = 1u << 0;
constexpr uint32_t kStatusOsd       = 1u << 1;
constexpr int      kStatusRingShift = 8;
constexpr uint32_t kStatusRingMask  = 0x1fu << kStatusRingShift;
constexpr uint32_t kErrProtocol     = 1u << 0;
constexpr uint32_t kErrDecode       = 1u << 1;

inline uint32_t llr_value(int data, int meas) {
  return static_cast<uint32_t>(data & 0xff) | (static_cast<uint32_t>(meas & 0xff) << 8);
}

}  // namespace bpreg
