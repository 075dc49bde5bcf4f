// ============================================================================
// seq_asm.h : instruction words of the sequencer program
// ============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace seqasm {

// ----------------------------------------------------------------------------
// Opcodes and conditions
// ----------------------------------------------------------------------------
enum Op : uint64_t {
  OP_NOP = 0, OP_START = 1, OP_PLAY = 2, OP_CPLAY = 3, OP_MEAS = 4, OP_WAIT = 5, OP_RETIME = 6,
  OP_LOOP = 7, OP_ENDLOOP = 8, OP_BRANCH = 9, OP_END = 10, OP_IRQ = 11, OP_HALT = 12,
};
enum Cond : uint64_t { COND_ALWAYS = 0, COND_BIT = 1, COND_LOGICAL = 2, COND_ILLEGAL = 3 };

constexpr int kTypeZ = 0;
constexpr int kTypeX = 1;

// ----------------------------------------------------------------------------
// Field packing
// ----------------------------------------------------------------------------
inline uint64_t field(uint64_t value, int lsb, int width) {
  return (value & ((width == 64 ? 0 : (1ull << width)) - 1)) << lsb;
}

inline uint64_t op(uint64_t code) { return field(code, 60, 4); }
inline uint64_t offset(uint64_t value) { return field(value, 44, 16); }
inline uint64_t target(uint64_t value) { return field(value, 34, 10); }
inline uint64_t waveform(uint64_t value) { return field(value, 26, 8); }
inline uint64_t parameter(uint64_t value) { return field(value, 18, 8); }
inline uint64_t qubit(uint64_t value) { return field(value, 8, 10); }
inline uint64_t backref(uint64_t value) { return field(value, 4, 4); }
inline uint64_t polarity(bool value) { return field(value, 3, 1); }

// ----------------------------------------------------------------------------
// Instructions
// ----------------------------------------------------------------------------
inline uint64_t nop() { return op(OP_NOP); }

inline uint64_t start(uint32_t lead, int basis, int mode) {
  return op(OP_START) | offset(lead) | field(mode, 1, 1) | field(basis, 0, 1);
}

inline uint64_t play(uint32_t off, uint32_t tgt, uint32_t wave, uint32_t param) {
  return op(OP_PLAY) | offset(off) | target(tgt) | waveform(wave) | parameter(param);
}

inline uint64_t cplay(uint32_t off, uint32_t tgt, uint32_t wave, uint32_t param, uint32_t qid, uint32_t back,
                      bool pol) {
  return op(OP_CPLAY) | offset(off) | target(tgt) | waveform(wave) | parameter(param) | qubit(qid) |
         backref(back) | polarity(pol);
}

inline uint64_t meas(uint32_t off, bool final_round, uint32_t tgt = 0x3ff, uint32_t wave = 0x5a,
                     uint32_t param = 0) {
  return op(OP_MEAS) | offset(off) | target(tgt) | waveform(wave) | parameter(param) | field(final_round, 0, 1);
}

inline uint64_t wait(uint32_t cycles) { return op(OP_WAIT) | field(cycles, 0, 32); }
inline uint64_t retime(uint32_t off) { return op(OP_RETIME) | offset(off); }
inline uint64_t loop(uint32_t iterations) { return op(OP_LOOP) | field(iterations - 1, 0, 20); }
inline uint64_t endloop() { return op(OP_ENDLOOP); }

inline uint64_t branch(uint32_t address) { return op(OP_BRANCH) | field(COND_ALWAYS, 58, 2) | target(address); }

inline uint64_t branch_bit(uint32_t address, uint32_t qid, uint32_t back, bool pol) {
  return op(OP_BRANCH) | field(COND_BIT, 58, 2) | target(address) | qubit(qid) | backref(back) | polarity(pol);
}

inline uint64_t branch_logical(uint32_t address, int type, uint32_t segments, bool pol) {
  return op(OP_BRANCH) | field(COND_LOGICAL, 58, 2) | field(type, 57, 1) | target(address) |
         field(segments, 18, 6) | polarity(pol);
}

inline uint64_t branch_illegal(uint32_t address) { return op(OP_BRANCH) | field(COND_ILLEGAL, 58, 2) | target(address); }
inline uint64_t end() { return op(OP_END); }
inline uint64_t irq() { return op(OP_IRQ); }
inline uint64_t halt() { return op(OP_HALT); }
inline uint64_t illegal(int code) { return op(code); }

// ----------------------------------------------------------------------------
// Program with labels
// ----------------------------------------------------------------------------
class Program {
 public:
  explicit Program(uint32_t base = 0) : base_(base) {}

  uint32_t here() const { return base_ + static_cast<uint32_t>(words_.size()); }
  uint32_t add(uint64_t word) {
    words_.push_back(word);
    return here() - 1;
  }
  void label(const std::string& name) { labels_[name] = here(); }

  // Branch whose address is filled in when the label is placed
  uint32_t add_to(uint64_t word, const std::string& name) {
    fixups_.push_back({static_cast<uint32_t>(words_.size()), name});
    return add(word);
  }

  uint32_t base() const { return base_; }
  std::vector<uint64_t> words() const {
    std::vector<uint64_t> out = words_;
    for (const Fixup& fix : fixups_) {
      uint32_t address = labels_.at(fix.label);
      out[fix.index] = (out[fix.index] & ~target(0x3ff)) | target(address);
    }
    return out;
  }
  size_t size() const { return words_.size(); }

  // One experiment: syndrome rounds every period cycles, then the final round.
  // The trigger follows the round's play by four cycles, so neither is late.
  void experiment(int basis, int mode, int rounds, uint32_t lead, uint32_t period, uint32_t meas_offset = 4) {
    add(start(lead, basis, mode));
    if (rounds > 0) {
      add(loop(rounds));
      add(play(0, 0x100, 0x11, 0x22));
      add(meas(meas_offset, false));
      add(wait(period));
      add(endloop());
    }
    add(meas(meas_offset, true));
    add(wait(period));
    add(end());
  }

 private:
  struct Fixup {
    uint32_t index;
    std::string label;
  };
  uint32_t base_;
  std::vector<uint64_t> words_;
  std::vector<Fixup> fixups_;
  std::map<std::string, uint32_t> labels_;
};

}  // namespace seqasm
