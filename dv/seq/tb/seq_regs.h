// ============================================================================
// seq_regs.h : sequencer register offsets and fields
// ============================================================================
#pragma once

#include <cstdint>

namespace seqreg {

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------
constexpr uint32_t ID             = 0x000;
constexpr uint32_t PARAMS         = 0x004;
constexpr uint32_t CTRL           = 0x008;
constexpr uint32_t STATUS         = 0x00C;
constexpr uint32_t ERRORS         = 0x010;
constexpr uint32_t IRQ_ENABLE     = 0x014;
constexpr uint32_t START_PC       = 0x018;
constexpr uint32_t ROUND_TIMEOUT  = 0x01C;
constexpr uint32_t PC             = 0x020;
constexpr uint32_t EXPERIMENTS    = 0x024;
constexpr uint32_t PROG_ERROR     = 0x028;
constexpr uint32_t TIME_LO        = 0x02C;
constexpr uint32_t TIME_HI        = 0x030;
constexpr uint32_t CNT_CLEAR      = 0x034;
constexpr uint32_t CNT_COMMANDS   = 0x040;
constexpr uint32_t CNT_LATE       = 0x044;
constexpr uint32_t CNT_FEEDBACK   = 0x048;
constexpr uint32_t CNT_COND_FALSE = 0x04C;
constexpr uint32_t CNT_SLIP       = 0x050;
constexpr uint32_t CNT_UNEXPECTED = 0x054;
constexpr uint32_t CNT_DUPLICATE  = 0x058;
constexpr uint32_t CNT_INCOMPLETE = 0x05C;
constexpr uint32_t CNT_ROUNDS     = 0x060;
constexpr uint32_t CNT_RESULTS    = 0x064;
constexpr uint32_t CNT_ORDER      = 0x068;
constexpr uint32_t CNT_INVALID    = 0x06C;
constexpr uint32_t PEAK_FIFO      = 0x070;
constexpr uint32_t CNT_OVERRUN    = 0x074;
constexpr uint32_t PROG_ADDR      = 0x080;
constexpr uint32_t PROG_WDATA_LO  = 0x084;
constexpr uint32_t PROG_WDATA_HI  = 0x088;
constexpr uint32_t PROG_RDATA_LO  = 0x08C;
constexpr uint32_t PROG_RDATA_HI  = 0x090;
constexpr uint32_t MAP_ADDR       = 0x0A0;
constexpr uint32_t MAP_WDATA0     = 0x0A4;
constexpr uint32_t MAP_WDATA1     = 0x0A8;
constexpr uint32_t MAP_WDATA2     = 0x0AC;
constexpr uint32_t MAP_RDATA0     = 0x0B0;
constexpr uint32_t MAP_RDATA1     = 0x0B4;
constexpr uint32_t MAP_RDATA2     = 0x0B8;
constexpr uint32_t SNAP_Z         = 0x100;
constexpr uint32_t SNAP_Z_EXP     = 0x128;
constexpr uint32_t SNAP_X         = 0x140;
constexpr uint32_t SNAP_X_EXP     = 0x168;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
constexpr uint32_t CTRL_RUN       = 1u << 0;
constexpr uint32_t CTRL_ABORT     = 1u << 1;

constexpr uint32_t STATUS_RUNNING = 1u << 0;
constexpr uint32_t STATUS_BUSY    = 1u << 1;
constexpr uint32_t STATUS_OPEN    = 1u << 2;
constexpr uint32_t STATUS_HALTED  = 1u << 3;

enum ErrorBit {
  ERR_LATE        = 0,
  ERR_FEEDBACK    = 1,
  ERR_SLIP        = 2,
  ERR_UNEXPECTED  = 3,
  ERR_DUPLICATE   = 4,
  ERR_INCOMPLETE  = 5,
  ERR_ORDER       = 6,
  ERR_INVALID     = 7,
  ERR_PROGRAM     = 8,
  ERR_PROGRAM_IRQ = 9,
  ERR_OVERRUN     = 10,
};
constexpr uint32_t ERR_ALL        = 0x7ff;

// Program error causes
constexpr uint32_t PERR_ILLEGAL   = 1;
constexpr uint32_t PERR_LOOP      = 2;
constexpr uint32_t PERR_NO_FINAL  = 3;

// Every readable register, for the closing comparison
constexpr uint32_t kClosingReads[] = {
    ID,           PARAMS,         CTRL,         STATUS,         ERRORS,         IRQ_ENABLE,    START_PC,
    ROUND_TIMEOUT, PC,            EXPERIMENTS,  PROG_ERROR,     TIME_HI,        CNT_COMMANDS,  CNT_LATE,
    CNT_FEEDBACK, CNT_COND_FALSE, CNT_SLIP,     CNT_UNEXPECTED, CNT_DUPLICATE,  CNT_INCOMPLETE, CNT_ROUNDS,
    CNT_RESULTS,  CNT_ORDER,      CNT_INVALID,  PEAK_FIFO,      CNT_OVERRUN,    PROG_ADDR,     MAP_ADDR,
    SNAP_Z_EXP,   SNAP_X_EXP,     TIME_LO};

// Registers that follow their event within six cycles
constexpr uint32_t kLaggedReads[] = {
    ERRORS,         CNT_COMMANDS,   CNT_LATE,       CNT_FEEDBACK, CNT_COND_FALSE, CNT_SLIP,   CNT_UNEXPECTED,
    CNT_DUPLICATE,  CNT_INCOMPLETE, CNT_ROUNDS,     CNT_RESULTS,  CNT_ORDER,      CNT_INVALID, PEAK_FIFO,
    CNT_OVERRUN};
constexpr int kLaggedCount = sizeof(kLaggedReads) / sizeof(kLaggedReads[0]);
constexpr int kEventLag    = 6;

// ----------------------------------------------------------------------------
// Result word
// ----------------------------------------------------------------------------
inline uint32_t result_experiment(uint64_t word) { return word & 0xffff; }
inline bool result_corrected(uint64_t word) { return (word >> 16) & 1; }
inline bool result_raw(uint64_t word) { return (word >> 17) & 1; }
inline bool result_valid(uint64_t word) { return (word >> 18) & 1; }
inline bool result_aborted(uint64_t word) { return (word >> 19) & 1; }
inline bool result_basis(uint64_t word) { return (word >> 20) & 1; }
inline bool result_timing(uint64_t word) { return (word >> 21) & 1; }
inline bool result_readout(uint64_t word) { return (word >> 22) & 1; }
inline bool result_flip_z(uint64_t word) { return (word >> 27) & 1; }
inline bool result_flip_x(uint64_t word) { return (word >> 28) & 1; }
inline uint32_t result_rounds(uint64_t word) { return (word >> 32) & 0xffff; }

}  // namespace seqreg
