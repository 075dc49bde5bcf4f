// ============================================================================
// cq_seq_model.h : cycle-level reference model of the sequencer
// ============================================================================
#ifndef CQ_SEQ_MODEL_H
#define CQ_SEQ_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

namespace cqseq {

// ----------------------------------------------------------------------------
// Build parameters and port values
// ----------------------------------------------------------------------------
struct Params {
  int d = 17;
  int feedlines = 80;
  uint64_t time_reset = 0;  // now in the first cycle after reset, the top's TIME_RESET
};

// Top-level inputs in one cycle (pstrb is ignored by the block)
struct Inputs {
  bool cmd_tready = false;
  bool meas_tvalid = false;
  uint32_t meas_tdata = 0;
  bool syn_x_tready = false, syn_z_tready = false;
  bool frame_x_tvalid = false;
  uint32_t frame_x_tdata = 0;
  bool frame_x_tlast = false;
  bool frame_z_tvalid = false;
  uint32_t frame_z_tdata = 0;
  bool frame_z_tlast = false;
  bool result_tready = false;
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
};

// Top-level outputs in one cycle. A data field is meaningful only while its
// valid is high, and prdata only in the access phase of a read. The syndrome
// vectors hold one 0/1 entry per stabilizer.
struct Outputs {
  bool cmd_tvalid = false;
  uint64_t cmd_tdata = 0;
  bool meas_tready = false;
  bool syn_x_tvalid = false;
  std::vector<uint8_t> syn_x_tdata;
  bool syn_x_tuser = false, syn_x_tlast = false;
  bool syn_z_tvalid = false;
  std::vector<uint8_t> syn_z_tdata;
  bool syn_z_tuser = false, syn_z_tlast = false;
  bool frame_x_tready = false, frame_z_tready = false;
  bool result_tvalid = false;
  uint64_t result_tdata = 0;
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
  bool irq = false;
};

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
enum Reg : uint32_t {
  REG_ID             = 0x000,
  REG_PARAMS         = 0x004,
  REG_CTRL           = 0x008,
  REG_STATUS         = 0x00C,
  REG_ERRORS         = 0x010,
  REG_IRQ_ENABLE     = 0x014,
  REG_START_PC       = 0x018,
  REG_ROUND_TIMEOUT  = 0x01C,
  REG_PC             = 0x020,
  REG_EXPERIMENTS    = 0x024,
  REG_PROG_ERROR     = 0x028,
  REG_TIME_LO        = 0x02C,
  REG_TIME_HI        = 0x030,
  REG_CNT_CLEAR      = 0x034,
  REG_CNT_COMMANDS   = 0x040,
  REG_CNT_LATE       = 0x044,
  REG_CNT_FEEDBACK   = 0x048,
  REG_CNT_COND_FALSE = 0x04C,
  REG_CNT_SLIP       = 0x050,
  REG_CNT_UNEXPECTED = 0x054,
  REG_CNT_DUPLICATE  = 0x058,
  REG_CNT_INCOMPLETE = 0x05C,
  REG_CNT_ROUNDS     = 0x060,
  REG_CNT_RESULTS    = 0x064,
  REG_CNT_ORDER      = 0x068,
  REG_CNT_INVALID    = 0x06C,
  REG_PEAK_FIFO      = 0x070,
  REG_CNT_OVERRUN    = 0x074,
  REG_PROG_ADDR      = 0x080,
  REG_PROG_WDATA_LO  = 0x084,
  REG_PROG_WDATA_HI  = 0x088,
  REG_PROG_RDATA_LO  = 0x08C,
  REG_PROG_RDATA_HI  = 0x090,
  REG_MAP_ADDR       = 0x0A0,
  REG_MAP_WDATA0     = 0x0A4,
  REG_MAP_WDATA1     = 0x0A8,
  REG_MAP_WDATA2     = 0x0AC,
  REG_MAP_RDATA0     = 0x0B0,
  REG_MAP_RDATA1     = 0x0B4,
  REG_MAP_RDATA2     = 0x0B8,
  REG_SNAP_Z         = 0x100,
  REG_SNAP_Z_EXP     = 0x128,
  REG_SNAP_X         = 0x140,
  REG_SNAP_X_EXP     = 0x168,
};

// Sticky error bits
enum ErrorBit : uint32_t {
  ERR_LATE        = 1u << 0,
  ERR_FEEDBACK    = 1u << 1,
  ERR_SLIP        = 1u << 2,
  ERR_UNEXPECTED  = 1u << 3,
  ERR_DUPLICATE   = 1u << 4,
  ERR_INCOMPLETE  = 1u << 5,
  ERR_ORDER       = 1u << 6,
  ERR_INVALID     = 1u << 7,
  ERR_PROGRAM     = 1u << 8,
  ERR_PROGRAM_IRQ = 1u << 9,
  ERR_OVERRUN     = 1u << 10,
};
constexpr uint32_t ERR_MASK = 0x7ff;

// Counters, in register order from CNT_COMMANDS. An event counts at the end
// of its cycle: an accepted command, a drop in its release cycle, a slip in
// its stall cycle, a dropped result in the cycle of its beat, an incomplete
// round in its formation cycle F, a written round in F + 1, a frame error and
// a dropped summary one cycle after their status word. The cycle matters only
// against CNT_CLEAR and ERRORS writes.
struct Counters {
  uint32_t commands = 0, late = 0, feedback = 0, cond_false = 0, slip = 0;
  uint32_t unexpected = 0, duplicate = 0, incomplete = 0, rounds = 0;
  uint32_t results = 0, order = 0, invalid = 0, overrun = 0;
};

// ----------------------------------------------------------------------------
// Instruction and word helpers
// ----------------------------------------------------------------------------
enum Opcode {
  OP_NOP = 0, OP_START = 1, OP_PLAY = 2, OP_CPLAY = 3, OP_MEAS = 4, OP_WAIT = 5,
  OP_RETIME = 6, OP_LOOP = 7, OP_ENDLOOP = 8, OP_BRANCH = 9, OP_END = 10,
  OP_IRQ = 11, OP_HALT = 12,
};

enum Role { ROLE_UNUSED = 0, ROLE_X = 1, ROLE_Z = 2, ROLE_DATA = 3 };

// Map entry of one feedline: eight slot fields, role in bits 10:9, index in 8:0
struct MapEntry {
  std::array<uint32_t, 3> words{};  // bits 31:0, 63:32, 87:64
  static MapEntry from_slots(const std::array<int, 8>& role, const std::array<int, 8>& index);
  int role(int slot) const;
  int index(int slot) const;
};

uint64_t insn(int opcode);                                       // bare opcode
uint64_t insn_start(int lead, bool no_reset, bool basis_x);
uint64_t insn_play(int offset, int target, int wave, int param);
uint64_t insn_cplay(int offset, int target, int wave, int param, int qid, int backref, bool polarity);
uint64_t insn_meas(int offset, int target, int wave, int param, bool final);
uint64_t insn_wait(uint32_t cycles);
uint64_t insn_retime(int offset);
uint64_t insn_loop(uint32_t count);                              // iterations minus one
uint64_t insn_branch(int address);                               // always
uint64_t insn_branch_bit(int address, int qid, int backref, bool polarity);
uint64_t insn_branch_logical(int address, bool x_check, int segments, bool polarity);

// Command word fields
struct Command {
  int kind, target, wave, param, tag;
  uint32_t stamp;  // scheduled cycle, bits 27:0
  static Command decode(uint64_t word);
};

// Result word fields
struct Result {
  int experiment, rounds;
  bool corrected, raw, valid, aborted, basis_x, timing, readout;
  bool order_z, order_x, invalid_z, invalid_x, flip_z, flip_x;
  static Result decode(uint64_t word);
  uint64_t encode() const;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class Model {
 public:
  explicit Model(const Params&);
  ~Model();
  Model(const Model&);
  Model& operator=(const Model&);

  // Cycle interface: outputs() for the current cycle, then step() with the
  // same inputs at its end. now() is the current cycle, 0 after reset.
  Outputs outputs(const Inputs&) const;
  void step(const Inputs&);
  uint64_t now() const;   // cycles since reset
  uint64_t time() const;  // the block's 48-bit time

  // Synchronous reset. The program RAM and the map RAM keep their contents.
  void reset();

  // End-of-test state
  const Counters& counters() const;
  uint32_t errors() const;           // ERRORS register
  uint32_t read_register(uint32_t offset) const;  // as an APB read now, without its side effects
  bool running() const;
  bool busy() const;
  bool experiment_open() const;
  int queue_occupancy() const;
  int fifo_occupancy(bool x_check) const;
  uint32_t experiments_started() const;
  uint32_t results_joined() const;

  // RAM backdoor, as if loaded over APB
  void write_program(int address, uint64_t word);
  uint64_t program_word(int address) const;
  void write_map(int feedline, const MapEntry&);
  MapEntry map_entry(int feedline) const;

  // Event trace on stderr, one line per transfer and formation
  void set_trace(bool on);

 private:
  struct State;
  std::unique_ptr<State> state_;
};

}  // namespace cqseq

#endif
