// ============================================================================
// seq_port.h : sequencer port values and device interface
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>

// ----------------------------------------------------------------------------
// Build sizes
// ----------------------------------------------------------------------------
#ifndef CQ_D
#define CQ_D 17
#endif
#ifndef CQ_TIME_RESET
#define CQ_TIME_RESET 0
#endif

constexpr int kD          = CQ_D;
constexpr int kStabs      = (kD * kD - 1) / 2;
constexpr int kData       = kD * kD;
constexpr int kQubits     = kData + 2 * kStabs;
constexpr int kFeedlines  = 80;
constexpr int kFeedSlots  = 8;
constexpr int kFrameWords = (kData + 31) / 32;
constexpr int kSnapWords  = 10;
constexpr int kQidX       = kData;
constexpr int kQidZ       = kData + kStabs;
constexpr uint64_t kTimeReset = CQ_TIME_RESET;

constexpr int index_bits(int count, int bits = 0) { return (1 << bits) >= count ? bits : index_bits(count, bits + 1); }
constexpr int kIndexMask  = (1 << index_bits(kData)) - 1;  // map index bits that are stored
constexpr int kQidMask    = (1 << index_bits(kQubits)) - 1;  // QID bits that the core reads

static_assert(kStabs <= 160, "a round holds at most 160 stabilizer bits");
using Round = std::array<uint32_t, 5>;  // stabilizer s in bit s

inline bool round_bit(const Round& round, int bit) { return (round[bit / 32] >> (bit % 32)) & 1u; }
inline void set_round_bit(Round& round, int bit, bool value) {
  if (value)
    round[bit / 32] |= 1u << (bit % 32);
  else
    round[bit / 32] &= ~(1u << (bit % 32));
}

// ----------------------------------------------------------------------------
// Inputs of one cycle
// ----------------------------------------------------------------------------
struct SeqInputs {
  bool rst_n = false;
  bool m_cmd_tready = false;
  bool s_meas_tvalid = false;
  uint32_t s_meas_tdata = 0;
  bool m_syn_x_tready = false;
  bool m_syn_z_tready = false;
  bool s_frame_x_tvalid = false;
  uint32_t s_frame_x_tdata = 0;
  bool s_frame_x_tlast = false;
  bool s_frame_z_tvalid = false;
  uint32_t s_frame_z_tdata = 0;
  bool s_frame_z_tlast = false;
  bool m_result_tready = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

// ----------------------------------------------------------------------------
// Outputs of one cycle, before its rising edge
// ----------------------------------------------------------------------------
struct SeqOutputs {
  bool m_cmd_tvalid = false;
  uint64_t m_cmd_tdata = 0;
  bool s_meas_tready = false;
  bool m_syn_x_tvalid = false;
  Round m_syn_x_tdata{};
  bool m_syn_x_tuser = false;
  bool m_syn_x_tlast = false;
  bool m_syn_z_tvalid = false;
  Round m_syn_z_tdata{};
  bool m_syn_z_tuser = false;
  bool m_syn_z_tlast = false;
  bool s_frame_x_tready = false;
  bool s_frame_z_tready = false;
  bool m_result_tvalid = false;
  uint64_t m_result_tdata = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
};

// ----------------------------------------------------------------------------
// A clocked implementation of the ports: the RTL or the model
// ----------------------------------------------------------------------------
class SeqDevice {
 public:
  virtual ~SeqDevice() = default;
  virtual void apply(const SeqInputs& inputs) = 0;  // inputs of the cycle, clock low
  virtual SeqOutputs outputs() = 0;
  virtual void clock() = 0;                          // rising edge
  virtual int assertion_errors() { return 0; }
  virtual uint32_t peek(uint32_t) { return 0; }     // register value now, without an access
  virtual void finish() {}
};
